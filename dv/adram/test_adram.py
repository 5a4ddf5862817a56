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
        self.poisoned = {"route": 0, "acl": 0}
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
        """One cycle: sample the outputs, then drive this cycle's inputs.
        write is (slot, data, flips) or (slot, data, flips, poison)."""
        await FallingEdge(self.dut.clk)
        if ready is not None:
            self.ready = ready
        self.sample()
        self.dut.adram_writer_refresh_ready.value = self.ready
        write_model = None
        if write is None:
            self.dut.writer_adram_write.value = 0
        else:
            slot, data, flips, poison = (*write, False)[:4]
            self.dut.writer_adram_write.value = pack_write(1, *slot, data, poison, flips)
            write_model = (pack_slot(*slot), data, flips, poison)
        self.dut.prio_adram_route_win_q8.value = pack_winner(route is not None, *(route or (0, 0)))
        self.dut.prio_adram_acl_win_q8.value = pack_winner(acl is not None, *(acl or (0, 0)))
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
                assert errors[side] == outcome.error, f"{where}: result error"
                if outcome.poisoned:
                    self.poisoned[name] += 1
                if outcome.hit and not outcome.error:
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
    """Lookups, writes with and without injected flips or poison, collisions
    and a slow refresh consumer that stalls for long stretches. Half of the
    lookups aim at words written with flips or poison, so the queue fills
    and merges."""
    bench = Bench(dut, random.Random(204))
    await bench.start()
    await bench.fill()
    rng = bench.rng
    faulty = {"route": deque(maxlen=8), "acl": deque(maxlen=8)}

    def pick(name, banks):
        if faulty[name] and rng.random() < 0.5:
            return rng.choice(faulty[name])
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
            poison = rng.random() < 0.05
            write = (slot, 0 if poison else rng.getrandbits(AD_W), flips, poison)
            name = "route" if slot[0] in ROUTE_BANKS else "acl"
            if flips or poison:
                faulty[name].append(slot)
            elif slot in faulty[name]:
                faulty[name].remove(slot)
        ready = rng.random() < (0.05 if stalled else 0.6)
        await bench.step(write=write, route=route, acl=acl, ready=int(ready))
    await bench.drain()
    asked = sum(len(slots) for slots in bench.requested.values())
    poisoned = sum(bench.poisoned.values())
    dut._log.info("%d refresh requests, %d taken, %d merged, %d dropped, %d edges with two drops, "
                  "%d poisoned lookups", asked, len(bench.delivered), bench.queue.merged, bench.drops,
                  bench.double_drops, poisoned)
    assert asked > 100 and poisoned > 100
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


async def write_words(bench, words):
    """Write (slot, data, flips, poison) words with no lookups"""
    for word in words:
        await bench.step(write=word)


@cocotb.test()
async def test_poisoned_both_sides(dut):
    """Poisoned winners on both sides in one cycle and back to back, and
    beside good and failing winners of the other side. They raise the error
    flag only, and the error slot keeps the last failing slot."""
    bench = Bench(dut, random.Random(208))
    await bench.start()
    rng = bench.rng
    route_poisoned = [(bank, 20 + bank) for bank in ROUTE_BANKS[:4]]
    acl_poisoned = [(bank, 30 + bank) for bank in ACL_BANKS[:4]]
    route_good = (ROUTE_BANKS[4], 50)
    acl_good = (ACL_BANKS[4], 51)
    route_bad = (ROUTE_BANKS[5], 52)
    acl_bad = (ACL_BANKS[5], 53)
    words = [(slot, 0, 0, True) for slot in route_poisoned + acl_poisoned]
    words += [(route_good, rng.getrandbits(AD_W), 0), (acl_good, rng.getrandbits(AD_W), 0)]
    words += [(route_bad, rng.getrandbits(AD_W), 1), (acl_bad, rng.getrandbits(AD_W), 1)]
    await write_words(bench, words)

    # A failure first, so that the error slot holds something to keep
    await bench.step(route=route_bad)
    for _ in range(3):
        await bench.step()

    # Both sides in one cycle, back to back, then one slot twice
    for route_slot, acl_slot in zip(route_poisoned, acl_poisoned):
        await bench.step(route=route_slot, acl=acl_slot)
    await bench.step(route=route_poisoned[0], acl=acl_poisoned[0])
    await bench.step(route=route_poisoned[0], acl=acl_poisoned[0])

    # Beside a good and a failing winner. The ACL failure is captured even
    # though the route side looks up in the same cycle.
    await bench.step(route=route_poisoned[1], acl=acl_good)
    await bench.step(route=route_good, acl=acl_poisoned[1])
    await bench.step(route=route_poisoned[2], acl=acl_bad)
    await bench.step(route=route_bad, acl=acl_poisoned[2])
    await bench.drain()

    assert bench.poisoned == {"route": 8, "acl": 8}, f"poisoned lookups {bench.poisoned}"
    assert bench.requested == {"route": [pack_slot(*route_bad)] * 2, "acl": [pack_slot(*acl_bad)]}, (
        f"requests {bench.requested}")
    bench.check_refresh(expect_drops=False)


@cocotb.test()
async def test_poisoned_flips(dut):
    """A poisoned word with one flipped code bit is corrected and still
    poisoned, and with two it is uncorrectable, counted and requested."""
    bench = Bench(dut, random.Random(209))
    await bench.start()
    route_one = (ROUTE_BANKS[0], 70)
    route_two = (ROUTE_BANKS[1], 71)
    acl_one = (ACL_BANKS[0], 72)
    acl_two = (ACL_BANKS[1], 73)
    await write_words(bench, [(route_one, 0, 1, True), (route_two, 0, 2, True),
                              (acl_one, 0, 1, True), (acl_two, 0, 2, True)])
    for route_slot, acl_slot in [(route_one, acl_two), (route_two, acl_one),
                                 (route_one, acl_one), (route_two, acl_two)]:
        await bench.step(route=route_slot, acl=acl_slot)
    await bench.drain()

    assert bench.poisoned == {"route": 2, "acl": 2}, f"poisoned lookups {bench.poisoned}"
    assert bench.requested == {"route": [pack_slot(*route_two)] * 2, "acl": [pack_slot(*acl_two)] * 2}, (
        f"requests {bench.requested}")
    bench.check_refresh(expect_drops=False)


@cocotb.test()
async def test_poison_write_collision(dut):
    """A poisoned word written in the cycle of a read of its slot reaches
    that read through the bypass, and so does the good word that ends it."""
    bench = Bench(dut, random.Random(210))
    await bench.start()
    rng = bench.rng
    route_slot = (ROUTE_BANKS[2], 90)
    acl_slot = (ACL_BANKS[2], 91)
    await write_words(bench, [(route_slot, rng.getrandbits(AD_W), 0), (acl_slot, rng.getrandbits(AD_W), 0)])
    for trial in range(12):
        target = (route_slot, acl_slot)[trial % 2]
        for word in [(target, 0, trial % 3, True), (target, rng.getrandbits(AD_W), 0)]:
            await bench.step(route=route_slot, acl=acl_slot)
            await bench.step(write=word, route=route_slot, acl=acl_slot)
            await bench.step(route=route_slot, acl=acl_slot)
    await bench.drain()

    # Four poisoned words per side, the others uncorrectable, each seen by
    # the read of its write cycle and the two reads after it
    assert bench.poisoned == {"route": 3 * 4, "acl": 3 * 4}, f"poisoned lookups {bench.poisoned}"
    bench.check_refresh(expect_drops=False)


@cocotb.test()
async def test_poison_toggle(dut):
    """Writes turn one slot per side from poisoned to good and back, in
    adjacent cycles at times, with both slots looked up in every cycle."""
    bench = Bench(dut, random.Random(211))
    await bench.start()
    rng = bench.rng
    slots = [(ROUTE_BANKS[3], 110), (ACL_BANKS[3], 111)]
    poison = {slot: False for slot in slots}
    await write_words(bench, [(slot, rng.getrandbits(AD_W), 0) for slot in slots])
    writes = 0
    for _ in range(200):
        write = None
        if rng.random() < 0.4:
            slot = rng.choice(slots)
            poison[slot] = not poison[slot]
            data = 0 if poison[slot] else rng.getrandbits(AD_W)
            write = (slot, data, 0, poison[slot])
            writes += 1
        await bench.step(write=write, route=slots[0], acl=slots[1])
    await bench.drain()

    dut._log.info("%d writes, poisoned lookups %s", writes, bench.poisoned)
    for name, count in bench.poisoned.items():
        assert 20 < count < 180, f"{name}: {count} poisoned lookups of 200"
    assert bench.requested == {"route": [], "acl": []}, f"requests {bench.requested}"
    bench.check_refresh(expect_drops=False)


@cocotb.test()
async def test_poison_full_queue(dut):
    """Poisoned winners between failing winners while the writer stalls:
    they neither take nor merge with a place, so the failing requests are
    kept, merged and dropped as if the poisoned lookups were misses."""
    bench = Bench(dut, random.Random(212))
    await bench.start()
    rng = bench.rng
    route_fail = [(ROUTE_BANKS[index], 130 + index) for index in range(4)]
    acl_fail = [(ACL_BANKS[index], 140 + index) for index in range(4)]
    route_poisoned = [(ROUTE_BANKS[4 + index], 150 + index) for index in range(4)]
    acl_poisoned = [(ACL_BANKS[4 + index], 160 + index) for index in range(4)]
    words = [(slot, rng.getrandbits(AD_W), 1 + index % 2) for index, slot in enumerate(route_fail + acl_fail)]
    words += [(slot, 0, index % 2, True) for index, slot in enumerate(route_poisoned + acl_poisoned)]
    for word in words:
        await bench.step(write=word, ready=0)
    f0, f1, f2, f3 = route_fail
    g0, g1, g2, g3 = acl_fail
    p0, p1, p2, p3 = route_poisoned
    q0, q1, q2, q3 = acl_poisoned

    # Stalled writer, queue after each request edge:
    # (f0 g0) f0 g0
    # (f1 q0) f0 g0 f1
    # (p0 g1) f0 g0 f1 g1, the last place to g1
    # (p1 q1) unchanged
    # (f2 q2) f2 dropped
    # (p2 g2) g2 dropped
    # (f0 q3) f0 merged
    # (p3 g0) g0 merged
    # (f3 g3) both dropped at one edge
    # (p0 q0) unchanged
    lookups = [(f0, g0), (f1, q0), (p0, g1), (p1, q1), (f2, q2),
               (p2, g2), (f0, q3), (p3, g0), (f3, g3), (p0, q0)]
    for route_slot, acl_slot in lookups:
        await bench.step(route=route_slot, acl=acl_slot, ready=0)
    for _ in range(4):
        await bench.step(ready=0)
    expected = [pack_slot(*slot) for slot in (f0, g0, f1, g1)]
    assert bench.queue.places == expected, f"queue {[hex(s) for s in bench.queue.places]}"
    assert bench.drops == 4 and bench.double_drops == 1, f"{bench.drops} drops, {bench.double_drops} double"
    assert bench.queue.merged == 2, f"{bench.queue.merged} merges"
    assert bench.poisoned == {"route": 5, "acl": 5}, f"poisoned lookups {bench.poisoned}"

    # The writer takes f0. Poisoned lookups after the take leave the free
    # place to the next failure, f2, which is not dropped this time.
    await bench.step(ready=1)
    for route_slot, acl_slot in [(p1, q1), (p2, q2), (p3, q3)]:
        await bench.step(route=route_slot, acl=acl_slot, ready=0)
    await bench.step(route=f2, acl=q0, ready=0)
    for _ in range(4):
        await bench.step(ready=0)
    expected = [pack_slot(*slot) for slot in (g0, f1, g1, f2)]
    assert bench.queue.places == expected, f"queue {[hex(s) for s in bench.queue.places]}"
    assert bench.drops == 4, f"{bench.drops} drops"

    await bench.drain()
    expected = [pack_slot(*slot) for slot in (f0, g0, f1, g1, f2)]
    assert bench.delivered == expected, f"took {[hex(s) for s in bench.delivered]}"
    bench.check_refresh(expect_drops=True)
