import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, Timer

from adram_model import (
    AD_W,
    BANK_ROWS,
    REFRESH_PLACES,
    AdramModel,
    RefreshQueue,
    pack_slot,
    pack_winner,
    pack_write,
)

CLOCK_NS = 2.5
ROUTE_BANKS = range(0, 8)
ACL_BANKS = range(8, 16)


class Bench:
    def __init__(self, dut, rng):
        self.dut = dut
        self.rng = rng
        self.model = AdramModel()
        self.pending = deque()  # outcomes waiting for their stage-10 cycle
        self.queue = RefreshQueue()
        self.requested = {"route": [], "acl": []}
        self.delivered = []
        self.expected_takes = []
        self.drops = 0
        self.double_drops = 0
        self.ready = 1
        self.cycle_count = 0

    async def start(self):
        Clock(self.dut.clk, CLOCK_NS, unit="ns").start()
        self.idle_inputs()
        self.dut.adram_writer_refresh_ready.value = 1
        self.dut.rst_n.value = 0
        for _ in range(3):
            await RisingEdge(self.dut.clk)
        await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 1

    def idle_inputs(self):
        self.dut.prio_adram_route_win_q8.value = 0
        self.dut.prio_adram_acl_win_q8.value = 0
        self.dut.writer_adram_write.value = 0

    async def step(self, write=None, route=None, acl=None, ready=None):
        """One cycle: sample the outputs, then drive this cycle's inputs."""
        await FallingEdge(self.dut.clk)
        if ready is not None:
            self.ready = ready
        self.sample()
        self.dut.adram_writer_refresh_ready.value = self.ready
        if write is None:
            self.dut.writer_adram_write.value = 0
        else:
            slot, data, flips = write
            self.dut.writer_adram_write.value = pack_write(1, *slot, data, flips)
        self.dut.prio_adram_route_win_q8.value = pack_winner(route is not None, *(route or (0, 0)))
        self.dut.prio_adram_acl_win_q8.value = pack_winner(acl is not None, *(acl or (0, 0)))
        write_model = None if write is None else (pack_slot(*write[0]), write[1], write[2])
        lookups = [None if side is None else pack_slot(*side) for side in (route, acl)]
        self.pending.append(self.model.cycle(write_model, lookups))
        self.cycle_count += 1

    def sample(self):
        """Check the cycle ahead of the next edge: the stage-10 flags, the
        queue head offered to the writer and the drops of that edge."""
        dut = self.dut
        outcomes = self.pending.popleft() if len(self.pending) >= 2 else None
        requests = [None, None]
        if outcomes is not None:
            self.model.capture(outcomes)
            corrected = int(dut.adram_csr_corrected_q10.value)
            uncorrectable = int(dut.adram_csr_uncorrectable_q10.value)
            errors = (int(dut.adram_result_route_err_q10.value), int(dut.adram_result_acl_err_q10.value))
            datas = (dut.adram_result_route_data_q10.value, dut.adram_result_acl_data_q10.value)
            for side, outcome in enumerate(outcomes):
                name = ("route", "acl")[side]
                where = f"cycle {self.cycle_count} {name}"
                assert (corrected >> side) & 1 == outcome.corrected, f"{where}: corrected flag"
                assert (uncorrectable >> side) & 1 == outcome.uncorrectable, f"{where}: uncorrectable flag"
                assert errors[side] == outcome.uncorrectable, f"{where}: result error"
                if outcome.hit and not outcome.uncorrectable:
                    assert datas[side].is_resolvable, f"{where}: data {datas[side]}"
                    assert int(datas[side]) == outcome.data, (
                        f"{where}: data {int(datas[side]):#x}, expected {outcome.data:#x}"
                    )
                if outcome.failed:
                    self.requested[name].append(outcome.slot)
                    requests[side] = outcome.slot
            assert int(dut.adram_csr_err_slot_q10.value) == self.model.err_slot, (
                f"cycle {self.cycle_count}: err slot"
            )

        head = self.queue.head
        valid = int(dut.adram_writer_refresh_valid.value)
        assert valid == (head is not None), f"cycle {self.cycle_count}: refresh valid {valid}, queue {self.queue.places}"
        if valid:
            slot = int(dut.adram_writer_refresh_slot.value)
            assert slot == head, f"cycle {self.cycle_count}: refresh slot {slot:#x}, expected {head:#x}"
            if self.ready:
                self.delivered.append(slot)
        taken, drops = self.queue.edge(requests, self.ready)
        if taken is not None:
            self.expected_takes.append(taken)
        seen = int(dut.adram_csr_refresh_drop.value)
        assert seen == drops, f"cycle {self.cycle_count}: {seen} drops, expected {drops}"
        self.drops += seen
        self.double_drops += int(seen == 2)

    async def fill(self):
        """Write every slot once without errors."""
        for bank in range(16):
            for row in range(BANK_ROWS):
                await self.step(write=((bank, row), self.rng.getrandbits(AD_W), 0))

    async def drain(self, cycles=40):
        for _ in range(cycles):
            await self.step(ready=1)

    def check_refresh(self, expect_drops):
        """The writer took exactly what the queue rules give, in their order,
        and nothing waits after the drain."""
        assert self.delivered == self.expected_takes, (
            f"took {[hex(s) for s in self.delivered]}, expected {[hex(s) for s in self.expected_takes]}"
        )
        assert not self.queue.places, f"still queued after the drain: {self.queue.places}"
        if not expect_drops:
            assert self.drops == 0, f"{self.drops} drops"

    def clear_refresh(self):
        self.delivered.clear()
        self.expected_takes.clear()
        self.requested = {"route": [], "acl": []}
        self.drops = 0
        self.double_drops = 0


def random_slot(rng, banks):
    return (rng.choice(banks), rng.randrange(BANK_ROWS))


@cocotb.test()
async def test_read_after_fill(dut):
    bench = Bench(dut, random.Random(201))
    await bench.start()
    await bench.fill()
    for _ in range(2000):
        route = random_slot(bench.rng, ROUTE_BANKS) if bench.rng.random() < 0.8 else None
        acl = random_slot(bench.rng, ACL_BANKS) if bench.rng.random() < 0.8 else None
        await bench.step(route=route, acl=acl)
    await bench.drain()
    bench.check_refresh(expect_drops=False)


@cocotb.test()
async def test_write_collision_cycle(dut):
    """A lookup in the cycle of the write sees the new word, one cycle
    earlier the old word."""
    bench = Bench(dut, random.Random(202))
    await bench.start()
    await bench.fill()
    for trial in range(200):
        route_slot = random_slot(bench.rng, ROUTE_BANKS)
        acl_slot = random_slot(bench.rng, ACL_BANKS)
        target = route_slot if trial % 2 == 0 else acl_slot
        await bench.step(route=route_slot, acl=acl_slot)
        await bench.step(write=(target, bench.rng.getrandbits(AD_W), 0), route=route_slot, acl=acl_slot)
        await bench.step(route=route_slot, acl=acl_slot)
    await bench.drain()
    bench.check_refresh(expect_drops=False)


@cocotb.test()
async def test_injected_errors(dut):
    bench = Bench(dut, random.Random(203))
    await bench.start()
    await bench.fill()
    for trial in range(120):
        flips = 1 + trial % 2
        route_slot = random_slot(bench.rng, ROUTE_BANKS)
        acl_slot = random_slot(bench.rng, ACL_BANKS)
        target = (route_slot, acl_slot)[(trial // 2) % 2]
        await bench.step(write=(target, bench.rng.getrandbits(AD_W), flips))
        await bench.step(route=route_slot, acl=acl_slot)
        await bench.step()
        await bench.step(write=(target, bench.rng.getrandbits(AD_W), 0))
        for _ in range(4):
            await bench.step()
    await bench.drain()
    bench.check_refresh(expect_drops=False)


@cocotb.test()
async def test_random_traffic(dut):
    """Lookups, writes with and without injected flips, collisions and a
    slow refresh consumer that stalls for long stretches. Half of the
    lookups aim at words written with flips, so the queue fills and merges."""
    bench = Bench(dut, random.Random(204))
    await bench.start()
    await bench.fill()
    rng = bench.rng
    flipped = {"route": deque(maxlen=8), "acl": deque(maxlen=8)}

    def pick(name, banks):
        if flipped[name] and rng.random() < 0.5:
            return rng.choice(flipped[name])
        return random_slot(rng, banks)

    for cycle in range(6000):
        route = pick("route", ROUTE_BANKS) if rng.random() < 0.7 else None
        acl = pick("acl", ACL_BANKS) if rng.random() < 0.7 else None
        stalled = (cycle // 300) % 2 == 1
        write = None
        if rng.random() < 0.5:
            choice = rng.random()
            if choice < 0.2 and route:
                slot = route
            elif choice < 0.4 and acl:
                slot = acl
            else:
                slot = random_slot(rng, range(16))
            flips = rng.choices((0, 1, 2), weights=(90, 6, 4))[0]
            write = (slot, rng.getrandbits(AD_W), flips)
            name = "route" if slot[0] in ROUTE_BANKS else "acl"
            if flips:
                flipped[name].append(slot)
            elif slot in flipped[name]:
                flipped[name].remove(slot)
        ready = rng.random() < (0.05 if stalled else 0.6)
        await bench.step(write=write, route=route, acl=acl, ready=int(ready))
    await bench.drain()
    asked = sum(len(slots) for slots in bench.requested.values())
    dut._log.info("%d refresh requests, %d taken, %d merged, %d dropped, %d edges with two drops",
                  asked, len(bench.delivered), bench.queue.merged, bench.drops, bench.double_drops)
    assert asked > 100
    assert bench.drops > 0 and bench.queue.merged > 0, "the stalls never filled the queue"
    bench.check_refresh(expect_drops=True)


@cocotb.test()
async def test_refresh_queue_full(dut):
    """With the writer not ready the queue keeps the first four requests
    and drops the rest, one count per dropped request."""
    bench = Bench(dut, random.Random(205))
    await bench.start()
    await bench.fill()
    route_slots = [(bank, 3) for bank in ROUTE_BANKS]
    for slot in route_slots:
        await bench.step(write=(slot, bench.rng.getrandbits(AD_W), 1), ready=0)
    for slot in route_slots:
        await bench.step(route=slot)
    for _ in range(6):
        await bench.step()
    assert bench.drops == len(route_slots) - REFRESH_PLACES
    assert bench.double_drops == 0
    await bench.drain()
    kept = [pack_slot(*slot) for slot in route_slots[:REFRESH_PLACES]]
    assert bench.delivered == kept, f"delivered {bench.delivered}"
    bench.check_refresh(expect_drops=True)

    # Both sides fail on every lookup: the first two lookups fill the queue
    # and each later one loses both requests at one edge.
    bench.clear_refresh()
    acl_slots = [(bank, 9) for bank in ACL_BANKS]
    for slot in acl_slots:
        await bench.step(write=(slot, bench.rng.getrandbits(AD_W), 2), ready=0)
    for route_slot, acl_slot in zip(route_slots, acl_slots):
        await bench.step(route=route_slot, acl=acl_slot)
    for _ in range(6):
        await bench.step()
    lookups = len(route_slots)
    assert bench.drops == 2 * (lookups - 2), f"{bench.drops} drops"
    assert bench.double_drops == lookups - 2, f"{bench.double_drops} edges with two drops"
    await bench.drain()
    kept = [pack_slot(*route_slots[0]), pack_slot(*acl_slots[0]), pack_slot(*route_slots[1]), pack_slot(*acl_slots[1])]
    assert bench.delivered == kept, f"delivered {[hex(s) for s in bench.delivered]}"
    bench.check_refresh(expect_drops=True)


@cocotb.test()
async def test_refresh_queue_rules(dut):
    """A steady stream of failures on alternating route and ACL slots with
    the writer stalled, then released for single takes."""
    bench = Bench(dut, random.Random(207))
    await bench.start()
    await bench.fill()
    route = [(ROUTE_BANKS[i], 40 + i) for i in range(3)]
    acl = [(ACL_BANKS[i], 60 + i) for i in range(3)]
    for index, slot in enumerate(route + acl):
        await bench.step(write=(slot, bench.rng.getrandbits(AD_W), 1 + index % 2), ready=0)
    for _ in range(4):
        await bench.step()
    r0, r1, r2 = (pack_slot(*slot) for slot in route)
    a0, a1, a2 = (pack_slot(*slot) for slot in acl)

    # Stalled writer. Lookups L1 to L6, one per cycle, each with both
    # winners failing. Queue after each request edge, head first:
    # L1 r0 a0 -> r0 a0
    # L2 r0 a1 -> r0 merged, r0 a0 a1
    # L3 r1 a0 -> a0 merged, r0 a0 a1 r1
    # L4 r2 a2 -> both dropped, two at one edge
    # L5 r1 a1 -> both merged
    # L6 r2 a1 -> r2 dropped, a1 merged
    lookups = [(route[0], acl[0]), (route[0], acl[1]), (route[1], acl[0]),
               (route[2], acl[2]), (route[1], acl[1]), (route[2], acl[1])]
    for route_slot, acl_slot in lookups:
        await bench.step(route=route_slot, acl=acl_slot, ready=0)
    for _ in range(4):
        await bench.step(ready=0)
    assert bench.queue.places == [r0, a0, a1, r1]
    assert bench.drops == 3 and bench.double_drops == 1, f"{bench.drops} drops, {bench.double_drops} double"
    assert bench.queue.merged == 5, f"{bench.queue.merged} merges"
    assert bench.delivered == []

    # The writer takes the head at edge e. A request for that slot made at e
    # is merged with it, and a request made at e for a new slot is dropped
    # because the place frees only for e + 1. Lookup L7 at stage 10 in the
    # take cycle carries r0 and a2, lookup L8 one cycle later r0 again.
    await bench.step(route=route[0], acl=acl[2], ready=0)
    await bench.step(route=route[0], ready=0)
    await bench.step(ready=1)
    await bench.step(ready=0)
    await bench.step(ready=0)
    await bench.step(ready=0)
    assert bench.delivered == [r0], f"took {[hex(s) for s in bench.delivered]}"
    assert bench.queue.places == [a0, a1, r1, r0], f"queue {[hex(s) for s in bench.queue.places]}"
    assert bench.drops == 4 and bench.queue.merged == 6

    await bench.drain()
    assert bench.delivered == [r0, a0, a1, r1, r0], f"took {[hex(s) for s in bench.delivered]}"
    bench.check_refresh(expect_drops=True)


@cocotb.test()
async def test_reset_mid_traffic(dut):
    """Reset drops the queued refreshes and the flags, keeps the words, and a
    lookup in the first cycle after reset reads correctly."""
    bench = Bench(dut, random.Random(206))
    await bench.start()
    await bench.fill()
    for bank in ROUTE_BANKS:
        await bench.step(write=((bank, 7), bench.rng.getrandbits(AD_W), 1), ready=0)
    for bank in ROUTE_BANKS:
        await bench.step(route=(bank, 7))
    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    await Timer(1, unit="ns")
    assert dut.adram_writer_refresh_valid.value == 0
    assert dut.adram_csr_corrected_q10.value == 0
    assert dut.adram_csr_uncorrectable_q10.value == 0
    assert dut.adram_csr_err_slot_q10.value == 0
    await RisingEdge(dut.clk)
    await RisingEdge(dut.clk)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    bench.pending.clear()
    bench.clear_refresh()
    bench.queue = RefreshQueue()
    bench.model.err_slot = 0
    # The driven inputs of the reset cycle are idle; resume with a lookup.
    bench.idle_inputs()
    await bench.step(route=(0, 7), acl=(8, 1), ready=1)
    for _ in range(4):
        await bench.step(route=random_slot(bench.rng, ROUTE_BANKS), acl=random_slot(bench.rng, ACL_BANKS))
    await bench.drain()
    bench.check_refresh(expect_drops=False)


@cocotb.test()
async def test_repeated_failures_merge(dut):
    """A burst of lookups on one bad word queues one refresh and drops
    nothing, and the same slot is queued again once the writer took it."""
    bench = Bench(dut, random.Random(206))
    await bench.start()
    await bench.fill()
    slot = (ROUTE_BANKS[0], 17)
    other = (ROUTE_BANKS[1], 18)
    await bench.step(write=(slot, bench.rng.getrandbits(AD_W), 1), ready=0)
    await bench.step(write=(other, bench.rng.getrandbits(AD_W), 1), ready=0)
    for _ in range(8):
        await bench.step(route=slot)
    for _ in range(6):
        await bench.step()
    assert bench.drops == 0, f"{bench.drops} drops"
    await bench.drain()
    assert bench.delivered == [pack_slot(*slot)], f"delivered {bench.delivered}"

    # Taken by the writer: a new failure of the same word asks again, and a
    # failure of another slot in between does not hide it.
    bench.check_refresh(expect_drops=False)
    bench.clear_refresh()
    await bench.step(route=slot)
    await bench.step(route=other)
    await bench.step(route=slot)
    await bench.drain()
    assert bench.delivered == [pack_slot(*slot), pack_slot(*other), pack_slot(*slot)], (
        f"delivered {bench.delivered}")
