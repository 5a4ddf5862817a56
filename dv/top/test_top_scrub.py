import cocotb

from tcam_env import SCRUB_REGISTERS, TcamEnv, TestbenchError, build_config, random_pause
from solmodel import RELEASE, ROWS_PER_ENTRY, Cause, Reg, Table
from solmodel.scrub import REPAIR_MARGIN

INJECT_PARITY = 0x10
INJECT_SHADOW_CORRECTABLE = 0x4
INJECT_SHADOW_UNCORRECTABLE = 0x8
QUAD_ROWS = 4
BANK_ONLY = 0x1
SHADOW_ONLY = 0x2
BOTH_SWEEPS = 0x3
R4_BANK = 0
A4_BANK = 1


class ScrubBench:
    """An R4 and an A4 bank with entries, lookups aimed at chosen entries, and faults planted on them."""

    def __init__(self, env, tables, ranges):
        self.env = env
        self.tables = tables
        self.ranges = ranges
        self.rng = env.rng
        self.targets = []
        self.latencies = []
        self.planted = None

    @classmethod
    async def start(cls, dut, config, seed):
        env = TcamEnv(dut, seed=seed, config=config)
        await env.reset()
        await env.wait_init()
        tables, ranges = await env.setup_standard(numbers=[0, 2, 3])
        bench = cls(env, tables, ranges)
        await env.command(tables.move(R4_BANK, Table.R4))
        await env.command(tables.move(A4_BANK, Table.A4))
        for table, bank in ((Table.R4, R4_BANK), (Table.A4, A4_BANK)):
            for _ in range(8):
                row = bench.free_row(table, bank)
                await env.command(bench.write(table, bank, row))
        await env.write(Reg.IRQ_ENABLE, 0x3F)
        return bench

    def free_rows(self, table, bank, quad_offset=None):
        """Free aligned rows, optionally at a given offset inside their group of four rows."""
        step = ROWS_PER_ENTRY[table]
        return [
            row
            for row in range(0, self.env.config.bank_rows, step)
            if (bank, row) not in self.tables.slots and quad_offset in (None, row % QUAD_ROWS)
        ]

    def free_row(self, table, bank, quad_offset=None):
        return self.rng.choice(self.free_rows(table, bank, quad_offset))

    def write(self, table, bank, row):
        value, mask = self.tables.random_entry(table, self.tables.acl_selectors(table))
        return self.tables.write(table, bank, row, value, mask, self.rng.getrandbits(24))

    def request(self):
        """Half of the lookups aim at a planted entry."""
        if self.targets and self.rng.random() < 0.5:
            table, bank, row = self.rng.choice(self.targets)
            entry = self.tables.slots.get((bank, row))
            if entry is not None:
                number = 2 if table == Table.R4 else 3
                profile = self.tables.profiles[number]
                if table == Table.R4:
                    header = self.tables.headers.route_header(profile, table, entry.value, entry.mask)
                else:
                    header = self.tables.headers.acl_header(profile, self.ranges, table, entry.value, entry.mask)
                return header, number | self.rng.getrandbits(16) << 4
        return self.tables.lookup(self.ranges)

    async def plant(self, inject, table, bank, quad_offset=None):
        """Arm ERR_INJECT and write an entry, which takes the fault."""
        env = self.env
        row = self.free_row(table, bank, quad_offset)
        await env.wait_until(env.commands_idle, 20000, "end of the commands before a planted fault")
        await env.write(Reg.ERR_INJECT, inject)
        await env.command(self.write(table, bank, row))
        self.targets.append((table, bank, row))
        self.planted = env.cycle
        return row

    async def poll(self, addr, what):
        """Check a scrub register; log how long the fault took once the model has seen it found."""
        env = self.env
        await env.check_read(addr, quiet=addr not in SCRUB_REGISTERS)
        if self.planted is not None and env.model.scrub_settled():
            found = env.reads[-1].r_cycle - self.planted
            self.latencies.append(found)
            self.planted = None
            env.log.info("%s found and counted within %d cycles of the write or the resume", what, found)

    async def wait_found(self, addr, what):
        """Poll a scrub register until the model has seen every planted fault found."""
        env = self.env
        interval = max(32, env.config.scrub_bound // 100)
        while self.planted is not None:
            await self.poll(addr, what)
            await env.cycles(interval)

    async def wait_passes_above(self, passes):
        """Poll SCRUB_PASSES until a sweep completes, which must happen within the bound."""
        env = self.env
        start = env.cycle
        interval = max(32, env.config.scrub_bound // 100)
        while await env.check_read(Reg.SCRUB_PASSES, quiet=False) <= passes:
            if env.cycle - start > env.config.scrub_bound + REPAIR_MARGIN:
                env.error(f"SCRUB_PASSES stayed at {passes} for {env.cycle - start} cycles of a running sweep")
                break
            await env.cycles(interval)

    def report(self):
        bound = self.env.config.scrub_bound
        worst = max(self.latencies, default=0)
        self.env.log.info("scrub repairs seen within %d cycles at worst (bound %d + %d)", worst, bound, REPAIR_MARGIN)


async def run_parity(dut, config, seed=71, recheck=False):
    """A parity error on an R4 and on an A4 entry, found and repaired while lookups hit them."""
    bench = await ScrubBench.start(dut, config, seed)
    env = bench.env
    env.start_traffic(bench.request)
    for table, bank in ((Table.R4, R4_BANK), (Table.A4, A4_BANK)):
        row = await bench.plant(INJECT_PARITY, table, bank)
        await bench.wait_found(Reg.PARITY_ERR_CNT, f"parity error at bank {bank} row {row}")
        await env.check_read(Reg.PARITY_ERR_SLOT, quiet=False)
        await env.cycles(64)
    if recheck:
        # A repaired row is not counted again
        await env.cycles(config.scrub_bound + REPAIR_MARGIN)
        await env.check_read(Reg.PARITY_ERR_CNT, quiet=False)
    env.stop_traffic()
    await env.check_read(Reg.ERR_INJECT)
    await env.check_read(Reg.IRQ_STATUS)
    await env.check_irq()
    for word in sorted({(bank * config.bank_rows + row) // 32 for _, bank, row in bench.targets}):
        await env.check_read(Reg.HIT + 4 * word)

    # Clear the count and the cause
    await env.write(Reg.PARITY_ERR_CNT, 0)
    await env.write(Reg.IRQ_STATUS, 1 << Cause.SCRUB_PARITY)
    for addr in (Reg.PARITY_ERR_CNT, Reg.PARITY_ERR_SLOT, Reg.IRQ_STATUS):
        await env.check_read(addr)
    await env.check_irq()
    bench.report()
    await env.finish()


async def run_shadow(dut, config, seed=72, offsets=range(QUAD_ROWS), recheck=True):
    """Correctable and uncorrectable shadow words at the given row offsets of a shadow quad."""
    bench = await ScrubBench.start(dut, config, seed)
    env = bench.env

    for quad_offset in offsets:
        # Correctable: written back, cause 5
        row = await bench.plant(INJECT_SHADOW_CORRECTABLE, Table.R4, R4_BANK, quad_offset)
        await bench.wait_found(Reg.IRQ_STATUS, f"correctable shadow word at row {row}")
        await env.check_irq()
        for _ in range(40):
            env.lookup(*bench.request())
        await env.quiet()
        await env.write(Reg.IRQ_STATUS, 1 << Cause.SCRUB_SHADOW_CORRECTED)

        # Uncorrectable: counted and captured, cause 2
        row = await bench.plant(INJECT_SHADOW_UNCORRECTABLE, Table.R4, R4_BANK, quad_offset)
        await bench.wait_found(Reg.SHADOW_ERR_CNT, f"uncorrectable shadow word at row {row}")
        await shadow_cleanup(bench, row, recheck)
    bench.report()
    await env.finish()


async def shadow_cleanup(bench, row, recheck):
    """Check what the uncorrectable word left, then rewrite it, which ends its loss."""
    env = bench.env
    for addr in (Reg.SHADOW_ERR_SLOT, Reg.IRQ_STATUS, Reg.PARITY_ERR_CNT):
        await env.check_read(addr)
    for _ in range(40):
        env.lookup(*bench.request())
    await env.quiet()

    # The row is marked lost, so the next passes find it and count nothing
    await env.write(Reg.IRQ_STATUS, 1 << Cause.SHADOW_UNCORRECTABLE)
    if recheck:
        await env.cycles(env.config.scrub_bound + REPAIR_MARGIN)
    for addr in (Reg.IRQ_STATUS, Reg.SHADOW_ERR_CNT, Reg.SHADOW_ERR_SLOT):
        await env.check_read(addr)

    await env.command(bench.write(Table.R4, R4_BANK, row))
    await env.cycles(REPAIR_MARGIN)
    await env.write(Reg.IRQ_STATUS, 1 << Cause.SHADOW_UNCORRECTABLE)
    await env.write(Reg.SHADOW_ERR_CNT, 0)
    if recheck:
        await env.cycles(env.config.scrub_bound + REPAIR_MARGIN)
    for addr in (Reg.IRQ_STATUS, Reg.SHADOW_ERR_CNT, Reg.SHADOW_ERR_SLOT):
        await env.check_read(addr)
    await env.check_irq()


async def run_control(dut, config, seed=73, shadow=True):
    """SCRUB_CTRL stops each sweep at once and resumes it, and SCRUB_PASSES stops counting."""
    bench = await ScrubBench.start(dut, config, seed)
    env = bench.env
    hold = 3000

    # Bank sweep stopped
    await env.write(Reg.SCRUB_CTRL, SHADOW_ONLY)
    await env.check_read(Reg.SCRUB_PASSES)
    await bench.plant(INJECT_PARITY, Table.R4, R4_BANK)
    for _ in range(3):
        await env.cycles(hold // 3)
        passes = await env.check_read(Reg.SCRUB_PASSES)
        await env.check_read(Reg.PARITY_ERR_CNT)
        await env.check_read(Reg.IRQ_STATUS)

    # Resumed
    await env.write(Reg.SCRUB_CTRL, BOTH_SWEEPS)
    bench.planted = env.cycle
    await bench.wait_found(Reg.PARITY_ERR_CNT, "parity error planted while the bank sweep was stopped")
    await bench.wait_passes_above(passes)
    await env.write(Reg.SCRUB_PASSES, 0)
    await env.check_read(Reg.SCRUB_PASSES)

    if shadow:
        # Shadow sweep stopped, then resumed
        await env.write(Reg.SCRUB_CTRL, BANK_ONLY)
        await bench.plant(INJECT_SHADOW_CORRECTABLE, Table.R4, R4_BANK, quad_offset=0)
        await env.cycles(hold)
        await env.check_read(Reg.IRQ_STATUS)
        await env.write(Reg.SCRUB_CTRL, BOTH_SWEEPS)
        bench.planted = env.cycle
        await bench.wait_found(Reg.IRQ_STATUS, "shadow word planted while the shadow sweep was stopped")
    await env.check_read(Reg.SCRUB_CTRL)
    bench.report()
    await env.finish()


async def run_repair_in_traffic(dut, config, seed=74):
    """A parity repair of an entry while SLOT_WRITEs to its neighbours and lookups run every cycle."""
    bench = await ScrubBench.start(dut, config, seed)
    env = bench.env
    rng = bench.rng
    env.cpl_sink.set_pause_generator(random_pause(rng, 0.3))
    env.start_traffic(bench.request)
    for table, bank in ((Table.A4, A4_BANK), (Table.R4, R4_BANK)):
        row = await bench.plant(INJECT_PARITY, table, bank)
        target = (bank, row)
        start = env.cycle
        while bench.planted is not None:
            if env.cycle - start > 2 * (config.scrub_bound + REPAIR_MARGIN):
                raise TestbenchError("the planted parity error was not settled")
            if env.cmd_source.count() < 2:
                other_table, other_bank = rng.choice([(Table.R4, R4_BANK), (Table.A4, A4_BANK)])
                entries = [slot for slot, entry in bench.tables.slots.items()
                           if slot[0] == other_bank and slot != target]
                # A full bank takes an invalidate, so the neighbour writes never run out of rows
                if entries and (not bench.free_rows(other_table, other_bank) or rng.random() < 0.4):
                    env.send_command(bench.tables.invalidate(other_table, *rng.choice(entries)))
                else:
                    env.send_command(bench.write(other_table, other_bank, bench.free_row(other_table, other_bank)))
            await env.cycles(8)
            if rng.random() < 0.1:
                await bench.poll(Reg.PARITY_ERR_CNT, f"parity error at bank {bank} row {row} under traffic")
    env.stop_traffic()
    env.cpl_sink.clear_pause_generator()
    env.cpl_sink.pause = False
    for addr in (Reg.PARITY_ERR_CNT, Reg.PARITY_ERR_SLOT, Reg.IRQ_STATUS, Reg.VALID_COUNT, Reg.VALID_COUNT + 4):
        await env.check_read(addr)
    bench.report()
    await env.finish()


@cocotb.test(timeout_time=500, timeout_unit="us")
async def scrub_parity(dut):
    config = build_config(dut)
    await run_parity(dut, config, recheck=config != RELEASE)


@cocotb.test(timeout_time=500, timeout_unit="us")
async def scrub_control(dut):
    # The stopped shadow sweep needs a whole sweep more, which at 256 rows a bank is left to the other builds
    config = build_config(dut)
    await run_control(dut, config, shadow=config != RELEASE)


@cocotb.test(timeout_time=500, timeout_unit="us")
async def scrub_repair_in_traffic(dut):
    await run_repair_in_traffic(dut, build_config(dut))
