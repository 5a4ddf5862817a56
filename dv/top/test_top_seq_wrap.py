import cocotb
from cocotb.triggers import RisingEdge

from tcam_env import TcamEnv, build_config
from commit_aim import CommitAimer, acl_aim, route_answer, route_aim
from refresh_monitor import RefreshMonitor
from test_top_counters import LENGTH_SHIFT, CounterBench, draw_length
from solgen import AclRules, RouteTable, prefix_mask, prefix_value, standard_profiles, standard_ranges
from solmodel import (
    REFRESH_SEEN,
    CounterAction,
    CounterKind,
    Opcode,
    Reg,
    Status,
    Table,
    bank_move,
    hit_query_rule,
    request_tuser,
    route_insert,
    slot_write,
    table_mode,
    with_counter_id,
)
from solmodel.commands import Command
from solmodel.scrub import REPAIR_MARGIN
from solmodel.spec import ACL_COMMIT_BOUND, COUNTER_ID_BITS, DEST_NONE, ROW_BITS, SEQ_MODULUS, ones, seq_before

# The build's SOL_SEQ_START=-4096 (dv/tests.mk) starts the counters this
# many lookups below the wrap
WRAP_LEAD = 4096
SEQ_START = SEQ_MODULUS - WRAP_LEAD

ROUTE_COMMIT_BOUND = 256
FILL = 0.8
ROUTE_BANKS = (0, 1)
ACL_BANKS = (2, 3)
RAW_BANK = 8  # raw R6, holding the planted faults
ROUTE_JOINS = (4, 5)
SPARE_BANK = 6
FAULT_VRF = 0x7AB  # no other route or lookup uses it
R6_PROFILE = 1
QUIET_PROFILE = 6
INJECT_AD_UNCORRECTABLE = 0x2
INJECT_PARITY = 0x10
POLL_CYCLES = 256
START_ROUTES = 24
START_RULES = 12
AIM_MARGIN = 450  # lookups left for the last aimed update, over the ACL commit bound


class WrapBench:
    """Managed R4 and A4 tables and a raw R6 bank, with lookups counted to exact sequence numbers."""

    def __init__(self, env, profiles, ranges):
        self.env = env
        self.rng = env.rng
        self.profiles = profiles
        self.ranges = ranges
        config = env.config
        self.routes = RouteTable(Table.R4, self.rng, capacity=len(ROUTE_BANKS) * config.entries_per_bank(Table.R4),
                                 profiles=profiles)
        self.rules = AclRules(config, self.rng, profiles, ranges)
        self.rules.banks[Table.A4] = len(ACL_BANKS)
        self.records = []
        self.tag = 0
        self.sent = 0
        self.limit = 0
        self.aimed = None
        self.monitor = None

    @classmethod
    async def start(cls, dut, seed):
        env = TcamEnv(dut, seed=seed, config=build_config(dut), seq_start=SEQ_START)
        await env.reset()
        await env.wait_init()
        await env.check_read(Reg.SEQ, "after reset ")
        profiles = standard_profiles()
        ranges = standard_ranges()
        for number, profile in profiles.items():
            await env.write_profile(number, profile)
        for index, port_range in enumerate(ranges):
            await env.write(Reg.RANGE + 4 * index, port_range.to_word())
        env.watch_routes()
        bench = cls(env, profiles, ranges)

        # Tables, then entries, all with the request port idle
        await bench.idle_command(table_mode(bench.next_tag(), Table.R4, True), "TABLE_MODE R4")
        await bench.idle_command(table_mode(bench.next_tag(), Table.A4, True), "TABLE_MODE A4")
        for rank, bank in enumerate(ROUTE_BANKS):
            await bench.idle_command(bank_move(bench.next_tag(), bank, Table.R4, rank), f"BANK_MOVE {bank} to R4")
        for rank, bank in enumerate(ACL_BANKS):
            await bench.idle_command(bank_move(bench.next_tag(), bank, Table.A4, rank), f"BANK_MOVE {bank} to A4")
        await bench.idle_command(bank_move(bench.next_tag(), RAW_BANK, Table.R6), f"BANK_MOVE {RAW_BANK} to R6")
        for key in bench.routes.build(min(bench.routes.capacity // 3, START_ROUTES)):
            bench.send(bench.routes.insert(key))
        for _ in range(min(bench.rules.capacity(Table.A4) // 3, START_RULES)):
            bench.send(bench.rules.insert(Table.A4))
        await bench.drain()
        bench.expect_commits_at(bench.records, SEQ_START, "while the request port was idle")
        return bench

    def next_tag(self):
        self.tag = (self.tag + 1) & 0xFFFF
        return self.tag

    # COMMANDS

    def send(self, beats):
        record = self.env.send_command(beats)
        self.records.append(record)
        return record

    async def drain(self):
        for record in self.records:
            await self.env.wait_command(record)

    def expect_commits_at(self, records, seq, what):
        for record in records:
            seen = record.seen
            if seen.commit_seq != seq:
                self.env.error(f"{Opcode(seen.opcode).name} tag 0x{seen.tag:04x} {what}: commit {seen.commit_seq}, "
                               f"expected {seq}, the number of the next request")

    async def idle_command(self, beats, what):
        """One command with no request in flight or waiting, so it commits at the next request's number."""
        env = self.env
        await env.quiet()
        record = await env.command(beats)
        self.records.append(record)
        self.expect_commits_at([record], env.seq_of(env.req_count), f"({what}) with the request port idle")
        return record

    async def paced(self, beats):
        """Queue a command, keeping at most two waiting at the port."""
        record = self.send(beats)
        while self.env.cmd_source.count() >= 2:
            await self.env.cycles(1)
        return record

    async def updates(self, until, poll=False):
        """Route and ACL updates in turn until the lookups reach an index, polling the scrub when asked."""
        env = self.env
        turn = 0
        last_poll = env.cycle
        while env.req_count < until:
            if turn % 2:
                await self.paced(self.rules.random_command(Table.A4, FILL))
            else:
                await self.paced(self.route_update())
            turn += 1
            if poll and env.cycle - last_poll >= POLL_CYCLES and not env.model.scrub_settled():
                await env.check_read(Reg.PARITY_ERR_CNT, quiet=False)
                last_poll = env.cycle
        await self.drain()

    def route_update(self):
        return self.routes.update(FILL)

    async def plant(self, inject, row, value, mask, data, what):
        """Arm ERR_INJECT for the next slot operation, an R6 entry written by SLOT_WRITE."""
        env = self.env
        await self.drain()
        await self.refresh_settled()
        await env.write(Reg.ERR_INJECT, inject)
        record = self.send(slot_write(self.next_tag(), Table.R6, RAW_BANK, row, value, mask, data))
        await env.wait_command(record)
        if record.seen.status != Status.OK:
            env.error(f"SLOT_WRITE of {what}: {record.seen.describe()}")
        return record

    async def wait_repair(self, what):
        """Poll PARITY_ERR_CNT until the model has seen every planted parity error found."""
        env = self.env
        start = env.cycle
        while not env.model.scrub_settled():
            if env.cycle - start > 2 * (env.config.scrub_bound + REPAIR_MARGIN):
                env.error(f"{what} was not repaired within two sweeps")
                return
            await env.check_read(Reg.PARITY_ERR_CNT, quiet=False)
            await env.cycles(POLL_CYCLES)

    async def refresh_settled(self, cycles=40):
        """Wait until the refresh queue has been empty with no request made for a while.

        A refresh uses an armed ERR_INJECT field too, so nothing may be
        waiting when one is armed.
        """
        monitor = self.monitor
        if monitor is None:
            return
        quiet = 0
        while quiet < cycles:
            await self.env.cycles(1)
            busy = any(state.queue for state in monitor.states) or monitor.requests or monitor.takes
            quiet = 0 if busy else quiet + 1

    @staticmethod
    def fault_entry(index):
        address = 0x20010DB8 << 96 | index
        return prefix_value(Table.R6, FAULT_VRF, address, 128), prefix_mask(Table.R6, 128)

    # LOOKUPS

    def request(self):
        rng = self.rng
        choice = rng.random()
        if choice < 0.45:
            return self.routes.lookup()
        if choice < 0.9:
            return self.rules.lookup(Table.A4)
        return self.rules.headers.random_header(), QUIET_PROFILE | rng.getrandbits(16) << 4

    def counted(self, source):
        """Requests from source up to the lookup index self.limit, with an aimed range when one is set."""

        def next_request():
            if self.sent >= self.limit:
                return None
            index = self.sent
            self.sent += 1
            if self.aimed is not None and self.aimed[0] <= index < self.aimed[1]:
                return self.aimed[2]()
            return source()

        return next_request

    def traffic(self, until, source=None):
        """A request every cycle up to lookup index until, then the port goes idle."""
        env = self.env
        self.sent = env.req_count
        self.limit = until
        env.start_traffic(self.counted(source or self.request))

    async def stop_at(self, what):
        """Wait for the stream's last request and every result, then read SEQ against the count."""
        env = self.env
        await env.quiet()
        if env.req_count != self.limit:
            env.error(f"{env.req_count} requests accepted {what}, {self.limit} sent")
        value = await env.check_read(Reg.SEQ, f"{what} ")
        env.log.info("SEQ 0x%08x %s, after %d requests", value, what, env.req_count)

    async def check_map(self, what):
        for word in range(self.env.config.bank_map_words):
            await self.env.check_read(Reg.BANK_MAP + 4 * word, f"{what} ")


def log_bank_moves(env, records):
    for record in records:
        seen = record.seen
        if seen is not None and seen.opcode == Opcode.BANK_MOVE:
            env.log.info("BANK_MOVE tag 0x%04x: %s, last beat in cycle %d, completion %d cycles later", seen.tag,
                         seen.describe(), record.accept_cycle, record.cpl_cycle - record.accept_cycle)


def sides(env, records, opcodes):
    """OK completions of the opcodes, split by whether they committed before the wrap or after it."""
    before, after = [], []
    for record in records:
        seen = record.seen
        if seen is None or seen.status != Status.OK or seen.opcode not in opcodes:
            continue
        (before if env.index_of(seen.commit_seq) < WRAP_LEAD else after).append(record)
    return before, after


def check_route_stamps(env, records):
    """Every route commit whose write the bank-write monitor saw is the one its commit number names."""
    exact = [0, 0]
    for side, found in enumerate(sides(env, records, (Opcode.ROUTE_INSERT, Opcode.ROUTE_DELETE))):
        for record in found:
            written = getattr(record, "commit_write", None)
            stamped = env.commit_write_cycle(record)
            if written is None or stamped is None:
                continue
            if written != stamped:
                env.error(f"route update tag 0x{record.seen.tag:04x}: commit write in cycle {written}, but commit "
                          f"{record.seen.commit_seq} names a write in cycle {stamped}")
            exact[side] += 1
    env.log.info("route commits stamped by their bank write: %d before the wrap, %d after it", *exact)
    for side, count in zip(("before", "after"), exact):
        if not count:
            env.error(f"no route commit {side} the wrap was stamped by its bank write")


def check_window(env, header, slot, data, first_index, end_index):
    """The refresh of the faulty entry: its window holds the wrap, and every lookup after it sees the new word."""
    # The window runs from the first take the refresh monitor reported to the model
    entry = env.model.entry_at(*slot)
    take = entry.refresh_edge if entry is not None else None
    if take is None:
        env.error(f"no refresh of bank {slot[0]} row {slot[1]} was taken")
        return
    aimed = [record for record in env.lookups[first_index:end_index] if record.header == header]
    inside = [record for record in aimed if take <= record.cycle < take + REFRESH_SEEN]
    later = [record for record in aimed if record.cycle >= take + REFRESH_SEEN]
    numbers = {record.seq for record in inside}
    if SEQ_MODULUS - 1 not in numbers or 0 not in numbers:
        shown = f"{inside[0].seq} to {inside[-1].seq}" if inside else "none"
        env.error(f"the window of the refresh taken at edge {take} holds lookups {shown}, not both sides of the wrap")
    if not later:
        env.error(f"no aimed lookup came after the window of the refresh taken at edge {take}")
    for record in later:
        if route_answer(record.result) != (1, data) or record.result >> 62 & 1:
            env.error(f"lookup {record.seq}, accepted {record.cycle - take} cycles after the refresh was taken, "
                      f"gave 0x{record.result:016x}, expected next hop 0x{data:05x} with no error")
    old = sum(1 for record in inside if record.result >> 62 & 1)
    env.log.info("refresh taken at edge %d: lookups %d to %d inside its window (%d saw the old word), %d after it "
                 "from lookup %d", take, inside[0].seq if inside else -1, inside[-1].seq if inside else -1, old,
                 len(later), later[0].seq if later else -1)


@cocotb.test(timeout_time=2000, timeout_unit="us")
async def wrap_under_traffic(dut):
    """Updates, bank moves, a parity repair and a refresh window on both sides of the wrap, a lookup every cycle."""
    bench = await WrapBench.start(dut, seed=181)
    env = bench.env
    config = env.config
    bench.monitor = RefreshMonitor(env)
    env.refresh = bench.monitor

    # BEFORE THE WRAP
    bench.traffic(WRAP_LEAD - 48)
    await bench.plant(INJECT_PARITY, 0, *bench.fault_entry(0), 0x10001, "the first parity plant")
    await bench.updates(WRAP_LEAD // 3, poll=True)
    await bench.paced(bank_move(bench.next_tag(), ROUTE_JOINS[0], Table.R4, 1))
    bench.routes.capacity += config.entries_per_bank(Table.R4)
    await bench.updates(WRAP_LEAD - 400, poll=True)
    await bench.stop_at("before the wrap")

    # A sweep of the release array outlasts the lookups before the wrap, so
    # the repair is waited for with the request port idle
    await bench.wait_repair("the parity error planted before the wrap")
    await env.check_read(Reg.PARITY_ERR_SLOT)
    await bench.check_map("before the wrap")

    # REFRESH WINDOW ACROSS THE WRAP
    # The first aimed lookup finds the word bad 24 numbers before the wrap, so
    # the refresh is taken about 13 before it and its window ends after it
    value, mask = bench.fault_entry(2)
    data = 0x0F00D
    record = await bench.plant(INJECT_AD_UNCORRECTABLE, 2, value, mask, data, "the faulty entry")
    bench.expect_commits_at([record], env.seq_of(env.req_count), "with the request port idle")
    header = bench.routes.headers.route_header(bench.profiles[R6_PROFILE], Table.R6, value, mask)
    bench.aimed = (WRAP_LEAD - 24, WRAP_LEAD + 40, lambda: (header, R6_PROFILE | bench.rng.getrandbits(16) << 4))
    first_index = env.req_count
    bench.traffic(WRAP_LEAD + 1024)
    await env.wait_until(lambda: env.req_count >= WRAP_LEAD + 48, 4000, "the end of the aimed lookups")

    # AFTER THE WRAP
    await bench.plant(INJECT_PARITY, 4, *bench.fault_entry(4), 0x10004, "the second parity plant")
    await bench.updates(WRAP_LEAD + 200, poll=True)
    await bench.paced(bank_move(bench.next_tag(), ROUTE_JOINS[1], Table.R4, 0))
    bench.routes.capacity += config.entries_per_bank(Table.R4)
    await bench.updates(WRAP_LEAD + 900, poll=True)
    await bench.stop_at("after the wrap")
    check_window(env, header, (RAW_BANK, 2), data, first_index, env.req_count)
    await bench.check_map("after the wrap")

    # The second parity repair, under lookups
    bench.traffic(env.req_count + 2 * (config.scrub_bound + REPAIR_MARGIN))
    await bench.wait_repair("the parity error planted after the wrap")
    bench.limit = bench.sent
    await bench.stop_at("at the end")

    # ORDER AND STAMPS OF THE COMMITS
    for opcodes, name in (((Opcode.ROUTE_INSERT, Opcode.ROUTE_DELETE), "route update"),
                          ((Opcode.ACL_INSERT, Opcode.ACL_DELETE), "ACL update"),
                          ((Opcode.BANK_MOVE,), "BANK_MOVE"), ((Opcode.SLOT_WRITE,), "SLOT_WRITE")):
        before, after = sides(env, bench.records, opcodes)
        env.log.info("%s: %d committed before the wrap, %d after it", name, len(before), len(after))
        if not before or not after:
            env.error(f"no {name} committed on each side of the wrap")
    check_route_stamps(env, bench.records)
    log_bank_moves(env, bench.records)
    await bench.idle_command(hit_query_rule(bench.next_tag(), Table.A4, bench.rules.rules_of(Table.A4)[0]),
                             "HIT_QUERY")

    # REGISTERS
    for table in (Table.R4, Table.R6, Table.A4):
        for base in (Reg.LOOKUP_CNT, Reg.HIT_CNT, Reg.UPDATE_CNT):
            await env.check_read(base + 16 * table)
    for addr in (Reg.AD_UNCORR_CNT, Reg.AD_ERR_SLOT, Reg.REFRESH_DROP_CNT, Reg.PARITY_ERR_CNT,
                 Reg.PARITY_ERR_SLOT, Reg.CMD_ERR_CNT, Reg.IRQ_STATUS, Reg.SEQ):
        await env.check_read(addr)
    bench.monitor.report()
    await env.finish()


async def aimed_updates(bench, aimer, until):
    """Route and ACL updates one at a time, each under lookups aimed at what it changes."""
    env = bench.env
    turn = 0
    while env.req_count < until:
        if turn % 2:
            aim = acl_aim(aimer, bench.rules, Table.A4, FILL)
            if aim is not None:
                await aimer.run(aim)
        else:
            beats, aim = route_aim(aimer, bench.routes, FILL)
            if aim is None:
                await env.command(beats)
            else:
                await aimer.run(aim)
        turn += 1


@cocotb.test(timeout_time=2000, timeout_unit="us")
async def wrap_commit_numbers(dut):
    """Commits found exactly by aimed lookups up to the wrap and past it, and commands at 2^32 - 1 and 0."""
    bench = await WrapBench.start(dut, seed=182)
    env = bench.env
    aimer = CommitAimer(env, bench.request)
    routes = bench.routes

    # Up to the last number before the wrap
    bench.traffic(WRAP_LEAD - 1, aimer.request)
    await aimed_updates(bench, aimer, WRAP_LEAD - AIM_MARGIN)
    await bench.stop_at("one request before the wrap")

    # Two commands commit at 2^32 - 1, and the lookup of that number sees both
    key = routes.key(FAULT_VRF, 0x0A0B0000, 16)
    number = routes.searching[0]
    header = routes.header(bench.profiles[number], key.vrf, 0x0A0B0C0D)
    insert = await bench.idle_command(routes.insert(key, 0xABCDE), "ROUTE_INSERT at the last number")
    await bench.idle_command(bench.rules.insert(Table.A4), "ACL_INSERT at the last number")
    await bench.idle_command(bank_move(bench.next_tag(), SPARE_BANK, Table.R6, 1), "BANK_MOVE at the last number")
    bench.aimed = (WRAP_LEAD - 1, WRAP_LEAD + 1, lambda: (header, number | bench.rng.getrandbits(16) << 4))
    bench.traffic(WRAP_LEAD)
    await bench.stop_at("at the wrap")
    last = env.lookups[WRAP_LEAD - 1]
    if route_answer(last.result) != (1, 0xABCDE):
        env.error(f"lookup {last.seq} gave 0x{last.result:016x}, not the route committed at "
                  f"{insert.seen.commit_seq}")

    # A delete and a bank move commit at 0, and lookup 0 no longer finds the route
    await bench.idle_command(routes.delete(key), "ROUTE_DELETE at 0")
    await bench.idle_command(bank_move(bench.next_tag(), SPARE_BANK, DEST_NONE), "BANK_MOVE at 0")
    await bench.check_map("after the bank moves at the wrap")
    bench.traffic(WRAP_LEAD + 1)
    await bench.stop_at("one request after the wrap")
    first = env.lookups[WRAP_LEAD]
    if route_answer(first.result)[1] == 0xABCDE:
        env.error(f"lookup {first.seq} gave 0x{first.result:016x}, the route deleted at 0")
    bench.aimed = None

    # Past the wrap
    bench.traffic(WRAP_LEAD + 800, aimer.request)
    await aimed_updates(bench, aimer, WRAP_LEAD + 800 - AIM_MARGIN)
    await bench.stop_at("after the wrap")

    log_bank_moves(env, bench.records)
    aimer.report(Table.R4, ROUTE_COMMIT_BOUND, "R4 updates, aimed lookups")
    aimer.report(Table.A4, ACL_COMMIT_BOUND, "A4 updates, aimed lookups")
    measured = [aim for aim in aimer.aims if aim.latency is not None]
    before = [aim for aim in measured if seq_before(aim.record.seen.commit_seq, 0)]
    env.log.info("aimed commits found exactly: %d before the wrap, the last at %d, and %d after it, the first at %d",
                 len(before), before[-1].record.seen.commit_seq if before else -1, len(measured) - len(before),
                 measured[len(before)].record.seen.commit_seq if len(measured) > len(before) else -1)
    if not before or len(measured) == len(before):
        env.error("the aimed commits did not fall on both sides of the wrap")
    await env.finish()


# COUNTERS ACROSS THE WRAP

ROUTE = CounterKind.ROUTE
ACL = CounterKind.ACL
READ = CounterAction.READ
READ_CLEAR = CounterAction.READ_CLEAR
CLEAR_KIND = CounterAction.CLEAR_KIND

HOT_VRF = 0x7AC  # no generated route uses it
HOT_ADDRESS = 0x0A0B0000
HOT_LENGTH = 16
HOT_PROFILE = 5  # R4 and A6
HOT_BANK = SPARE_BANK  # raw A6, one entry
HOT_PROTOCOL = 0x2F
HOT_SHARE = 0.3
ID_POOL = 10
COUNTED_RUN = 600  # lookups after the wrap
FINAL_RULES = 4  # A4 rule ids read at the end
AIM_STEPS = 16  # lookups from the aim's anchor to the W transfer
NEAR = 4  # lookups either side of an aimed boundary
COMMIT_MARGIN = 16


class CounterWrapBench(WrapBench):
    """The wrap bench with counter ids on every route, a hot route and a raw A6 entry won by 30% of lookups,
    and counter commands aimed at lookup numbers."""

    def __init__(self, env, profiles, ranges):
        super().__init__(env, profiles, ranges)
        self.timing = CounterBench(env, profiles, ranges)
        self.pool = []
        self.hot = None
        self.hot_route_id = None
        self.hot_acl_id = None
        self.depths = []

    @classmethod
    async def start(cls, dut, seed):
        bench = await super().start(dut, seed)
        await bench.counted_tables()
        return bench

    def fresh_id(self):
        """An id whose counter no pool or hot id uses."""
        taken = {self.env.model.stats.index(counter_id)
                 for counter_id in self.pool + [self.hot_route_id, self.hot_acl_id] if counter_id is not None}
        while True:
            counter_id = self.rng.getrandbits(COUNTER_ID_BITS)
            if self.env.model.stats.index(counter_id) not in taken:
                return counter_id

    def route_with_id(self, beats):
        if Command(beats).opcode != Opcode.ROUTE_INSERT:
            return beats
        return with_counter_id(beats, self.rng.choice(self.pool))

    def route_update(self):
        return self.route_with_id(self.routes.update(FILL))

    async def counted_tables(self):
        env = self.env
        rng = self.rng
        self.pool = [rng.getrandbits(COUNTER_ID_BITS) for _ in range(ID_POOL)]
        # Shares a counter with the first pool id in the compact build
        self.pool.append((self.pool[0] + env.config.num_counters) & ones(COUNTER_ID_BITS))
        self.hot_route_id = self.fresh_id()
        self.hot_acl_id = self.fresh_id()
        await self.timing.calibrate(ROUTE, self.hot_route_id)

        # Ids on the routes, the hot route and the hot A6 entry
        first = len(self.records)
        for key in list(self.routes.live):
            self.send(self.route_with_id(self.routes.insert(key)))
        self.send(route_insert(self.next_tag(), Table.R4, HOT_LENGTH, HOT_VRF, HOT_ADDRESS, rng.getrandbits(20),
                               counter_id=self.hot_route_id))
        self.send(bank_move(self.next_tag(), HOT_BANK, Table.A6))
        shift = 4 * ROW_BITS - 16
        acl_value, acl_mask = HOT_PROTOCOL << shift, 0xFF << shift
        self.send(slot_write(self.next_tag(), Table.A6, HOT_BANK, 0, acl_value, acl_mask, rng.getrandbits(24),
                             counter_id=self.hot_acl_id))
        await self.drain()
        for record in self.records[first:]:
            if record.seen.status != Status.OK:
                env.error(f"setup command {Opcode(record.seen.opcode).name}: {record.seen.describe()}")
        route = (Table.R4, prefix_value(Table.R4, HOT_VRF, HOT_ADDRESS, HOT_LENGTH), prefix_mask(Table.R4, HOT_LENGTH))
        self.hot = self.timing.flow(route=route, acl=(Table.A6, acl_value, acl_mask), profile=HOT_PROFILE)
        env.log.info("hot route id %d, hot A6 id %d, pool %s", self.hot_route_id, self.hot_acl_id, self.pool)

    # LOOKUPS AND COMMANDS

    def request(self):
        rng = self.rng
        if rng.random() < HOT_SHARE:
            header, tuser = self.hot.header, request_tuser(self.hot.profile, rng.getrandbits(16))
        else:
            header, tuser = super().request()
        return header, tuser | draw_length(rng) << LENGTH_SHIFT

    def target(self):
        rng = self.rng
        choice = rng.random()
        if choice < 0.3:
            return ROUTE, self.hot_route_id
        if choice < 0.5:
            return ACL, self.hot_acl_id
        rules = self.rules.rules_of(Table.A4)
        if choice < 0.75 or not rules:
            return ROUTE, rng.choice(self.pool)
        return ACL, rng.choice(rules)

    def targets(self):
        rules = self.rules.rules_of(Table.A4)
        found = {(ROUTE, counter_id) for counter_id in self.pool + [self.hot_route_id]}
        found |= {(ACL, counter_id) for counter_id in rules[:FINAL_RULES] + [self.hot_acl_id]}
        return sorted(found)

    def accepted_by(self, cycle):
        lookups = self.env.lookups
        count = len(lookups)
        while count and lookups[count - 1].cycle > cycle:
            count -= 1
        return count

    def learn(self, op):
        """Lookups accepted up to the W transfer past the boundary, when lookups ran every cycle around it."""
        env = self.env
        accepted = self.accepted_by(op.w_cycle)
        if accepted < AIM_STEPS + 32 or accepted + 8 > env.req_count:
            return
        window = env.lookups[accepted - AIM_STEPS - 32:accepted + 8]
        if window[-1].cycle - window[0].cycle == len(window) - 1:
            self.depths.append(accepted - env.index_of(op.seen.boundary))

    @property
    def depth(self):
        if not self.depths:
            self.env.error("no counter command ran with a lookup every cycle, so no command can be aimed")
            return 0
        return max(set(self.depths), key=self.depths.count)

    async def reads(self, until, gap=(20, 120), kind_share=0.0):
        """Reads, reads with clear and clears of a kind at random times until the lookups reach an index."""
        env = self.env
        rng = self.rng
        while True:
            await env.cycles(rng.randint(*gap))
            if env.req_count >= until:
                return
            kind, counter_id = self.target()
            choice = rng.random()
            if choice < kind_share:
                action = CLEAR_KIND
            else:
                action = READ_CLEAR if choice < 0.4 else READ
            self.learn(await env.counter_command(kind, counter_id, action))

    async def counted_updates(self, until, kind_share=0.0):
        """Route and ACL updates one at a time, so that the last ends soon after the lookups reach an index."""
        env = self.env
        reader = cocotb.start_soon(self.reads(until, kind_share=kind_share))
        turn = 0
        while env.req_count < until:
            beats = self.rules.random_command(Table.A4, FILL) if turn % 2 else self.route_update()
            record = await env.command(beats)
            self.records.append(record)
            turn += 1
        await reader

    async def wait_for(self, index):
        env = self.env
        await env.wait_until(lambda: env.req_count > index, 20000, f"acceptance of lookup {index}")
        return env.lookups[index].cycle

    async def aim_cycle(self, boundary):
        """The cycle whose W transfer should give a boundary at the lookup index, with a lookup every cycle."""
        env = self.env
        anchor = boundary + self.depth - AIM_STEPS
        if env.req_count > anchor:
            env.error(f"the command aimed at lookup {boundary} was started after lookup {anchor}, too late to aim")
        return await self.wait_for(anchor) + AIM_STEPS - 1

    async def aimed_command(self, boundary, kind, counter_id, action):
        await self.timing.select(kind, counter_id)
        op = await self.timing.command_at(await self.aim_cycle(boundary), kind, counter_id, action)
        self.learn(op)
        return op

    def expect_boundary(self, op, target, what, low=0):
        index = self.env.index_of(op.seen.boundary)
        low, high = max(low, target - NEAR), target + NEAR
        self.env.log.info("%s: boundary %d (lookup %d of the run), W transfer with %d lookups accepted", what,
                          op.seen.boundary, index, self.accepted_by(op.w_cycle))
        if not low <= index <= high:
            self.env.error(f"{what}: boundary {op.seen.boundary} is lookup {index}, outside the aimed "
                           f"{low} to {high}, so the case did not run")

    async def hot_rewrite(self, held=False):
        """ROUTE_INSERT of the hot key with a new id, under lookups; returns the record."""
        env = self.env
        old, self.hot_route_id = self.hot_route_id, self.fresh_id()
        beats = route_insert(self.next_tag(), Table.R4, HOT_LENGTH, HOT_VRF, HOT_ADDRESS, self.rng.getrandbits(20),
                             counter_id=self.hot_route_id)
        sent = env.req_count
        if held:
            record = await self.timing.held_completion(beats)
        else:
            record = await env.command(beats)
        self.records.append(record)
        if not held:
            env.log.info("hot route rewrite from id %d to %d: commit %d lookups after the send", old,
                         self.hot_route_id, env.index_of(record.seen.commit_seq) - sent)
        return old, record

    def check_sides(self):
        """Pool routes, the hot route, A4 rules and the hot A6 entry each counted lookups on both sides of the wrap."""
        env = self.env
        groups = ("pool route", "hot route", "A4 rule", "hot A6 entry")
        counts = [[0] * len(groups) for _ in range(2)]
        pool = {env.model.stats.index(counter_id) for counter_id in self.pool}
        for record in env.lookups:
            if record.answer is None or record.result_tuser is None:
                continue
            side = counts[record.index >= WRAP_LEAD]
            route_ids, acl_ids = env.model.counted_ids(record.answer)
            route_id = record.result_tuser & ones(COUNTER_ID_BITS)
            hot = record.header == self.hot.header
            if route_ids and (hot or env.model.stats.index(route_id) in pool):
                side[1 if hot else 0] += 1
            if acl_ids:
                side[3 if hot else 2] += 1
        for name, before, after in zip(groups, *counts):
            env.log.info("%s: %d lookups counted before the wrap, %d after it", name, before, after)
            if not before or not after:
                env.error(f"no {name} counted lookups on both sides of the wrap")

    async def finish(self, until):
        """Lookups stop at an index, and the counters are read with the request port idle."""
        self.limit = until
        await self.stop_at("at the end")
        for kind, counter_id in self.targets():
            await self.env.read_counter(kind, counter_id)
        self.check_sides()
        await self.env.finish()


async def counter_run(dut, seed, at_wrap):
    """Counting from before the wrap to well after it, with at_wrap aimed at the lookups around 0."""
    bench = await CounterWrapBench.start(dut, seed)
    env = bench.env

    # BEFORE THE WRAP
    bench.traffic(WRAP_LEAD + COUNTED_RUN)
    await bench.counted_updates(WRAP_LEAD // 3, kind_share=0.05)
    await env.clear_counters(ACL)
    await bench.counted_updates(WRAP_LEAD - 2000)
    await env.clear_counters(ROUTE)
    env.log.info("updates before the wrap done at lookup %d", env.req_count)
    await bench.hot_rewrite()
    await env.read_counter(ROUTE, bench.hot_route_id)

    # A command can take hundreds of lookups, so only reads run up to the wrap
    await bench.reads(WRAP_LEAD - 600)
    env.log.info("reads before the wrap done at lookup %d", env.req_count)

    # AT THE WRAP
    await at_wrap(bench)

    # AFTER THE WRAP
    await bench.counted_updates(WRAP_LEAD + COUNTED_RUN - 100)
    await bench.finish(WRAP_LEAD + COUNTED_RUN)


async def reads_at_wrap(bench):
    """A read of the hot A6 id just after the wrap, then a read with clear of the hot route id."""
    first = await bench.aimed_command(WRAP_LEAD + 1, ACL, bench.hot_acl_id, READ)
    bench.expect_boundary(first, WRAP_LEAD + 1, "read just after the wrap", low=WRAP_LEAD)
    second = await bench.aimed_command(WRAP_LEAD + 96, ROUTE, bench.hot_route_id, READ_CLEAR)
    bench.expect_boundary(second, WRAP_LEAD + 96, "read with clear after the wrap")


async def clear_at_wrap(bench):
    """A clear of the route kind whose boundary is 0, with lookups on both sides of the wrap in flight."""
    env = bench.env
    op = await bench.aimed_command(WRAP_LEAD, ROUTE, bench.hot_route_id, CLEAR_KIND)
    bench.expect_boundary(op, WRAP_LEAD, "clear of the route kind at the wrap")
    if not op.results_before < WRAP_LEAD < bench.accepted_by(op.w_cycle):
        env.error("the clear of the route kind was written with no lookups from both sides of the wrap in flight")
    await bench.aimed_command(WRAP_LEAD + 96, ROUTE, bench.hot_route_id, READ_CLEAR)


async def commit_at_wrap(bench):
    """A rewrite of the hot route's id commits before the wrap, and a read with clear of the old id is written in
    the cycle after its completion, with its boundary just after the wrap."""
    env = bench.env
    timing = bench.timing
    await bench.drain()
    # The commit lead of the same rewrite has ranged from 21 to 81 lookups, so
    # the send is placed by the bound rather than by the lead measured before
    send = WRAP_LEAD - ROUTE_COMMIT_BOUND - COMMIT_MARGIN
    if env.req_count > send:
        env.error(f"the rewrite was due at lookup {send} and started after lookup {env.req_count}")
    await bench.wait_for(send)
    old, record = await bench.hot_rewrite(held=True)
    await timing.select(ROUTE, old)
    wanted = await bench.aim_cycle(WRAP_LEAD + 2)
    released = wanted - timing.release_lead - 1

    async def release():
        while env.cycle < released:
            await RisingEdge(env.dut.clk)
        env.cpl_sink.pause = False

    releaser = cocotb.start_soon(release())
    op = await timing.command_at(wanted, ROUTE, old, READ_CLEAR)
    await releaser
    await env.wait_command(record)
    env.log.info("rewrite committed at %d, completion in cycle %d, read with clear of id %d written in cycle %d",
                 record.seen.commit_seq, record.cpl_cycle, old, op.w_cycle)
    if env.index_of(record.seen.commit_seq) >= WRAP_LEAD:
        env.error(f"the rewrite committed at {record.seen.commit_seq}, after the wrap, so the case did not run")
    if op.w_cycle != record.cpl_cycle + 1:
        env.error(f"the read with clear was written {op.w_cycle - record.cpl_cycle} cycles after the completion, "
                  "not in the next cycle")
    bench.expect_boundary(op, WRAP_LEAD + 2, "read with clear after the rewrite completion", low=WRAP_LEAD)
    await env.read_counter(ROUTE, bench.hot_route_id)


@cocotb.test(timeout_time=2000, timeout_unit="us")
async def wrap_counter_reads(dut):
    """Counters won on both sides of the wrap, with a read just after it."""
    await counter_run(dut, seed=183, at_wrap=reads_at_wrap)


@cocotb.test(timeout_time=2000, timeout_unit="us")
async def wrap_counter_clear(dut):
    """A clear of a kind whose boundary is the wrap."""
    await counter_run(dut, seed=184, at_wrap=clear_at_wrap)


@cocotb.test(timeout_time=2000, timeout_unit="us")
async def wrap_counter_commit(dut):
    """A read with clear after a completion that committed on the other side of the wrap."""
    await counter_run(dut, seed=185, at_wrap=commit_at_wrap)
