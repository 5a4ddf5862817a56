import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer

CLOCK_NS = 2.5
RANDOM_CYCLES = 3000


async def start(dut):
    Clock(dut.clk, CLOCK_NS, unit="ns").start()
    for name in (
        "ram2_a_rd_en", "ram2_a_wr_en", "ram2_b_rd_en", "ram2_b_wr_en",
        "ram1_a_en", "ram1_a_we", "ram1_b_en", "ram1_b_we",
        "fifo_in_valid", "fifo_out_ready", "gate_en", "gate_test_en",
    ):
        getattr(dut, name).value = 0
    dut.sync_rst_n.value = 1
    dut.rst_n.value = 0
    for _ in range(3):
        await RisingEdge(dut.clk)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1


class TwoPortRam:
    """Reference of one sol_ram_1r1w: new data on a same-address collision,
    rd_data held while rd_en is low."""

    def __init__(self, dut, prefix, rng):
        self.dut = dut
        self.prefix = prefix
        self.rng = rng
        self.width = len(self.sig("wr_data"))
        self.depth = 1 << len(self.sig("wr_addr"))
        self.mem = {}
        self.expected = None
        self.collisions = 0

    def sig(self, name):
        return getattr(self.dut, f"{self.prefix}_{name}")

    def drive(self, rd_en, rd_addr, wr_en, wr_addr, wr_data):
        self.sig("rd_en").value = rd_en
        self.sig("rd_addr").value = rd_addr
        self.sig("wr_en").value = wr_en
        self.sig("wr_addr").value = wr_addr
        self.sig("wr_data").value = wr_data
        if rd_en:
            if wr_en and wr_addr == rd_addr:
                self.expected = wr_data
                self.collisions += 1
            else:
                self.expected = self.mem[rd_addr]
        if wr_en:
            self.mem[wr_addr] = wr_data

    def drive_fill(self, addr):
        self.drive(0, 0, 1, addr, self.rng.getrandbits(self.width))

    def drive_random(self):
        rd_en = self.rng.random() < 0.6
        wr_en = self.rng.random() < 0.6
        rd_addr = self.rng.randrange(self.depth)
        wr_addr = rd_addr if self.rng.random() < 0.3 else self.rng.randrange(self.depth)
        self.drive(rd_en, rd_addr, wr_en, wr_addr, self.rng.getrandbits(self.width))

    def check(self, cycle):
        if self.expected is None:
            return
        seen = self.sig("rd_data").value
        assert seen.is_resolvable, f"{self.prefix} cycle {cycle}: rd_data {seen}"
        assert int(seen) == self.expected, (
            f"{self.prefix} cycle {cycle}: rd_data {int(seen):#x}, expected {self.expected:#x}"
        )


class OnePortRam:
    """Reference of one sol_ram_1p. With the macros, rdata is checked only
    in the cycle after a read."""

    def __init__(self, dut, prefix, rng, macros):
        self.dut = dut
        self.prefix = prefix
        self.rng = rng
        self.macros = macros
        self.width = len(self.sig("wdata"))
        self.depth = 1 << len(self.sig("addr"))
        self.mem = {}
        self.expected = None
        self.check_next = False

    def sig(self, name):
        return getattr(self.dut, f"{self.prefix}_{name}")

    def drive(self, en, we, addr, wdata):
        self.sig("en").value = en
        self.sig("we").value = we
        self.sig("addr").value = addr
        self.sig("wdata").value = wdata
        read = en and not we
        if read:
            self.expected = self.mem[addr]
        elif en and we:
            self.mem[addr] = wdata
            self.expected = None if self.macros else wdata
        self.check_next = read or not self.macros

    def drive_fill(self, addr):
        self.drive(1, 1, addr, self.rng.getrandbits(self.width))

    def drive_random(self):
        en = self.rng.random() < 0.7
        we = self.rng.random() < 0.4
        self.drive(en, we, self.rng.randrange(self.depth), self.rng.getrandbits(self.width))

    def check(self, cycle):
        if not self.check_next or self.expected is None:
            return
        seen = self.sig("rdata").value
        assert seen.is_resolvable, f"{self.prefix} cycle {cycle}: rdata {seen}"
        assert int(seen) == self.expected, (
            f"{self.prefix} cycle {cycle}: rdata {int(seen):#x}, expected {self.expected:#x}"
        )


async def run_rams(rams, rng):
    depth = max(ram.depth for ram in rams)
    for addr in range(depth):
        await FallingEdge(rams[0].dut.clk)
        for ram in rams:
            ram.drive_fill(addr % ram.depth)
    for cycle in range(RANDOM_CYCLES):
        await FallingEdge(rams[0].dut.clk)
        for ram in rams:
            ram.drive_random()
        await RisingEdge(rams[0].dut.clk)
        await ReadOnly()
        for ram in rams:
            ram.check(cycle)


def macro_scopes(dut):
    """Tile scopes that the macro mapping must have built."""
    return [
        dut.u_ram2_a.g_macro.g_row[1].g_col[0].g_rf128x64.u_macro,
        dut.u_ram2_b.g_macro.g_row[0].g_col[1].g_rf64x64.u_macro,
        dut.u_ram1_a.g_macro.g_row[1].g_col[0].g_ram_256x64.u_macro,
        dut.u_ram1_b.g_macro.g_row[0].g_col[3].g_ram7_64x28.u_macro,
    ]


@cocotb.test()
async def test_ram_1r1w_bypass_and_hold(dut):
    await start(dut)
    await ReadOnly()
    if int(dut.macros_on.value):
        for scope in macro_scopes(dut):
            assert scope._path, "macro tile missing"
    rng = random.Random(101)
    rams = [TwoPortRam(dut, "ram2_a", rng), TwoPortRam(dut, "ram2_b", rng)]
    await run_rams(rams, rng)
    assert all(ram.collisions > 100 for ram in rams), "too few same-address collisions"


@cocotb.test()
async def test_ram_1r1w_collision_every_cycle(dut):
    """Read and write the same address in consecutive cycles, then read it back."""
    await start(dut)
    rng = random.Random(102)
    ram = TwoPortRam(dut, "ram2_a", rng)
    for addr in range(ram.depth):
        await FallingEdge(dut.clk)
        ram.drive_fill(addr)
    addr = 17
    for cycle in range(64):
        await FallingEdge(dut.clk)
        ram.drive(1, addr, 1, addr, rng.getrandbits(ram.width))
        await RisingEdge(dut.clk)
        await ReadOnly()
        ram.check(cycle)
    for cycle in range(4):
        await FallingEdge(dut.clk)
        ram.drive(cycle == 0, addr, 0, 0, 0)
        await RisingEdge(dut.clk)
        await ReadOnly()
        ram.check(cycle)


@cocotb.test()
async def test_ram_1p(dut):
    await start(dut)
    await ReadOnly()
    macros = int(dut.macros_on.value) == 1
    rng = random.Random(103)
    rams = [OnePortRam(dut, "ram1_a", rng, macros), OnePortRam(dut, "ram1_b", rng, macros)]
    await run_rams(rams, rng)


@cocotb.test()
async def test_fifo_order_and_flags(dut):
    await start(dut)
    rng = random.Random(104)
    depth = 4
    width = len(dut.fifo_in_data)
    queue = []
    pushes = 0
    refused = 0
    for cycle in range(RANDOM_CYCLES):
        await FallingEdge(dut.clk)
        if cycle == RANDOM_CYCLES // 2:
            dut.rst_n.value = 0
            await Timer(1, unit="ns")
            queue.clear()
            dut.rst_n.value = 1
        phase = (cycle // 200) % 3
        in_p, out_p = [(0.8, 0.3), (0.3, 0.8), (0.6, 0.6)][phase]
        in_valid = rng.random() < in_p
        out_ready = rng.random() < out_p
        in_data = rng.getrandbits(width)
        dut.fifo_in_valid.value = in_valid
        dut.fifo_in_data.value = in_data
        dut.fifo_out_ready.value = out_ready
        await Timer(0.1, unit="ns")
        assert int(dut.fifo_count.value) == len(queue), f"cycle {cycle}: count"
        assert int(dut.fifo_in_ready.value) == (len(queue) < depth), f"cycle {cycle}: in_ready"
        assert int(dut.fifo_out_valid.value) == (len(queue) > 0), f"cycle {cycle}: out_valid"
        if queue:
            assert int(dut.fifo_out_data.value) == queue[0], f"cycle {cycle}: out_data"
        push = in_valid and len(queue) < depth
        pop = out_ready and len(queue) > 0
        refused += in_valid and not push
        if pop:
            queue.pop(0)
        if push:
            queue.append(in_data)
            pushes += 1
    assert pushes > 1000 and refused > 100


@cocotb.test()
async def test_reset_sync_release(dut):
    await start(dut)
    stages = 2
    for trial in range(6):
        await RisingEdge(dut.clk)
        await Timer(300 + 300 * trial, unit="ps")
        dut.sync_rst_n.value = 0
        await Timer(0.05, unit="ns")
        assert int(dut.sync_rst_sync_n.value) == 0, "reset not asserted at once"
        for _ in range(trial % 3 + 1):
            await RisingEdge(dut.clk)
        await Timer(0.4, unit="ns")
        dut.sync_rst_n.value = 1
        for edge in range(1, stages + 2):
            await RisingEdge(dut.clk)
            await ReadOnly()
            expected = 1 if edge >= stages else 0
            assert int(dut.sync_rst_sync_n.value) == expected, f"trial {trial}, edge {edge}"


@cocotb.test()
async def test_clock_gate(dut):
    await start(dut)
    rng = random.Random(105)
    for cycle in range(400):
        await FallingEdge(dut.clk)
        en = rng.random() < 0.5
        test_en = rng.random() < 0.2
        dut.gate_en.value = en
        dut.gate_test_en.value = test_en
        await Timer(0.2, unit="ns")
        assert int(dut.gate_gclk.value) == 0, f"cycle {cycle}: gclk high while clk low"
        await RisingEdge(dut.clk)
        await Timer(0.1, unit="ns")
        expected = int(en or test_en)
        assert int(dut.gate_gclk.value) == expected, f"cycle {cycle}: gclk"
        # Enable changes in the high phase must not reach gclk.
        dut.gate_en.value = rng.random() < 0.5
        dut.gate_test_en.value = rng.random() < 0.5
        await Timer(0.5, unit="ns")
        assert int(dut.gate_gclk.value) == expected, f"cycle {cycle}: gclk glitch"
