import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge
from cocotb.types import LogicArray

from bank_model import LANES, BankModel, Key, Outputs, Read, Stimulus, Write, exact_row


class BankBench:
    def __init__(self, dut):
        self.dut = dut
        self.rows = len(dut.match)
        self.row_width = len(dut.read_x)
        self.all_ones = (1 << self.row_width) - 1
        self.model = BankModel(self.rows, self.row_width)
        self.expected = deque()
        self.cycle = 0
        self.checked = 0
        self.last_match = 0

    # DRIVE AND CHECK
    def drive(self, stimulus):
        dut = self.dut
        dut.key_en.value = int(stimulus.key.en)
        dut.key_lanes.value = self.pack(stimulus.key.lanes)
        write = stimulus.write
        dut.write_en.value = int(write.en)
        dut.write_row.value = write.row
        dut.write_width_log2.value = write.width_log2
        dut.write_valid.value = sum(int(bool(v)) << i for i, v in enumerate(write.valid))
        dut.write_x.value = self.pack(write.x)
        dut.write_y.value = self.pack(write.y)
        dut.write_parity_invert.value = int(write.parity_invert)
        dut.read_en.value = int(stimulus.read.en)
        dut.read_row.value = stimulus.read.row

    def pack(self, lanes):
        return sum((value & self.all_ones) << (lane * self.row_width) for lane, value in enumerate(lanes))

    def value(self, handle, name):
        value = handle.value
        assert value.is_resolvable, f"cycle {self.cycle}: {name} is unknown ({value})"
        return value.to_unsigned() if isinstance(value, LogicArray) else int(value)

    def check(self, expected):
        dut = self.dut
        match = self.value(dut.match, "match")
        if match != expected.match:
            extra = [r for r in range(self.rows) if (match >> r) & 1 and not (expected.match >> r) & 1]
            missing = [r for r in range(self.rows) if (expected.match >> r) & 1 and not (match >> r) & 1]
            raise AssertionError(f"cycle {self.cycle}: match vector differs, extra rows {extra}, missing rows {missing}")
        self.last_match = match
        read = expected.read
        read_valid = self.value(dut.read_valid, "read_valid")
        assert read_valid == int(read.valid), f"cycle {self.cycle}: read valid {read_valid}, expected {int(read.valid)}"
        if read.valid:
            row_valid = self.value(dut.read_row_valid, "read_row_valid")
            assert row_valid == int(read.row_valid), f"cycle {self.cycle}: read row valid {row_valid}"
            if read.x is not None:
                x = self.value(dut.read_x, "read_x")
                y = self.value(dut.read_y, "read_y")
                parity = self.value(dut.read_parity, "read_parity")
                assert (x, y) == (read.x, read.y), f"cycle {self.cycle}: read data {x:x}/{y:x}, expected {read.x:x}/{read.y:x}"
                assert parity == read.parity, f"cycle {self.cycle}: read parity {parity}, expected {read.parity}"
        self.checked += 1

    async def step(self, stimulus=None, release_reset=False):
        """Drive one cycle and check the outputs that are due.

        The testbench top registers every input once, so a stimulus driven
        before edge n reaches the bank in cycle n and its outputs appear
        after edge n + 1."""
        stimulus = stimulus or Stimulus()
        await FallingEdge(self.dut.clk)
        self.drive(stimulus)
        if release_reset:
            self.dut.rst_n.value = 1
        self.expected.append(self.model.step(stimulus))
        await RisingEdge(self.dut.clk)
        await ReadOnly()
        self.cycle += 1
        if len(self.expected) > 1:
            self.check(self.expected.popleft())
        return self.last_match

    async def flush(self):
        await self.step()
        await self.step()

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
        self.drive(Stimulus())
        dut.rst_n.value = 0
        for _ in range(3):
            await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        self.expected.append(Outputs())

    async def reset(self, cycles=2):
        """Reset in mid-traffic. Work in flight is dropped, every row turns
        invalid and the stored bits are no longer known."""
        await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 0
        self.drive(Stimulus())
        self.expected.clear()
        self.model.valid = [False] * self.rows
        self.model.x = [None] * self.rows
        self.model.y = [None] * self.rows
        self.model.parity = [None] * self.rows
        for _ in range(cycles):
            await RisingEdge(self.dut.clk)
            await ReadOnly()
            self.check(Outputs())
        self.expected.append(Outputs())

    # STIMULUS HELPERS
    def write_stimulus(self, row, width_log2, xs, ys, valid=None, parity_invert=False):
        group = 1 << width_log2
        valid = valid if valid is not None else [1] * group
        pad = [0] * (LANES - group)
        return Write(True, row, width_log2, list(valid) + pad, list(xs) + pad, list(ys) + pad, parity_invert)

    async def write(self, row, width_log2, xs, ys, valid=None, parity_invert=False):
        await self.step(Stimulus(write=self.write_stimulus(row, width_log2, xs, ys, valid, parity_invert)))

    async def write_exact(self, row, width_log2, values, valid=None):
        rows = [exact_row(value, self.row_width) for value in values]
        await self.write(row, width_log2, [r[0] for r in rows], [r[1] for r in rows], valid)

    async def search(self, lanes):
        """Search and return the match vector seen by the bank."""
        await self.step(Stimulus(key=Key(True, list(lanes))))
        return await self.step()

    async def read_all(self):
        for row in range(self.rows):
            await self.step(Stimulus(read=Read(True, row)))
        await self.flush()


def bits(vector):
    return [r for r in range(vector.bit_length()) if (vector >> r) & 1]


async def new_bench(dut):
    bench = BankBench(dut)
    await bench.start()
    return bench


# DIRECTED TESTS
@cocotb.test()
async def reset_leaves_bank_empty(dut):
    bench = await new_bench(dut)
    rng = random.Random(11)
    for _ in range(4):
        match = await bench.search([rng.getrandbits(bench.row_width) for _ in range(LANES)])
        assert match == 0
    await bench.read_all()
    await bench.search([0] * LANES)
    assert bench.checked >= bench.rows


@cocotb.test()
async def bit_encoding(dut):
    bench = await new_bench(dut)
    # bit 0 must be 1, bit 1 must be 0, bit 2 is don't care
    x = 0b001
    y = 0b010
    await bench.write(0, 0, [x], [y])
    for key in range(8):
        match = await bench.search([key, 0, 0, 0])
        expected = 1 if (key & 1) and not (key & 2) else 0
        assert (match & 1) == expected, f"key {key:03b}: row 0 match {match & 1}"

    # a 11 pair matches no key
    await bench.write(0, 0, [x | 0b1000], [y | 0b1000])
    for key in range(16):
        assert (await bench.search([key, 0, 0, 0])) & 1 == 0
    await bench.flush()


@cocotb.test()
async def entry_widths(dut):
    bench = await new_bench(dut)
    rng = random.Random(12)
    rows = bench.rows
    values = [rng.getrandbits(bench.row_width) for _ in range(12)]

    # a single row takes entry row 0 whatever lane it sits in
    await bench.write_exact(5, 0, values[0:4])
    assert bits(await bench.search([0, values[0], 0, 0])) == [5]
    assert await bench.search([0, values[1], 0, 0]) == 0

    # a pair takes entry rows 0 and 1, in the upper half of a quad too
    await bench.write_exact(8, 1, values[4:6])
    await bench.write_exact(rows - 6, 1, values[6:8])
    assert bits(await bench.search([values[4], values[5], values[6], values[7]])) == [8, 9, rows - 6, rows - 5]

    # a quad in the last aligned quad of the bank
    last = rows - 4
    await bench.write_exact(last, 2, values[8:12])
    assert bits(await bench.search(values[8:12])) == [last, last + 1, last + 2, last + 3]
    assert bits(await bench.search([values[8], 0, values[10], 0])) == [last, last + 2]

    for row in [5, 8, 9, rows - 6, rows - 5] + list(range(last, rows)):
        await bench.step(Stimulus(read=Read(True, row)))
    await bench.flush()


@cocotb.test()
async def same_cycle_search_and_write(dut):
    bench = await new_bench(dut)
    rng = random.Random(13)
    width = bench.row_width
    for row, width_log2 in [(0, 0), (bench.rows - 1, 0), (bench.rows - 4, 2), (4, 1)]:
        group = 1 << width_log2
        old = [rng.getrandbits(width) for _ in range(group)]
        new = [rng.getrandbits(width) for _ in range(group)]
        await bench.write_exact(row, width_log2, old)
        lanes_old = [0] * LANES
        lanes_new = [0] * LANES
        for entry_row in range(group):
            lanes_old[(row + entry_row) % LANES] = old[entry_row]
            lanes_new[(row + entry_row) % LANES] = new[entry_row]
        group_bits = sum(1 << (row + i) for i in range(group))

        # old contents answer the search in the write cycle, new ones after
        new_rows = [exact_row(v, width) for v in new]
        write = bench.write_stimulus(row, width_log2, [r[0] for r in new_rows], [r[1] for r in new_rows])
        await bench.step(Stimulus(key=Key(True, lanes_old), write=write, read=Read(True, row)))
        await bench.step(Stimulus(key=Key(True, lanes_old)))
        assert bench.last_match & group_bits == group_bits, "search in the write cycle missed the old entry"
        await bench.step(Stimulus(key=Key(True, lanes_new)))
        assert bench.last_match & group_bits == 0, "old entry still matches after the write"
        await bench.step()
        assert bench.last_match & group_bits == group_bits, "new entry does not match"

        # an invalidation in the search cycle still lets the old row answer
        invalidate = bench.write_stimulus(row, width_log2, [0] * group, [0] * group, [0] * group)
        await bench.step(Stimulus(key=Key(True, lanes_new), write=invalidate))
        await bench.step(Stimulus(key=Key(True, lanes_new)))
        assert bench.last_match & group_bits == group_bits
        await bench.step()
        assert bench.last_match & group_bits == 0
    await bench.flush()


@cocotb.test()
async def all_rows_match(dut):
    bench = await new_bench(dut)
    rng = random.Random(14)
    everything = (1 << bench.rows) - 1
    for row in range(0, bench.rows, LANES):
        await bench.write(row, 2, [0] * LANES, [0] * LANES)
    for _ in range(4):
        assert await bench.search([rng.getrandbits(bench.row_width) for _ in range(LANES)]) == everything

    # a bank left out of the lookup reports nothing
    await bench.step(Stimulus(key=Key(False, [0] * LANES)))
    assert await bench.step() == 0
    assert await bench.search([0] * LANES) == everything
    await bench.flush()


@cocotb.test()
async def no_row_matches(dut):
    bench = await new_bench(dut)
    rng = random.Random(15)
    width = bench.row_width
    value = rng.getrandbits(width)
    for row in range(0, bench.rows, LANES):
        await bench.write_exact(row, 2, [value] * LANES)
    assert await bench.search([value] * LANES) == (1 << bench.rows) - 1
    assert await bench.search([value ^ 1] * LANES) == 0

    # one 11 pair per row blocks every key
    for row in range(0, bench.rows, LANES):
        await bench.write(row, 2, [1 << (row % width)] * LANES, [1 << (row % width)] * LANES)
    for _ in range(4):
        assert await bench.search([rng.getrandbits(width) for _ in range(LANES)]) == 0
    await bench.flush()


@cocotb.test()
async def invalid_rows(dut):
    bench = await new_bench(dut)
    rng = random.Random(16)
    expected = 0
    for row in range(0, bench.rows, LANES):
        valid = [rng.randint(0, 1) for _ in range(LANES)]
        expected |= sum(v << (row + i) for i, v in enumerate(valid))
        await bench.write(row, 2, [0] * LANES, [0] * LANES, valid)
    assert await bench.search([0] * LANES) == expected
    assert expected not in (0, (1 << bench.rows) - 1)
    await bench.read_all()


@cocotb.test()
async def parity_on_scrub_read(dut):
    bench = await new_bench(dut)
    rng = random.Random(17)
    width = bench.row_width
    inverted = set()
    for quad in range(0, bench.rows, LANES):
        # every width in every quad, so lanes 1 to 3 lead an entry too
        width_log2 = (quad // LANES) % 3
        group = 1 << width_log2
        for row in range(quad, quad + LANES, group):
            invert = rng.random() < 0.5
            if invert:
                inverted.add(row)
            xs = [rng.getrandbits(width) for _ in range(group)]
            ys = [rng.getrandbits(width) for _ in range(group)]
            await bench.write(row, width_log2, xs, ys, [rng.randint(0, 1) for _ in range(group)], invert)
    assert inverted, "no entry planted"
    await bench.read_all()

    # the stored parity differs from the row's own parity on the first row of
    # a planted entry only
    for row in range(bench.rows):
        model = bench.model
        own = (bin(model.x[row]).count("1") + bin(model.y[row]).count("1") + int(model.valid[row])) & 1
        assert (model.parity[row] != own) == (row in inverted), f"row {row}"

    # a read in the write cycle returns the old row
    await bench.step(Stimulus(read=Read(True, 3), write=bench.write_stimulus(0, 2, [1] * 4, [2] * 4, parity_invert=True)))
    await bench.step(Stimulus(read=Read(True, 3)))
    await bench.flush()


@cocotb.test()
async def planted_parity_first_row(dut):
    bench = await new_bench(dut)
    rng = random.Random(19)
    width = bench.row_width
    for row, width_log2 in [(0, 1), (6, 1), (bench.rows - 4, 2), (8, 2), (13, 0)]:
        group = 1 << width_log2
        xs = [rng.getrandbits(width) for _ in range(group)]
        ys = [rng.getrandbits(width) for _ in range(group)]
        await bench.write(row, width_log2, xs, ys, parity_invert=True)
        for entry_row in range(group):
            await bench.step(Stimulus(read=Read(True, row + entry_row)))
        await bench.flush()
        seen = []
        for entry_row in range(group):
            own = (bin(xs[entry_row]).count("1") + bin(ys[entry_row]).count("1") + 1) & 1
            seen.append(bench.model.parity[row + entry_row] ^ own)
        assert seen == [1] + [0] * (group - 1), f"row {row} width {group}: inverted rows {seen}"

        # a clean rewrite of the same entry clears the planted row
        await bench.write(row, width_log2, xs, ys)
        for entry_row in range(group):
            await bench.step(Stimulus(read=Read(True, row + entry_row)))
        await bench.flush()


@cocotb.test()
async def reset_in_traffic(dut):
    bench = await new_bench(dut)
    source = RandomStimulus(random.Random(18), bench.rows, bench.row_width)
    for row in range(0, bench.rows, LANES):
        await bench.step(Stimulus(source.key(), source.write(row, 2), Read(True, row)))
    for _ in range(20):
        await bench.step(source.cycle())
    await bench.reset()

    # search, write and read in the first cycle after reset
    everything = [0] * LANES
    await bench.step(Stimulus(Key(True, everything), bench.write_stimulus(0, 2, everything, everything),
                              Read(True, 0)), release_reset=True)
    await bench.step(Stimulus(Key(True, everything), read=Read(True, 1)))
    assert await bench.step() == 0xF
    for _ in range(100):
        await bench.step(source.cycle())
    await bench.flush()


# RANDOM TESTS
class RandomStimulus:
    """Rows with many don't-care bits drawn around a few base values, so
    several rows match most keys."""

    def __init__(self, rng, rows, width):
        self.rng = rng
        self.rows = rows
        self.width = width
        self.all_ones = (1 << width) - 1
        self.bases = [rng.getrandbits(width) for _ in range(4)]

    def care_mask(self):
        count = self.rng.choice([0, 1, 2, 3, 4, 8, 16, self.width])
        mask = 0
        for position in self.rng.sample(range(self.width), count):
            mask |= 1 << position
        return mask

    def row(self):
        rng = self.rng
        value = rng.choice(self.bases)
        care = self.care_mask()
        if rng.random() < 0.2:
            value ^= 1 << rng.randrange(self.width)
        x = value & care
        y = ~value & care & self.all_ones
        if rng.random() < 0.05:
            blocked = 1 << rng.randrange(self.width)
            x |= blocked
            y |= blocked
        return x, y

    def write(self, row=None, width_log2=None):
        rng = self.rng
        width_log2 = rng.randint(0, 2) if width_log2 is None else width_log2
        group = 1 << width_log2
        if row is None:
            row = rng.randrange(self.rows // group) * group
        pairs = [self.row() for _ in range(group)]
        valid = [int(rng.random() < 0.85) for _ in range(group)]
        pad = [0] * (LANES - group)
        return Write(True, row, width_log2, valid + pad, [p[0] for p in pairs] + pad,
                     [p[1] for p in pairs] + pad, rng.random() < 0.1)

    def key(self):
        rng = self.rng
        lanes = []
        for _ in range(LANES):
            value = rng.choice(self.bases)
            for _ in range(rng.choice([0, 0, 1, 2])):
                value ^= 1 << rng.randrange(self.width)
            lanes.append(value)
        return Key(rng.random() < 0.85, lanes)

    def cycle(self):
        rng = self.rng
        write = self.write() if rng.random() < 0.4 else Write()
        read = Read(True, rng.randrange(self.rows)) if rng.random() < 0.5 else Read()
        return Stimulus(self.key(), write, read)


async def random_run(dut, seed, cycles):
    bench = await new_bench(dut)
    rng = random.Random(seed)
    source = RandomStimulus(rng, bench.rows, bench.row_width)
    for row in range(0, bench.rows, LANES):
        await bench.step(Stimulus(source.key(), source.write(row, 2), Read()))
    several = 0
    for _ in range(cycles):
        match = await bench.step(source.cycle())
        if bin(match).count("1") >= 2:
            several += 1
    await bench.flush()
    dut._log.info(f"{bench.checked} cycles checked, {several} with several matching rows")
    assert bench.checked >= cycles
    assert several > cycles // 4, f"only {several} cycles had several matching rows"


@cocotb.test()
async def random_seed_1(dut):
    await random_run(dut, 101, 4000)


@cocotb.test()
async def random_seed_2(dut):
    await random_run(dut, 202, 4000)


@cocotb.test()
async def random_seed_3(dut):
    await random_run(dut, 303, 4000)
