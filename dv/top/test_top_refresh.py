import cocotb
from cocotb.triggers import ClockCycles

from tcam_env import TcamEnv, build_config
from refresh_monitor import RefreshMonitor
from solmodel import RELEASE, ROWS_PER_ENTRY, Cause, Reg, Table
from solmodel.scrub import REPAIR_MARGIN
from solmodel.spec import ROW_BITS
from solgen import prefix_mask, prefix_value

R4_BANK = 0
A4_BANK = 1
BOTH_PROFILE = 0
ROUTE_PROFILE = 2
ACL_PROFILE = 3
EMPTY_PROFILE = 6
BANK_ONLY = 0x1
BOTH_SWEEPS = 0x3
INJECT_SHADOW_BAD = 0x8
INJECT_UNCORRECTABLE = 0x2
INJECT_CORRECTABLE = 0x1
REWRITE_FLIP = 0x0F0F0F
ROUTE_VRF = 1
ACL_KEY_BYTE = 6  # taken from a header byte that the route key does not use
QUEUE_CASES = ("merged", "merged_behind_last", "queued_pair", "route_kept_acl_dropped", "single_drop", "double_drop")


class RefreshBench:
    """Raw R4 and A4 banks holding entries that no two lookups confuse, and the refresh queue monitor."""

    def __init__(self, env, tables, ranges):
        self.env = env
        self.tables = tables
        self.ranges = ranges
        self.rng = env.rng
        self.monitor = None
        self.routes = []
        self.acls = []
        self.tag = 0

    @classmethod
    async def start(cls, dut, seed):
        env = TcamEnv(dut, seed=seed, config=build_config(dut))
        await env.reset()
        await env.wait_init()
        tables, ranges = await env.setup_standard(numbers=[BOTH_PROFILE, ROUTE_PROFILE, ACL_PROFILE, EMPTY_PROFILE])
        bench = cls(env, tables, ranges)
        await env.command(tables.move(R4_BANK, Table.R4))
        await env.command(tables.move(A4_BANK, Table.A4))
        await env.write(Reg.IRQ_ENABLE, 0x3F)

        # The shadow sweep would count the planted words too, so it stays stopped until they are rewritten
        await env.write(Reg.SCRUB_CTRL, BANK_ONLY)
        await env.cycles(32)
        await env.quiet()
        bench.monitor = RefreshMonitor(env)
        env.refresh = bench.monitor
        return bench

    # ENTRIES

    @staticmethod
    def route_entry(index):
        address = 0xC0A80100 | index
        return prefix_value(Table.R4, ROUTE_VRF, address, 32), prefix_mask(Table.R4, 32)

    @staticmethod
    def acl_entry(index):
        shift = ROWS_PER_ENTRY[Table.A4] * ROW_BITS - 8 - 8 * ACL_KEY_BYTE
        return (0x40 + index) << shift, 0xFF << shift

    async def write(self, table, index, inject=0, flip=0):
        """Write entry index of a table at its own slot, with ERR_INJECT armed for the write when asked."""
        env = self.env
        if table == Table.R4:
            slot = (R4_BANK, index)
            value, mask = self.route_entry(index)
        else:
            slot = (A4_BANK, ROWS_PER_ENTRY[Table.A4] * index)
            value, mask = self.acl_entry(index)
        await env.wait_until(env.commands_idle, 20000, "end of the commands before an entry write")
        await env.write(Reg.ERR_INJECT, inject)
        data = (0x5A0000 | table << 12 | index) ^ flip
        await env.command(self.tables.write(table, *slot, value, mask, data))
        return slot

    async def replant(self, inject):
        for index in self.routes:
            await self.write(Table.R4, index, inject)
        for index in self.acls:
            await self.write(Table.A4, index, inject)

    def faulty(self):
        """Entries the model still holds as faulty."""
        entries = self.env.model.entries
        routes = [index for index in self.routes if entries[R4_BANK][index].fault]
        acls = [index for index in self.acls if entries[A4_BANK][ROWS_PER_ENTRY[Table.A4] * index].fault]
        return routes, acls

    async def settle(self):
        """Look up every entry alone until the model holds none of them faulty."""
        for _ in range(8):
            routes, acls = self.faulty()
            if not routes and not acls:
                return
            for index in routes:
                await self.look(1, ROUTE_PROFILE, route=index)
                await self.monitor.drain()
            for index in acls:
                await self.look(1, ACL_PROFILE, acl=index)
                await self.monitor.drain()
        self.env.error(f"entries still faulty after their refreshes: {self.faulty()}")

    async def fill(self, bad_routes, bad_acls, good, inject):
        for index in range(bad_routes + good):
            await self.write(Table.R4, index, inject if index < bad_routes else 0)
            if index < bad_routes:
                self.routes.append(index)
        for index in range(bad_acls + good):
            await self.write(Table.A4, index, inject if index < bad_acls else 0)
            if index < bad_acls:
                self.acls.append(index)

    # LOOKUPS

    def header(self, route=None, acl=None):
        """A header that wins route entry route and ACL entry acl (None: misses that table)."""
        profiles = self.tables.profiles
        header = self.tables.headers.random_header()
        profile = profiles[BOTH_PROFILE]
        if route is None:
            # A VRF that no entry holds
            value, mask = prefix_value(Table.R4, ROUTE_VRF + 1, 0, 32), prefix_mask(Table.R4, 32)
        else:
            value, mask = self.route_entry(route)
        header = self.tables.headers.route_header(profile, Table.R4, value, mask, base=header)
        value, mask = self.acl_entry(0xB0 if acl is None else acl)
        return self.tables.headers.acl_header(profile, self.ranges, Table.A4, value, mask, base=header)

    def request(self, number, route=None, acl=None):
        self.tag = (self.tag + 1) & 0xFFFF
        return self.header(route, acl), number | self.tag << 4

    async def look(self, count, number, route=None, acl=None):
        for _ in range(count):
            self.env.lookup(*self.request(number, route, acl))
        await self.env.quiet()

    async def check(self, addresses):
        for addr in addresses:
            await self.env.check_read(addr)
        await self.env.check_irq()


ERROR_REGISTERS = (
    Reg.REFRESH_DROP_CNT,
    Reg.SHADOW_ERR_CNT,
    Reg.SHADOW_ERR_SLOT,
    Reg.AD_CORR_CNT,
    Reg.AD_UNCORR_CNT,
    Reg.AD_ERR_SLOT,
    Reg.IRQ_STATUS,
)


def burst_stream(bench, lookups):
    """Bursts of lookups on bad entries, each winner a few slots on from the last, with pauses between."""
    rng = bench.rng
    routes, acls = bench.routes, bench.acls
    route_at = acl_at = 0
    sent = 0
    while sent < lookups:
        for _ in range(rng.randint(4, 48)):
            kind = rng.random()
            route_at = (route_at + rng.choice([1, 1, 2, 3])) % len(routes)
            acl_at = (acl_at + rng.choice([1, 1, 2, 3])) % len(acls)
            if kind < 0.35:
                yield bench.request(ROUTE_PROFILE, route=routes[route_at])
            elif kind < 0.65:
                yield bench.request(ACL_PROFILE, acl=acls[acl_at])
            else:
                yield bench.request(BOTH_PROFILE, route=routes[route_at], acl=acls[acl_at])
            sent += 1
        # Misses and unsearched lookups let the queue drain by a varying amount
        for _ in range(rng.choice([0, 0, 2, 5, 12, 30, 60])):
            yield bench.request(rng.choice([EMPTY_PROFILE, BOTH_PROFILE]))
            sent += 1


async def run_queue(dut, seed, lookups):
    """A lookup every cycle on more lost route and ACL entries than the refresh queue holds.

    Their words have a correctable error, so no refresh poisons them and every
    lookup keeps requesting, while only the first find of each entry counts.
    """
    bench = await RefreshBench.start(dut, seed)
    env = bench.env
    monitor = bench.monitor
    await bench.fill(bad_routes=6, bad_acls=6, good=2, inject=INJECT_SHADOW_BAD | INJECT_CORRECTABLE)

    stream = burst_stream(bench, lookups)
    env.start_traffic(lambda: next(stream, None))
    await env.quiet(bound=20 * lookups)
    await monitor.drain()
    monitor.report()
    monitor.require(QUEUE_CASES)
    await bench.check(ERROR_REGISTERS)

    # Good entries end the loss and the requests, and the counts stay where they are
    for index in bench.routes:
        await bench.write(Table.R4, index)
    for index in bench.acls:
        await bench.write(Table.A4, index)
    for route, acl in zip(bench.routes, bench.acls):
        await bench.look(4, BOTH_PROFILE, route=route, acl=acl)
    await monitor.drain()
    await bench.check(ERROR_REGISTERS)
    await finish_with_sweep(bench)


async def run_single(dut, seed, table, code):
    """One lost entry, whose associated data and shadow copy are both faulty, looked up now and then, then rewritten."""
    bench = await RefreshBench.start(dut, seed)
    env = bench.env
    monitor = bench.monitor
    route, acl = (0, None) if table == Table.R4 else (None, 0)
    number = ROUTE_PROFILE if table == Table.R4 else ACL_PROFILE
    if table == Table.R4:
        await bench.fill(bad_routes=1, bad_acls=0, good=2, inject=INJECT_SHADOW_BAD | code)
    else:
        await bench.fill(bad_routes=0, bad_acls=1, good=2, inject=INJECT_SHADOW_BAD | code)
    await bench.check((Reg.ERR_INJECT,))

    # The first refresh finds the shadow word bad and counts the entry once. An uncorrectable word is
    # poisoned, so later lookups get the error flag and request nothing, while a corrected word is left
    # as it is and its lookups keep requesting refreshes that count nothing
    for _ in range(3):
        await bench.look(1, number, route=route, acl=acl)
        await monitor.drain()
        await bench.check(ERROR_REGISTERS)

    # Long after the refresh the entry is still lost, and two close lookups give at most one refresh
    await env.cycles(2048)
    await bench.look(2, number, route=route, acl=acl)
    await monitor.drain()
    await bench.check(ERROR_REGISTERS)

    # A rewrite ends the loss and the poison
    await bench.write(table, 0)
    await bench.look(3, number, route=route, acl=acl)
    await monitor.drain()
    await bench.check(ERROR_REGISTERS)
    causes = 1 << Cause.AD_CORRECTED | 1 << Cause.AD_UNCORRECTABLE | 1 << Cause.SHADOW_UNCORRECTABLE
    await env.write(Reg.IRQ_STATUS, causes)
    await env.write(Reg.SHADOW_ERR_CNT, 0)
    await bench.look(3, number, route=route, acl=acl)
    await monitor.drain()
    await bench.check(ERROR_REGISTERS)
    await finish_with_sweep(bench)


async def run_repair(dut, seed, rounds, lookups):
    """A lookup every cycle on route and ACL entries whose good shadow copies repair them, planted again each round."""
    bench = await RefreshBench.start(dut, seed)
    env = bench.env
    monitor = bench.monitor
    await bench.fill(bad_routes=6, bad_acls=6, good=2, inject=INJECT_UNCORRECTABLE)
    for round_index in range(rounds):
        if round_index:
            await bench.replant(INJECT_UNCORRECTABLE)
        stream = burst_stream(bench, lookups)
        env.start_traffic(lambda: next(stream, None))
        await env.quiet(bound=20 * lookups)
        await monitor.drain()
        await bench.check(ERROR_REGISTERS)

        # Every entry gives its stored word once its window has closed
        await bench.settle()
        for route, acl in zip(bench.routes, bench.acls):
            await bench.look(1, BOTH_PROFILE, route=route, acl=acl)
        await monitor.drain()
        await bench.check(ERROR_REGISTERS)
    monitor.report()
    monitor.require(QUEUE_CASES + ("window_old", "window_repaired"))
    await finish_with_sweep(bench)


async def run_rewrite(dut, seed, leads):
    """SLOT_WRITEs of faulty entries sent while lookups keep the queue full, so that refreshes wait for them."""
    bench = await RefreshBench.start(dut, seed)
    env = bench.env
    monitor = bench.monitor
    await bench.fill(bad_routes=6, bad_acls=6, good=2, inject=INJECT_UNCORRECTABLE)
    for number, lead in enumerate(leads):
        if number:
            await bench.replant(INJECT_UNCORRECTABLE)
        stream = burst_stream(bench, 400)
        env.start_traffic(lambda: next(stream, None))
        await env.cycles(lead)
        table = Table.R4 if number % 2 == 0 else Table.A4
        indices = bench.routes if table == Table.R4 else bench.acls
        index = indices[number % len(indices)]
        monitor.watch_rewrite((R4_BANK, index) if table == Table.R4 else (A4_BANK, ROWS_PER_ENTRY[Table.A4] * index))
        await bench.write(table, index, flip=REWRITE_FLIP)
        await env.quiet(bound=20000)
        await monitor.drain()
        await bench.check(ERROR_REGISTERS)
        await bench.settle()
    monitor.report()
    monitor.require(("rewritten_while_waiting", "window_old"))
    await bench.check(ERROR_REGISTERS)
    await finish_with_sweep(bench)


async def finish_with_sweep(bench):
    """Resume the shadow sweep over the rewritten entries; outside the release build also wait for a pass."""
    env = bench.env
    await env.write(Reg.SCRUB_CTRL, BOTH_SWEEPS)
    if env.config != RELEASE:
        await ClockCycles(env.dut.clk, env.config.scrub_bound + REPAIR_MARGIN)
        await bench.check((Reg.SHADOW_ERR_CNT, Reg.SHADOW_ERR_SLOT, Reg.IRQ_STATUS))
    await env.finish()


@cocotb.test(timeout_time=1500, timeout_unit="us")
async def refresh_queue_order(dut):
    await run_queue(dut, seed=91, lookups=4000)


@cocotb.test(timeout_time=500, timeout_unit="us")
async def refresh_bad_shadow_uncorrectable(dut):
    await run_single(dut, seed=92, table=Table.R4, code=2)


@cocotb.test(timeout_time=500, timeout_unit="us")
async def refresh_bad_shadow_corrected(dut):
    await run_single(dut, seed=93, table=Table.R4, code=1)


@cocotb.test(timeout_time=500, timeout_unit="us")
async def refresh_bad_shadow_acl(dut):
    await run_single(dut, seed=94, table=Table.A4, code=2)


@cocotb.test(timeout_time=1500, timeout_unit="us")
async def refresh_repair_queue(dut):
    await run_repair(dut, seed=95, rounds=6, lookups=400)


@cocotb.test(timeout_time=1500, timeout_unit="us")
async def refresh_meets_rewrite(dut):
    await run_rewrite(dut, seed=96, leads=range(0, 80, 4))
