import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

from scrub_model import (FIX_INTERVAL, LANES, SWEEP_BOUND, BankSweepModel, ShadowSweepModel,
                         row_parity)

CLOCK_NS = 2.5
# A group refresh accepted in cycle a is written at the end of cycle a + 5,
# as the slot writer does it.
REFRESH_WRITE_STEPS = 5


class ScrubBench:
    # The bench steps on falling edges. Outputs are sampled there, inputs
    # are driven for the rest of the cycle, and a row written in step s is
    # seen by reads from step s + 1 on.

    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.num_banks = len(dut.scrub_bank_read_en)
        self.row_idx_w = len(dut.scrub_bank_read_row)
        self.bank_rows = 1 << self.row_idx_w
        self.read_w = len(dut.bank_scrub_read_data) // self.num_banks
        self.row_w = (self.read_w - 3) // 2
        self.widths = [self.rng.choice([1, 2, 4]) for _ in range(self.num_banks)]
        self.shadow = [[self.random_row() for _ in range(self.bank_rows)]
                       for _ in range(self.num_banks)]
        self.rows = [list(bank) for bank in self.shadow]
        self.model = BankSweepModel(self.num_banks, self.bank_rows)
        self.shadow_model = ShadowSweepModel(self.num_banks, self.bank_rows)

        self.init_done = 0
        self.bank_en = 1
        self.shadow_en = 1
        self.refresh_ready_rate = 1.0
        self.fix_ready_rate = 1.0
        self.check_bound = True
        self.read_hooks = []

        self.cycle = 0
        self.served = [(0, 0, 0, 0)] * self.num_banks
        self.served_en = 0
        self.driven_read_data = 0
        self.writes = deque()          # (step, bank, first row, rows)
        self.parity_expected = deque()  # slots of accepted refreshes
        self.bank_passes = []
        self.shadow_passes = 0
        self.sweep_start = 0
        self.reads = 0
        self.fixes = 0
        self.last_fix_raise = None
        self.previous = None

    # ROWS
    def random_row(self):
        row_valid = self.rng.randrange(2)
        care = self.rng.getrandbits(self.row_w)
        value = self.rng.getrandbits(self.row_w)
        x = value & care
        y = ~value & care & ((1 << self.row_w) - 1)
        return (row_valid, x, y, row_parity(row_valid, x, y))

    def is_bad(self, row):
        row_valid, x, y, parity = row
        return row_parity(row_valid, x, y) != parity

    def inject(self, bank, row):
        """Flip one stored bit of a row, leaving its shadow copy intact."""
        row_valid, x, y, parity = self.rows[bank][row]
        bit = self.rng.randrange(2 * self.row_w + 2)
        if bit < self.row_w:
            x ^= 1 << bit
        elif bit < 2 * self.row_w:
            y ^= 1 << (bit - self.row_w)
        elif bit == 2 * self.row_w:
            row_valid ^= 1
        else:
            parity ^= 1
        self.rows[bank][row] = (row_valid, x, y, parity)

    def restore(self, bank, row):
        self.rows[bank][row] = self.shadow[bank][row]

    def bad_rows(self):
        return [(b, r) for b in range(self.num_banks) for r in range(self.bank_rows)
                if self.is_bad(self.rows[b][r])]

    def clear_array(self):
        zero = (0, 0, 0, 0)
        self.shadow = [[zero] * self.bank_rows for _ in range(self.num_banks)]
        self.rows = [list(bank) for bank in self.shadow]

    # PORTS
    def slot(self, handle):
        value = int(handle.value)
        return value >> self.row_idx_w, value & (self.bank_rows - 1)

    def pack_read_data(self):
        value = 0
        for bank, (row_valid, x, y, parity) in enumerate(self.served):
            word = ((((self.served_en >> bank) & 1) << (self.read_w - 1))
                    | (row_valid << (2 * self.row_w + 1)) | (x << (self.row_w + 1))
                    | (y << 1) | parity)
            value |= word << (bank * self.read_w)
        return value

    def drive_inputs(self, refresh_ready=0, fix_ready=0):
        dut = self.dut
        dut.writer_scrub_init_done.value = self.init_done
        dut.csr_scrub_bank_en.value = self.bank_en
        dut.csr_scrub_shadow_en.value = self.shadow_en
        dut.writer_scrub_refresh_ready.value = refresh_ready
        dut.writer_scrub_fix_ready.value = fix_ready

    def sample(self):
        dut = self.dut
        return {
            "read_en": int(dut.scrub_bank_read_en.value),
            "read_row": int(dut.scrub_bank_read_row.value),
            "refresh_valid": int(dut.scrub_writer_refresh_valid.value),
            "refresh_slot": self.slot(dut.scrub_writer_refresh_slot),
            "fix_valid": int(dut.scrub_writer_fix_valid.value),
            "fix_slot": self.slot(dut.scrub_writer_fix_slot),
            "parity_err": int(dut.scrub_csr_parity_err.value),
            "parity_slot": self.slot(dut.scrub_csr_parity_slot),
            "bank_pass": int(dut.scrub_csr_bank_pass.value),
        }

    def assert_idle(self, seen):
        assert seen["read_en"] == 0, f"cycle {self.cycle}: bank read while idle"
        assert not seen["refresh_valid"], f"cycle {self.cycle}: refresh request while idle"
        assert not seen["fix_valid"], f"cycle {self.cycle}: fix request while idle"
        assert not seen["parity_err"], f"cycle {self.cycle}: parity error while idle"
        assert not seen["bank_pass"], f"cycle {self.cycle}: pass pulse while idle"

    # RESET
    async def reset(self, cycles=4):
        self.init_done = 0
        self.dut.rst_n.value = 0
        self.drive_inputs()
        self.dut.bank_scrub_read_data.value = 0
        self.driven_read_data = 0
        for _ in range(cycles):
            await FallingEdge(self.dut.clk)
            self.cycle += 1
            self.assert_idle(self.sample())
        self.dut.rst_n.value = 1
        self.model = BankSweepModel(self.num_banks, self.bank_rows)
        self.shadow_model = ShadowSweepModel(self.num_banks, self.bank_rows)
        self.served_en = 0
        self.writes.clear()
        self.parity_expected.clear()
        self.last_fix_raise = None
        self.previous = None

    def start_sweeps(self):
        self.init_done = 1
        self.sweep_start = self.cycle + 1

    # ONE CYCLE
    async def step(self):
        dut = self.dut
        await FallingEdge(dut.clk)
        self.cycle += 1
        seen = self.sample()
        before = self.previous

        # START, ENABLES AND HANDSHAKES
        if before is None or not before["init_done"]:
            self.assert_idle(seen)
        if seen["read_en"]:
            assert before["bank_en"], f"cycle {self.cycle}: bank read after the enable cleared"
        if seen["refresh_valid"]:
            if before["refresh_valid"] and not before["refresh_ready"]:
                assert seen["refresh_slot"] == before["refresh_slot"], (
                    f"cycle {self.cycle}: refresh slot changed while waiting")
            else:
                assert before["bank_en"], f"cycle {self.cycle}: refresh raised while disabled"
        elif before is not None and before["refresh_valid"]:
            assert before["refresh_ready"], f"cycle {self.cycle}: refresh request dropped"
        if seen["fix_valid"]:
            if before["fix_valid"] and not before["fix_ready"]:
                assert seen["fix_slot"] == before["fix_slot"], (
                    f"cycle {self.cycle}: fix slot changed while waiting")
            elif not before["fix_valid"]:
                assert before["shadow_en"], f"cycle {self.cycle}: fix raised while disabled"
                if self.last_fix_raise is not None:
                    gap = self.cycle - self.last_fix_raise
                    assert gap >= FIX_INTERVAL, f"cycle {self.cycle}: fix requests {gap} apart"
                self.last_fix_raise = self.cycle
        elif before is not None and before["fix_valid"]:
            assert before["fix_ready"], f"cycle {self.cycle}: fix request dropped"

        # PARITY ERROR REPORTS
        if seen["parity_err"]:
            assert self.parity_expected, f"cycle {self.cycle}: parity error without a refresh"
            expected = self.parity_expected.popleft()
            assert seen["parity_slot"] == expected, (
                f"cycle {self.cycle}: parity slot {seen['parity_slot']}, expected {expected}")
        else:
            assert not self.parity_expected, (
                f"cycle {self.cycle}: no parity error for refresh {self.parity_expected[0]}")

        # PASSES
        if seen["bank_pass"]:
            self.model.bank_pass()
            length = self.cycle - self.sweep_start
            if self.check_bound:
                assert length <= SWEEP_BOUND, f"sweep took {length} cycles"
            self.bank_passes.append(length)
            self.sweep_start = self.cycle

        # BANK READ PORT
        # Data of last cycle's reads is presented now. This cycle's reads
        # see the rows before this step's writes.
        read_data = self.pack_read_data()
        if read_data != self.driven_read_data:
            dut.bank_scrub_read_data.value = read_data
            self.driven_read_data = read_data
        self.served_en = seen["read_en"]
        if seen["read_en"]:
            results = {}
            for bank in range(self.num_banks):
                if (seen["read_en"] >> bank) & 1:
                    row = self.rows[bank][seen["read_row"]]
                    self.served[bank] = row
                    results[bank] = self.is_bad(row)
            self.model.read(seen["read_row"], results)
            self.reads += 1
            for hook in self.read_hooks:
                hook(seen["read_row"], results)

        # WRITER
        while self.writes and self.writes[0][0] <= self.cycle:
            _, bank, first, count = self.writes.popleft()
            for row in range(first, first + count):
                self.restore(bank, row)

        refresh_ready = int(self.rng.random() < self.refresh_ready_rate)
        fix_ready = int(self.rng.random() < self.fix_ready_rate)
        self.drive_inputs(refresh_ready, fix_ready)

        if seen["refresh_valid"] and refresh_ready:
            bank, row = seen["refresh_slot"]
            self.model.refresh(bank, row)
            width = self.widths[bank]
            self.writes.append((self.cycle + REFRESH_WRITE_STEPS, bank, row - row % width, width))
            self.parity_expected.append((bank, row))
        if seen["fix_valid"] and fix_ready:
            if self.shadow_model.fix(*seen["fix_slot"]):
                self.shadow_passes += 1
            self.fixes += 1

        seen.update(init_done=self.init_done, bank_en=self.bank_en, shadow_en=self.shadow_en,
                    refresh_ready=refresh_ready, fix_ready=fix_ready)
        self.previous = seen
        return seen

    async def run(self, cycles):
        for _ in range(cycles):
            await self.step()

    async def run_passes(self, count, limit=None):
        target = len(self.bank_passes) + count
        limit = limit or (count + 1) * SWEEP_BOUND
        for _ in range(limit):
            await self.step()
            if len(self.bank_passes) >= target:
                return
        raise AssertionError(f"{count} bank passes not seen within {limit} cycles")

    async def run_until(self, condition, limit, what):
        for _ in range(limit):
            seen = await self.step()
            if condition(seen):
                return seen
        raise AssertionError(f"{what} not seen within {limit} cycles")


async def start(dut, seed, init_delay=16):
    cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start())
    bench = ScrubBench(dut, seed)
    await bench.reset()
    for _ in range(init_delay):
        seen = await bench.step()
        bench.assert_idle(seen)
    bench.start_sweeps()
    return bench


def spread_banks(bench, count):
    step = max(1, bench.num_banks // count)
    return sorted(set(range(0, bench.num_banks, step)[:count]) | {bench.num_banks - 1})


@cocotb.test()
async def test_clean_sweep(dut):
    bench = await start(dut, 1)
    await bench.run_passes(3)
    assert bench.model.refreshed == [], f"refreshes on a clean array: {bench.model.refreshed}"
    assert bench.model.sweeps == [[], [], []]
    assert bench.reads == 3 * bench.bank_rows, f"{bench.reads} reads in three clean sweeps"
    dut._log.info("sweep lengths %s cycles", bench.bank_passes)


@cocotb.test()
async def test_single_bad_row(dut):
    bench = await start(dut, 2)
    bank = bench.num_banks // 2
    row = bench.bank_rows * 3 // 8 + 1
    bench.inject(bank, row)
    await bench.run_passes(2)
    assert bench.model.sweeps == [[(bank, row)], []]
    assert bench.bad_rows() == []


@cocotb.test()
async def test_bad_rows_in_several_banks(dut):
    bench = await start(dut, 3)
    row = bench.bank_rows // 2 + 3
    banks = spread_banks(bench, 4)
    for bank in banks:
        bench.inject(bank, row)

    # Two bad rows of one group: the refresh of the first rewrites both.
    group_bank = banks[0]
    bench.widths[group_bank] = 4
    group_row = bench.bank_rows // 4
    bench.inject(group_bank, group_row)
    bench.inject(group_bank, group_row + 1)

    expected = [(bank, row) for bank in banks] + [(group_bank, group_row)]

    # Two bad neighbours in single-row groups are refreshed one by one.
    if bench.num_banks > 1:
        single_bank = bench.num_banks - 1
        bench.widths[single_bank] = 1
        single_row = bench.bank_rows - LANES
        bench.inject(single_bank, single_row)
        bench.inject(single_bank, single_row + 1)
        expected += [(single_bank, single_row), (single_bank, single_row + 1)]

    await bench.run_passes(2)
    expected.sort()
    assert bench.model.sweeps == [expected, []]
    assert bench.model.rechecks[0] == [], (
        f"rows read again after their group was refreshed: {bench.model.rechecks[0]}")
    assert bench.bad_rows() == []


@cocotb.test()
async def test_row_rewritten_between_reads(dut):
    bench = await start(dut, 4)
    bank = bench.num_banks - 1
    row = bench.bank_rows // 3
    bench.inject(bank, row)
    rewrites = []

    def rewrite(read_row, results):
        if read_row == row and results.get(bank) and not rewrites:
            bench.restore(bank, row)
            rewrites.append(bench.cycle)

    bench.read_hooks.append(rewrite)
    await bench.run_passes(2)
    assert rewrites, "the bad row was never read"
    assert bench.model.rechecks[0] == [(bank, row)]
    assert bench.model.refreshed == [], f"refresh after a rewrite: {bench.model.refreshed}"


@cocotb.test()
async def test_enable_cleared_mid_sweep(dut):
    bench = await start(dut, 5)
    bench.check_bound = False
    row = bench.bank_rows // 2
    banks = spread_banks(bench, 3)
    for bank in banks:
        bench.widths[bank] = 1
        bench.inject(bank, row)

    # Stop both sweeps while the first refresh waits.
    bench.refresh_ready_rate = 0.0
    await bench.run_until(lambda seen: seen["refresh_valid"], 2 * SWEEP_BOUND, "refresh request")
    bench.bank_en = 0
    bench.shadow_en = 0
    await bench.run(20)
    bench.refresh_ready_rate = 1.0
    for _ in range(300):
        seen = await bench.step()
        assert seen["read_en"] == 0, "bank read while disabled"
    assert len(bench.model.refreshed) == 1, "the waiting refresh was not completed alone"
    bench.bank_en = 1
    bench.shadow_en = 1

    # Random stops and restarts through the rest of the sweeps.
    bench.refresh_ready_rate = 0.5
    bench.fix_ready_rate = 0.5
    for _ in range(40):
        await bench.run(bench.rng.randrange(20, 200))
        bench.bank_en ^= int(bench.rng.random() < 0.5)
        bench.shadow_en ^= int(bench.rng.random() < 0.5)
    bench.bank_en = 1
    bench.shadow_en = 1
    await bench.run_passes(2)
    assert bench.model.sweeps[0] == sorted((bank, row) for bank in banks)
    assert bench.model.sweeps[-1] == []
    assert bench.bad_rows() == []


@cocotb.test()
async def test_shadow_enable_cleared_mid_pass(dut):
    bench = await start(dut, 6)
    bench.bank_en = 0
    quads = bench.shadow_model.num_quads
    target = quads // 3
    await bench.run_until(lambda seen: bench.fixes >= target, quads * 4 * FIX_INTERVAL,
                          "a third of the fixes")
    bench.shadow_en = 0
    await bench.run(4 * FIX_INTERVAL)
    stopped = bench.fixes
    await bench.run(20 * FIX_INTERVAL)
    assert bench.fixes == stopped, "fix requests while the shadow sweep was disabled"
    bench.shadow_en = 1
    await bench.run_until(lambda seen: bench.shadow_passes == 1, quads * 4 * FIX_INTERVAL,
                          "the shadow pass")
    assert bench.reads == 0, "bank reads while the bank sweep was disabled"


@cocotb.test()
async def test_init_done_late(dut):
    bench = await start(dut, 7, init_delay=3000)
    bench.inject(0, 1)
    await bench.run_passes(1)
    assert bench.model.sweeps == [[(0, 1)]]
    assert bench.fixes > 0, "no shadow fix request after the initialization"


@cocotb.test()
async def test_refresh_ready_held_low(dut):
    bench = await start(dut, 8)
    bench.check_bound = False
    row = bench.bank_rows // 4 + 2
    banks = spread_banks(bench, 4)
    for bank in banks:
        bench.widths[bank] = 1
        bench.inject(bank, row)
    bench.inject(banks[0], row + 1)

    bench.refresh_ready_rate = 0.0
    await bench.run_until(lambda seen: seen["refresh_valid"], 2 * SWEEP_BOUND, "refresh request")
    reads = bench.reads
    for _ in range(5000):
        seen = await bench.step()
        assert seen["refresh_valid"], "refresh request dropped while waiting"
    assert bench.reads == reads, "the sweep went on while a refresh waited"

    bench.refresh_ready_rate = 0.3
    await bench.run_passes(2)
    expected = sorted([(bank, row) for bank in banks] + [(banks[0], row + 1)])
    assert bench.model.sweeps == [expected, []]
    assert bench.bad_rows() == []


@cocotb.test()
async def test_shadow_sweep(dut):
    bench = await start(dut, 9)
    bench.fix_ready_rate = 0.3
    quads = bench.shadow_model.num_quads
    await bench.run_until(lambda seen: bench.shadow_passes == 2, 3 * quads * 4 * FIX_INTERVAL,
                          "two shadow passes")
    assert bench.fixes == 2 * quads


@cocotb.test()
async def test_random_bad_rows(dut):
    bench = await start(dut, 10)
    bench.check_bound = False
    bench.refresh_ready_rate = 0.5
    bench.fix_ready_rate = 0.5
    rate = 24 / (bench.bank_rows * 4)  # about 24 injections a sweep
    injected = 0
    target = len(bench.bank_passes) + 3
    for _ in range(6 * SWEEP_BOUND):
        if bench.rng.random() < rate:
            bench.inject(bench.rng.randrange(bench.num_banks), bench.rng.randrange(bench.bank_rows))
            injected += 1
        await bench.step()
        if len(bench.bank_passes) >= target:
            break
    assert len(bench.bank_passes) >= target, "three sweeps did not finish"
    assert injected >= 30, f"only {injected} rows injected"

    # Rows hit after their read are repaired by the next sweep, and the
    # one after that finds nothing.
    await bench.run_passes(2)
    assert bench.model.sweeps[-1] == []
    assert bench.bad_rows() == []
    refreshed = sum(len(sweep) for sweep in bench.model.sweeps)
    dut._log.info("%d injections, %d refreshes, sweeps %s cycles", injected, refreshed,
                  bench.bank_passes)
    assert refreshed > 0


@cocotb.test()
async def test_reset_mid_sweep(dut):
    bench = await start(dut, 11)
    row = bench.bank_rows // 2
    bench.inject(0, row)
    bench.refresh_ready_rate = 0.0
    await bench.run_until(lambda seen: seen["refresh_valid"], 2 * SWEEP_BOUND, "refresh request")
    await bench.run(7)

    # The writer's initialization clears every row after a reset.
    await bench.reset(cycles=3)
    bench.clear_array()
    bench.refresh_ready_rate = 1.0
    seen = await bench.step()
    bench.assert_idle(seen)
    for _ in range(20):
        bench.assert_idle(await bench.step())
    bench.start_sweeps()
    bench.inject(bench.num_banks - 1, 1)
    await bench.run_passes(2)
    assert bench.model.sweeps == [[(bench.num_banks - 1, 1)], []]
