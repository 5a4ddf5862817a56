import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, Timer

from adram_model import (
    AD_W,
    BANK_ROWS,
    AdramModel,
    pack_slot,
    pack_winner,
    pack_write,
)

CLOCK_NS = 2.5
ROUTE_BANKS = range(0, 8)
ACL_BANKS = range(8, 16)
QUEUE_KEPT = 5  # four waiting per side plus the one presented


class Bench:
    def __init__(self, dut, rng):
        self.dut = dut
        self.rng = rng
        self.model = AdramModel()
        self.pending = deque()  # outcomes waiting for their stage-10 cycle
        self.requested = {"route": [], "acl": []}
        self.delivered = []
        self.drop_cycles = 0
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
        dut = self.dut
        if dut.adram_writer_refresh_valid.value == 1 and self.ready:
            self.delivered.append(int(dut.adram_writer_refresh_slot.value))
        if dut.adram_csr_refresh_drop.value == 1:
            self.drop_cycles += 1
        if len(self.pending) < 2:
            return
        outcomes = self.pending.popleft()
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
        assert int(dut.adram_csr_err_slot_q10.value) == self.model.err_slot, (
            f"cycle {self.cycle_count}: err slot"
        )

    async def fill(self):
        """Write every slot once without errors."""
        for bank in range(16):
            for row in range(BANK_ROWS):
                await self.step(write=((bank, row), self.rng.getrandbits(AD_W), 0))

    async def drain(self, cycles=40):
        for _ in range(cycles):
            await self.step(ready=1)

    def check_refresh(self, expect_drops):
        """Every failing read is delivered once, in order per side, unless it
        was dropped."""
        by_side = {"route": [], "acl": []}
        for slot in self.delivered:
            by_side["route" if (slot >> 8) in ROUTE_BANKS else "acl"].append(slot)
        missing = 0
        for side in ("route", "acl"):
            asked = iter(self.requested[side])
            for slot in by_side[side]:
                assert any(slot == candidate for candidate in asked), f"{side} refresh {slot:#x} out of order"
            missing += len(self.requested[side]) - len(by_side[side])
        if expect_drops:
            assert self.drop_cycles <= missing <= 2 * self.drop_cycles, (
                f"{missing} requests missing, {self.drop_cycles} drop cycles"
            )
        else:
            assert missing == 0 and self.drop_cycles == 0, f"{missing} missing, {self.drop_cycles} drops"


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
    slow refresh consumer."""
    bench = Bench(dut, random.Random(204))
    await bench.start()
    await bench.fill()
    rng = bench.rng
    for _ in range(6000):
        route = random_slot(rng, ROUTE_BANKS) if rng.random() < 0.7 else None
        acl = random_slot(rng, ACL_BANKS) if rng.random() < 0.7 else None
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
        await bench.step(write=write, route=route, acl=acl, ready=int(rng.random() < 0.6))
    await bench.drain()
    asked = sum(len(slots) for slots in bench.requested.values())
    dut._log.info("%d refresh requests, %d delivered, %d drop cycles", asked, len(bench.delivered), bench.drop_cycles)
    assert asked > 100
    bench.check_refresh(expect_drops=True)


@cocotb.test()
async def test_refresh_queue_full(dut):
    """With the writer not ready, each side keeps five requests and drops
    the rest, one drop pulse per dropped request."""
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
    assert bench.drop_cycles == len(route_slots) - QUEUE_KEPT
    await bench.drain()
    kept = [pack_slot(*slot) for slot in route_slots[:QUEUE_KEPT]]
    assert bench.delivered == kept, f"delivered {bench.delivered}"

    # Both sides full at once: one pulse in each cycle where either drops.
    bench.delivered.clear()
    bench.requested = {"route": [], "acl": []}
    bench.drop_cycles = 0
    acl_slots = [(bank, 9) for bank in ACL_BANKS]
    for slot in acl_slots:
        await bench.step(write=(slot, bench.rng.getrandbits(AD_W), 2), ready=0)
    for route_slot, acl_slot in zip(route_slots, acl_slots):
        await bench.step(route=route_slot, acl=acl_slot)
    for _ in range(6):
        await bench.step()
    assert bench.drop_cycles == len(route_slots) - QUEUE_KEPT + 1
    await bench.drain()
    assert len(bench.delivered) == QUEUE_KEPT + QUEUE_KEPT - 1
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
    bench.delivered.clear()
    bench.requested = {"route": [], "acl": []}
    bench.drop_cycles = 0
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
    assert bench.drop_cycles == 0, f"{bench.drop_cycles} drops"
    await bench.drain()
    assert bench.delivered == [pack_slot(*slot)], f"delivered {bench.delivered}"

    # Taken by the writer: a new failure of the same word asks again, and a
    # failure of another slot in between does not hide it.
    bench.delivered.clear()
    await bench.step(route=slot)
    await bench.step(route=other)
    await bench.step(route=slot)
    await bench.drain()
    assert bench.delivered == [pack_slot(*slot), pack_slot(*other), pack_slot(*slot)], (
        f"delivered {bench.delivered}")
