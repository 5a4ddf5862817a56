import cocotb
from cocotb.triggers import RisingEdge

import tcam_coverage as coverage
from tcam_env import TcamEnv, TestbenchError, build_config, random_pause
from solgen import AclRules, HeaderBuilder, RawTables, RouteTable, prefix_mask, prefix_value, route_query
from solgen import standard_profiles, standard_ranges
from solmodel import (
    CounterAction,
    CounterKind,
    Opcode,
    Reg,
    Status,
    Table,
    acl_delete,
    acl_insert,
    bank_move,
    make_key,
    request_tuser,
    route_delete,
    route_insert,
    table_mode,
    with_counter_id,
)
from solmodel.commands import Command
from solmodel.spec import COUNTER_ID_BITS, ROW_BITS, ones

ROUTE = CounterKind.ROUTE
ACL = CounterKind.ACL
READ = CounterAction.READ
READ_CLEAR = CounterAction.READ_CLEAR
CLEAR_KIND = CounterAction.CLEAR_KIND
LARGEST_LENGTH = (1 << 14) - 1
LENGTH_SHIFT = 20

BOTH_PROFILE = 0  # R4 and A4
ACL_ONLY_PROFILE = 3
R4_ONLY_PROFILE = 2
R6_A4_PROFILE = 4
A6_ONLY_PROFILE = 7

INJECT_AD_UNCORRECTABLE = 0x2
INJECT_PARITY = 0x10

# The W transfer of a swept command falls this many cycles after the first
# lookup of a burst, so that the burst's first counter update is from five
# cycles short of its stage to ten cycles past it.
SWEEP_OFFSETS = range(6, 22)
SWEEP_BURST = 48
SWEEP_GAP = 40
SWEEP_TRIES = 3

A4_WIDTH = 2 * ROW_BITS
A4_PROFILE_BYTE = 0
A4_PROTOCOL_BYTE = 1
A4_SOURCE_BYTE = 2
A4_DESTINATION_BYTE = 6
TIE_CLASS = 20
TIE_ACTION = 0x7E0001
HOT_PROTOCOL = 6
COLD_PROTOCOL = 17


def draw_length(rng):
    """Empty requests, common frame sizes, any length, and the largest the field holds."""
    choice = rng.random()
    if choice < 0.05:
        return 0
    if choice < 0.10:
        return LARGEST_LENGTH
    if choice < 0.40:
        return rng.choice((64, 128, 576, 1500, 9000))
    return rng.randrange(LARGEST_LENGTH + 1)


def a4_field(byte, value, care=0xFF):
    """Value and mask of one key byte of an A4 rule."""
    shift = A4_WIDTH - 8 - 8 * byte
    return (value & care) << shift, care << shift


def a4_rule(*fields):
    value = mask = 0
    for byte, field_value, care in fields:
        part_value, part_mask = a4_field(byte, field_value, care)
        value |= part_value
        mask |= part_mask
    return value, mask


class Flow:
    """A header and profile that win chosen entries."""

    def __init__(self, header, profile):
        self.header = header
        self.profile = profile


class CounterBench:
    """Entries with counter ids, lookups aimed at them with drawn lengths, and counter commands at chosen cycles."""

    def __init__(self, env, profiles, ranges):
        self.env = env
        self.rng = env.rng
        self.profiles = profiles
        self.ranges = ranges
        self.headers = HeaderBuilder(env.rng)
        self.raw = RawTables(env.config, env.rng, profiles)
        self.serial = 0
        self.write_lead = 1
        self.release_lead = 1

    @classmethod
    async def start(cls, dut, seed, config=None):
        config = config or build_config(dut)
        env = TcamEnv(dut, seed=seed, config=config)
        await env.reset()
        await env.wait_init()
        bench = cls(env, standard_profiles(), standard_ranges())
        await bench.write_setup()
        return bench

    async def write_setup(self):
        env = self.env
        for number, profile in self.profiles.items():
            await env.write_profile(number, profile)
        for index, port_range in enumerate(self.ranges):
            await env.write(Reg.RANGE + 4 * index, port_range.to_word())

    def tag(self):
        self.serial = (self.serial + 1) & 0xFFFF
        return self.serial

    def draw_id(self):
        return self.rng.getrandbits(COUNTER_ID_BITS)

    def limited(self, count):
        """Table fills are capped so that the release form of a test keeps the compact form's length."""
        return min(count, 48)

    # ENTRIES

    async def ok(self, beats):
        record = await self.env.command(beats)
        if record.seen.status != Status.OK:
            raise TestbenchError(f"command {Command(beats).opcode:#x} completed {record.seen.describe()}")
        return record

    async def raw_bank(self, table, bank):
        await self.ok(self.raw.move(bank, table))

    def raw_write(self, table, bank, row, counter_id, value=None, mask=None):
        if value is None:
            value, mask = self.raw.random_entry(table, self.raw.acl_selectors(table))
        beats = self.raw.write(table, bank, row, value, mask, self.rng.getrandbits(24))
        return with_counter_id(beats, counter_id), value, mask

    async def raw_entry(self, table, bank, row, counter_id, value=None, mask=None):
        beats, value, mask = self.raw_write(table, bank, row, counter_id, value, mask)
        await self.ok(beats)
        return value, mask

    async def managed_routes(self, table, banks):
        await self.ok(table_mode(self.tag(), table, True))
        for rank, bank in enumerate(banks):
            await self.ok(bank_move(self.tag(), bank, table, rank))
        return RouteTable(table, self.rng, capacity=len(banks) * self.env.config.entries_per_bank(table),
                          profiles=self.profiles)

    async def managed_rules(self, table, banks, classes=None):
        await self.ok(table_mode(self.tag(), table, True))
        for rank, bank in enumerate(banks):
            await self.ok(bank_move(self.tag(), bank, table, rank))
        rules = AclRules(self.env.config, self.rng, self.profiles, self.ranges, classes)
        rules.banks[table] = len(banks)
        return rules

    # FLOWS AND TRAFFIC

    def flow(self, route=None, acl=None, profile=BOTH_PROFILE):
        """A header that matches a route entry and an ACL entry, each given as (table, value, mask)."""
        header = self.headers.random_header()
        chosen = self.profiles[profile]
        if route is not None:
            header = self.headers.route_header(chosen, route[0], route[1], route[2], header)
        if acl is not None:
            header = self.headers.acl_header(chosen, self.ranges, acl[0], acl[1], acl[2], header)
        return Flow(header, profile)

    def request(self, flow):
        return flow.header, request_tuser(flow.profile, self.rng.getrandbits(16), draw_length(self.rng))

    def with_length(self, request):
        header, tuser = request
        return header, tuser | draw_length(self.rng) << LENGTH_SHIFT

    def run(self, next_request, count):
        """A lookup every cycle from next_request, count of them; returns the remaining count."""
        remaining = [count]

        def source():
            if remaining[0] == 0:
                return None
            remaining[0] -= 1
            return next_request()

        self.env.start_traffic(source)
        return remaining

    def run_flows(self, flows, count, in_turn=False):
        turn = [0]

        def next_request():
            turn[0] += 1
            flow = flows[turn[0] % len(flows)] if in_turn else self.rng.choice(flows)
            return self.request(flow)

        return self.run(next_request, count)

    async def finish_traffic(self, remaining):
        await self.env.wait_until(lambda: remaining[0] == 0, 1 << 20, "end of the lookups")
        await self.env.quiet()

    # COUNTER COMMANDS

    async def random_commands(self, targets, remaining, gap=(10, 120), clear_share=0.4, kind_share=0.05):
        """Reads, reads with clear and rare clears of a kind at random times while lookups run."""
        env = self.env
        while remaining[0] > 0:
            await env.cycles(self.rng.randint(*gap))
            if remaining[0] == 0 or not targets:
                break
            kind, counter_id = self.rng.choice(sorted(targets))
            choice = self.rng.random()
            if choice < kind_share:
                await env.counter_command(kind, counter_id, CLEAR_KIND)
            else:
                await env.read_counter(kind, counter_id, clear=choice < clear_share)

    async def read_all(self, targets, clear=False):
        for kind, counter_id in sorted(set(targets)):
            await self.env.read_counter(kind, counter_id, clear)

    async def select(self, kind, counter_id):
        await self.env.write(Reg.CNT_SEL, counter_id | int(kind) << 16)

    async def calibrate(self, kind, counter_id):
        """Cycles from the call of a register write to its W transfer, and from a TREADY release to the
        completion's transfer."""
        env = self.env
        await self.select(kind, counter_id)
        await RisingEdge(env.dut.clk)
        called = env.cycle
        op = await env.counter_command(kind, counter_id, READ, select=False)
        self.write_lead = op.w_cycle - called
        record = await self.held_completion(table_mode(self.tag(), Table.A6, False))
        released = env.cycle
        env.cpl_sink.pause = False
        await env.wait_command(record)
        self.release_lead = record.cpl_cycle - released
        env.log.info("W transfer %d cycles after the write call, completion %d cycles after the TREADY release",
                     self.write_lead, self.release_lead)

    async def command_at(self, cycle, kind, counter_id, action):
        """A counter command whose W transfer falls in the given cycle, with CNT_SEL already written."""
        env = self.env
        while env.cycle < cycle - self.write_lead:
            await RisingEdge(env.dut.clk)
        return await env.counter_command(kind, counter_id, action, select=False)

    async def held_completion(self, beats):
        """Send a command with TREADY low and wait until its completion is offered."""
        env = self.env
        env.cpl_sink.pause = True
        record = env.send_command(beats)
        await env.wait_until(lambda: env.level(env.dut.m_axis_cpl_tvalid) == 1, 20000, "an offered completion")
        await RisingEdge(env.dut.clk)
        return record

    async def read_after_completion(self, beats, kind, counter_id, action=READ_CLEAR):
        """Issue a counter command whose W transfer is in the cycle after the completion of the command."""
        env = self.env
        await self.select(kind, counter_id)
        record = await self.held_completion(beats)
        released = env.cycle + 2
        wanted = released + self.release_lead + 1

        async def release():
            while env.cycle < released:
                await RisingEdge(env.dut.clk)
            env.cpl_sink.pause = False

        releaser = cocotb.start_soon(release())
        op = await self.command_at(wanted, kind, counter_id, action)
        await releaser
        await env.wait_command(record)
        gap = op.w_cycle - record.cpl_cycle
        if gap == 1:
            opcode = Command(beats).opcode
            coverage.counter_after_completion(Opcode(opcode).name if opcode in set(Opcode) else "UNKNOWN")
        else:
            # Timing drifts only if a port was busy; the next attempt corrects for it
            self.release_lead += gap - 1
            env.log.info("counter command %d cycles after the completion of tag 0x%04x", gap, record.seen.tag)
        return record, op, gap

    async def wait_accepted(self, index, bound=4000):
        env = self.env
        await env.wait_until(lambda: env.req_count > index, bound, f"acceptance of lookup {index}")
        return env.lookups[index].cycle


# BOTH KINDS AT FULL RATE

async def run_random(dut, seed, lookups):
    """Raw and managed tables of both kinds with drawn ids, a lookup every cycle, commands and random reads."""
    bench = await CounterBench.start(dut, seed)
    env = bench.env
    rng = bench.rng
    cfg = env.config
    pool = [bench.draw_id() for _ in range(12)]
    pool += [(pool[0] + cfg.num_counters) & ones(COUNTER_ID_BITS), (pool[1] + cfg.num_counters) & ones(COUNTER_ID_BITS)]
    targets = set()

    routes = await bench.managed_routes(Table.R4, [0, 1])
    rules = await bench.managed_rules(Table.A4, [2, 3])
    await bench.raw_bank(Table.R6, 4)
    await bench.raw_bank(Table.A6, 5)

    def route_command(beats):
        if Command(beats).opcode != Opcode.ROUTE_INSERT:
            return beats
        counter_id = rng.choice(pool)
        targets.add((ROUTE, counter_id))
        return with_counter_id(beats, counter_id)

    def rule_command(beats):
        command = Command(beats)
        if command.opcode == Opcode.ACL_INSERT:
            targets.add((ACL, command.rule_id))
        return beats

    def raw_command():
        table = rng.choice((Table.R6, Table.A6))
        bank = 4 if table == Table.R6 else 5
        step = 2 if table == Table.R6 else 4
        counter_id = rng.choice(pool)
        targets.add((ROUTE if table == Table.R6 else ACL, counter_id))
        beats, _, _ = bench.raw_write(table, bank, rng.randrange(0, cfg.bank_rows, step), counter_id)
        return beats

    for key in routes.build(bench.limited(routes.capacity // 2)):
        await bench.ok(route_command(routes.insert(key)))
    for _ in range(bench.limited(rules.capacity(Table.A4) // 2)):
        await bench.ok(rule_command(rules.insert(Table.A4)))
    for _ in range(bench.limited(cfg.bank_rows // 4)):
        await env.command(raw_command())

    def next_request():
        choice = rng.random()
        if choice < 0.35:
            return bench.with_length(routes.lookup())
        if choice < 0.7:
            return bench.with_length(rules.lookup(Table.A4))
        return bench.with_length(bench.raw.lookup(bench.ranges))

    env.cpl_sink.set_pause_generator(random_pause(rng, 0.3))
    remaining = bench.run(next_request, lookups)
    reader = cocotb.start_soon(bench.random_commands(targets, remaining))
    while remaining[0] > 0:
        if env.cmd_source.count() == 0 and not env.cmd_inflight:
            choice = rng.random()
            if choice < 0.4:
                env.send_command(route_command(routes.update(fill=0.8)))
            elif choice < 0.8:
                env.send_command(rule_command(rules.random_command(Table.A4, fill=0.8)))
            else:
                env.send_command(raw_command())
        await env.cycles(1)
    await reader
    env.cpl_sink.clear_pause_generator()
    env.cpl_sink.pause = False
    await env.quiet()
    await bench.read_all(targets)
    await env.finish()


# HOT FLOWS

async def hot_tables(bench, route_ids, acl_ids):
    """Raw R4 and A4 entries with the given ids and one flow that wins each pair."""
    await bench.raw_bank(Table.R4, 0)
    await bench.raw_bank(Table.A4, 1)
    flows = []
    for index, (route_id, acl_id) in enumerate(zip(route_ids, acl_ids)):
        route_value, route_mask = prefix_value(Table.R4, 1 + index, 0x0A000000, 8), prefix_mask(Table.R4, 8)
        await bench.raw_entry(Table.R4, 0, index, route_id, route_value, route_mask)
        acl_value, acl_mask = a4_rule((A4_PROFILE_BYTE, BOTH_PROFILE, 0xFF), (A4_DESTINATION_BYTE, index, 0xFF))
        await bench.raw_entry(Table.A4, 1, 2 * index, acl_id, acl_value, acl_mask)
        flows.append(bench.flow((Table.R4, route_value, route_mask), (Table.A4, acl_value, acl_mask)))
    return flows


async def run_hot_flow(dut, seed, lookups):
    """One flow won every cycle, then two flows in turn, with reads and reads with clear at random times."""
    bench = await CounterBench.start(dut, seed)
    env = bench.env
    route_ids = [bench.draw_id(), bench.draw_id()]
    acl_ids = [bench.draw_id(), bench.draw_id()]
    flows = await hot_tables(bench, route_ids, acl_ids)
    targets = {(ROUTE, counter_id) for counter_id in route_ids} | {(ACL, counter_id) for counter_id in acl_ids}

    remaining = bench.run_flows(flows[:1], lookups)
    await bench.random_commands({(ROUTE, route_ids[0]), (ACL, acl_ids[0])}, remaining, gap=(0, 60),
                                clear_share=0.5, kind_share=0)
    await bench.finish_traffic(remaining)
    await bench.read_all(targets)

    remaining = bench.run_flows(flows, lookups, in_turn=True)
    await bench.random_commands(targets, remaining, gap=(0, 60), clear_share=0.5, kind_share=0)
    await bench.finish_traffic(remaining)
    await bench.read_all(targets)

    # Sparse lookups leave the refresh walk free cycles between the updates and the host commands
    env.req_source.set_pause_generator(random_pause(bench.rng, 0.6))
    remaining = bench.run_flows(flows, lookups // 2)
    await bench.random_commands(targets, remaining, gap=(0, 60), clear_share=0.5, kind_share=0.1)
    await bench.finish_traffic(remaining)
    env.req_source.clear_pause_generator()
    env.req_source.pause = False
    await bench.read_all(targets)
    await env.finish()


async def run_byte_carry(dut, seed, lookups):
    """The largest packet length on one flow until the byte counts pass 2^32, read now and then."""
    bench = await CounterBench.start(dut, seed)
    env = bench.env
    route_id, acl_id = bench.draw_id(), bench.draw_id()
    flows = await hot_tables(bench, [route_id], [acl_id])
    remaining = bench.run(lambda: (flows[0].header, request_tuser(BOTH_PROFILE, 0, LARGEST_LENGTH)), lookups)
    while remaining[0] > 0:
        await env.cycles(min(remaining[0], 20000) + 1)
        await env.read_counter(ROUTE, route_id)
        await env.read_counter(ACL, acl_id)
    await bench.finish_traffic(remaining)
    for kind, counter_id in ((ROUTE, route_id), (ACL, acl_id)):
        seen = await env.read_counter(kind, counter_id, clear=True)
        if seen.bytes >> 32 == 0:
            env.error(f"{kind.name} byte count 0x{seen.bytes:x} never passed 2^32")
    await env.finish()


async def run_clear_sweep(dut, seed):
    """Reads with clear and clears of a kind at 16 consecutive offsets from the start of a burst of one flow."""
    bench = await CounterBench.start(dut, seed)
    env = bench.env
    route_id, acl_id = bench.draw_id(), bench.draw_id()
    flows = await hot_tables(bench, [route_id], [acl_id])
    await bench.calibrate(ROUTE, route_id)

    for action, kind, counter_id in ((READ_CLEAR, ROUTE, route_id), (CLEAR_KIND, ACL, acl_id),
                                     (READ_CLEAR, ACL, acl_id), (CLEAR_KIND, ROUTE, route_id)):
        reached = set()
        for offset in SWEEP_OFFSETS:
            for _ in range(SWEEP_TRIES):
                await bench.select(kind, counter_id)
                await env.quiet()
                first = env.req_count
                remaining = bench.run_flows(flows, SWEEP_BURST)
                start = await bench.wait_accepted(first)
                op = await bench.command_at(start + offset, kind, counter_id, action)
                await bench.finish_traffic(remaining)
                await env.read_counter(kind, counter_id)
                if op.w_cycle - start == offset:
                    reached.add(offset)
                    coverage.counter_offset(offset - SWEEP_OFFSETS[0])
                    break
                bench.write_lead += op.w_cycle - start - offset
        missed = sorted(set(SWEEP_OFFSETS) - reached)
        if missed:
            env.error(f"{action.name} of {kind.name}: no W transfer at offsets {missed} from a burst start")
    await env.finish()


# COMPLETIONS BEFORE A READ

async def run_after_completion(dut, seed):
    """A read with clear in the cycle after a delete's completion, and after a rewrite that changes the id,
    with the entry won every cycle."""
    bench = await CounterBench.start(dut, seed)
    env = bench.env
    rng = bench.rng
    await bench.managed_routes(Table.R4, [0])
    await bench.managed_rules(Table.A4, [1])
    await bench.calibrate(ROUTE, 0)
    exact = set()
    vrfs = [0x100 + index for index in range(6)]
    keys = [make_key(Table.R4, vrf, 0x0A000000, 8) for vrf in vrfs]
    ids = {}
    for key in keys:
        ids[key] = bench.draw_id()
        await bench.ok(route_insert(bench.tag(), Table.R4, key.length, key.vrf, key.address, rng.getrandbits(20),
                                    counter_id=ids[key]))
    rule_ids = rng.sample(range(1 << COUNTER_ID_BITS), 4)
    rule_flows = {}
    for index, rule_id in enumerate(rule_ids):
        value, mask = a4_rule((A4_PROFILE_BYTE, ACL_ONLY_PROFILE, 0xFF), (A4_DESTINATION_BYTE, index, 0xFF))
        await bench.ok(acl_insert(bench.tag(), Table.A4, 10, rule_id, rng.getrandbits(24), value, mask))
        rule_flows[rule_id] = bench.flow(acl=(Table.A4, value, mask), profile=ACL_ONLY_PROFILE)

    def route_flow(key):
        value, mask = prefix_value(Table.R4, key.vrf, key.address, 8), prefix_mask(Table.R4, 8)
        return bench.flow(route=(Table.R4, value, mask), profile=R4_ONLY_PROFILE)

    # Rewrites: the old id holds every lookup below the commit, the new one the rest
    for key in keys[:3]:
        remaining = bench.run_flows([route_flow(key)], 1 << 20)
        await env.cycles(rng.randint(40, 80))
        old, new = ids[key], bench.draw_id()
        beats = route_insert(bench.tag(), Table.R4, key.length, key.vrf, key.address, rng.getrandbits(20),
                             counter_id=new)
        ids[key] = new
        _, _, gap = await bench.read_after_completion(beats, ROUTE, old)
        if gap == 1:
            exact.add("rewrite")
        await env.cycles(rng.randint(20, 60))
        remaining[0] = 0
        await bench.finish_traffic(remaining)
        await env.read_counter(ROUTE, old)
        await env.read_counter(ROUTE, new)

    # Deletes of routes and rules
    for key in keys[3:]:
        remaining = bench.run_flows([route_flow(key)], 1 << 20)
        await env.cycles(rng.randint(40, 80))
        beats = route_delete(bench.tag(), Table.R4, key.length, key.vrf, key.address)
        _, _, gap = await bench.read_after_completion(beats, ROUTE, ids[key])
        if gap == 1:
            exact.add("route delete")
        remaining[0] = 0
        await bench.finish_traffic(remaining)
        await env.read_counter(ROUTE, ids[key])
    for rule_id in rule_ids[:3]:
        remaining = bench.run_flows([rule_flows[rule_id]], 1 << 20)
        await env.cycles(rng.randint(40, 80))
        _, _, gap = await bench.read_after_completion(acl_delete(bench.tag(), Table.A4, rule_id), ACL, rule_id)
        if gap == 1:
            exact.add("rule delete")
        remaining[0] = 0
        await bench.finish_traffic(remaining)
        await env.read_counter(ACL, rule_id)

    # Commands that complete within a few cycles of their commit, so that the read has to wait for it
    key = keys[0]
    remaining = bench.run_flows([route_flow(key)], 1 << 20)
    for attempt in range(6):
        await env.cycles(rng.randint(20, 50))
        if attempt % 2:
            beats = route_query(bench.tag(), Table.R4, key, clear=True)
        else:
            beats = [0xFF | bench.tag() << 16]
        _, _, gap = await bench.read_after_completion(beats, ROUTE, ids[key], rng.choice((READ, READ_CLEAR)))
        if gap == 1:
            exact.add("query" if attempt % 2 else "malformed")
    remaining[0] = 0
    await bench.finish_traffic(remaining)
    await env.read_counter(ROUTE, ids[key])
    missed = {"rewrite", "route delete", "rule delete", "query", "malformed"} - exact
    if missed:
        env.error(f"no counter command had its W transfer in the cycle after the completion of a {sorted(missed)}")
    await env.finish()


# MOVES, SLIDES, REPAIRS AND REWRITES

def moved(before, after, key):
    """True when the entry held under key sits at another position after a command."""
    old = [position for position, held in before.items() if held == key]
    new = [position for position, held in after.items() if held == key]
    return bool(old) and bool(new) and old != new


async def run_moves(dut, seed, updates):
    """Counting through route and ACL moves, BANK_MOVE slides, scrub and refresh repairs, and id rewrites."""
    bench = await CounterBench.start(dut, seed)
    env = bench.env
    rng = bench.rng
    cfg = env.config
    monitor = env.watch_routes()
    targets = set()

    routes = await bench.managed_routes(Table.R4, [0, 1])
    rules = await bench.managed_rules(Table.A4, [2, 3], classes=[0, 4, 9, 15, 22, 31, 32, 40, 63])
    route_ids = {}
    for key in routes.build(bench.limited(routes.capacity * 5 // 8)):
        route_ids[key] = bench.draw_id()
        targets.add((ROUTE, route_ids[key]))
        await bench.ok(with_counter_id(routes.insert(key), route_ids[key]))
    for _ in range(bench.limited(rules.capacity(Table.A4) * 5 // 8)):
        beats = rules.insert(Table.A4)
        targets.add((ACL, Command(beats).rule_id))
        await bench.ok(beats)

    def next_request():
        if rng.random() < 0.5:
            return bench.with_length(routes.lookup(hit_ratio=1.0))
        return bench.with_length(rules.lookup(Table.A4, hit_ratio=1.0))

    # Updates that shift entries under lookups that win them
    remaining = bench.run(next_request, 1 << 20)
    for _ in range(updates):
        before_routes = dict(monitor.positions[Table.R4])
        before_rules = dict(monitor.positions[Table.A4])
        if rng.random() < 0.5:
            key = routes.new_key()
            if key is None or len(routes.live) >= routes.capacity - 1:
                await env.command(routes.delete(rng.choice(list(routes.live))))
            else:
                route_ids[key] = bench.draw_id()
                targets.add((ROUTE, route_ids[key]))
                await env.command(with_counter_id(routes.insert(key), route_ids[key]))
        elif len(rules.rules_of(Table.A4)) >= rules.capacity(Table.A4) - 1:
            await env.command(rules.delete(Table.A4, rng.choice(rules.rules_of(Table.A4))))
        else:
            beats = rules.insert(Table.A4, rule_class=rng.choice((0, 4, 9)))
            targets.add((ACL, Command(beats).rule_id))
            await env.command(beats)
        if any(moved(before_routes, monitor.positions[Table.R4], key) for key in before_routes.values()):
            coverage.counter_moving("route_move")
        if any(moved(before_rules, monitor.positions[Table.A4], rows) for rows in before_rules.values()):
            coverage.counter_moving("acl_move")
        await env.cycles(rng.randint(10, 40))
    await bench.read_all(targets)

    # A bank joins each managed table and the entries between it and the pool slide across
    for table, bank in ((Table.R4, 6), (Table.A4, 7)):
        record = await env.command(bank_move(bench.tag(), bank, table, rng.randrange(3)))
        if record.seen.status == Status.OK and record.seen.moves:
            coverage.counter_moving("bank_slide")
        if table == Table.R4:
            routes.capacity += cfg.entries_per_bank(table)
        else:
            rules.banks[table] += 1
        await env.cycles(rng.randint(20, 60))
    remaining[0] = 0
    await bench.finish_traffic(remaining)
    await bench.read_all(targets, clear=True)

    # Rewrites that change the id of an entry won every cycle
    key = rng.choice(list(routes.live))
    flow = Flow(*routes.aimed_header(key, R4_ONLY_PROFILE))
    await bench.raw_bank(Table.R6, 8)
    raw_value, raw_mask = bench.raw.route_entry(Table.R6)
    raw_id = bench.draw_id()
    await bench.raw_entry(Table.R6, 8, 0, raw_id, raw_value, raw_mask)
    raw_flow = bench.flow(route=(Table.R6, raw_value, raw_mask), profile=R6_A4_PROFILE)
    remaining = bench.run_flows([flow, raw_flow], 1 << 20, in_turn=True)
    for _ in range(3):
        await env.cycles(rng.randint(30, 90))
        old = route_ids[key]
        route_ids[key] = bench.draw_id()
        await bench.ok(route_insert(bench.tag(), Table.R4, key.length, key.vrf, key.address, rng.getrandbits(20),
                                    counter_id=route_ids[key]))
        targets |= {(ROUTE, old), (ROUTE, route_ids[key])}
        await env.cycles(rng.randint(30, 90))
        old_raw, raw_id = raw_id, bench.draw_id()
        await bench.raw_entry(Table.R6, 8, 0, raw_id, raw_value, raw_mask)
        targets |= {(ROUTE, old_raw), (ROUTE, raw_id)}
        coverage.counter_moving("rewrite")
    remaining[0] = 0
    await bench.finish_traffic(remaining)
    await bench.read_all(targets, clear=True)

    # A parity error and an uncorrectable associated-data word on raw entries won every cycle
    repaired = []
    for row, inject in ((2, INJECT_PARITY), (4, INJECT_AD_UNCORRECTABLE)):
        value, mask = prefix_value(Table.R6, 0x300 + row, 0x20010DB8 << 96, 32), prefix_mask(Table.R6, 32)
        counter_id = bench.draw_id()
        await env.write(Reg.ERR_INJECT, inject)
        await bench.raw_entry(Table.R6, 8, row, counter_id, value, mask)
        repaired.append(bench.flow(route=(Table.R6, value, mask), profile=R6_A4_PROFILE))
        targets.add((ROUTE, counter_id))
    remaining = bench.run_flows(repaired, 1 << 20)
    bound = cfg.scrub_bound + 256
    await env.cycles(bound)
    while not env.model.scrub_settled():
        await env.check_read(Reg.PARITY_ERR_CNT, quiet=False)
        await env.cycles(64)
        bound -= 64
        if bound < -cfg.scrub_bound:
            env.error("the parity error was not repaired within two bank sweeps")
            break
    if env.model.scrub_settled():
        coverage.counter_moving("scrub_repair")
    await bench.read_all(targets)
    remaining[0] = 0
    await bench.finish_traffic(remaining)
    await bench.read_all(targets)
    await env.finish()


# TIES IN A SHIFTED CLASS

async def run_acl_tie(dut, seed, updates):
    """Overlapping rules of one class with one action, won every cycle while inserts above shift the class."""
    bench = await CounterBench.start(dut, seed)
    env = bench.env
    rng = bench.rng
    await bench.managed_rules(Table.A4, [0, 1])
    ids = rng.sample(range(1 << COUNTER_ID_BITS), 16 + updates)
    tie_ids, filler_ids = ids[:4], ids[4:]
    overlapping = [
        a4_rule((A4_PROTOCOL_BYTE, HOT_PROTOCOL, 0xFF)),
        a4_rule((A4_PROTOCOL_BYTE, HOT_PROTOCOL, 0xFF), (A4_SOURCE_BYTE, 0x0A, 0xFF)),
        a4_rule((A4_SOURCE_BYTE, 0x0A, 0xFF)),
        a4_rule((A4_SOURCE_BYTE, 0x0A, 0xF0), (A4_PROFILE_BYTE, ACL_ONLY_PROFILE, 0xFF)),
    ]
    for rule_id, (value, mask) in zip(tie_ids, overlapping):
        await bench.ok(acl_insert(bench.tag(), Table.A4, TIE_CLASS, rule_id, TIE_ACTION, value, mask))
    filler = []
    for rule_id in filler_ids[:12]:
        value, mask = a4_rule((A4_PROTOCOL_BYTE, COLD_PROTOCOL, 0xFF), (A4_DESTINATION_BYTE, rule_id & 0xFF, 0xFF))
        rule_class = rng.choice((24, 28, 31, 40))
        await bench.ok(acl_insert(bench.tag(), Table.A4, rule_class, rule_id, rng.getrandbits(24), value, mask))
        filler.append((rule_id, rule_class))

    hot = bench.flow(acl=(Table.A4,) + a4_rule((A4_PROFILE_BYTE, ACL_ONLY_PROFILE, 0xFF),
                                               (A4_PROTOCOL_BYTE, HOT_PROTOCOL, 0xFF),
                                               (A4_SOURCE_BYTE, 0x0A, 0xFF)), profile=ACL_ONLY_PROFILE)
    targets = {(ACL, rule_id) for rule_id in tie_ids}
    first = env.req_count
    remaining = bench.run_flows([hot], 1 << 20)
    reader = cocotb.start_soon(bench.random_commands(targets, remaining, gap=(20, 80), clear_share=0.5,
                                                     kind_share=0))
    spare = filler_ids[12:]
    capacity = 2 * env.config.entries_per_bank(Table.A4)
    for _ in range(updates):
        await env.cycles(rng.randint(20, 60))
        if filler and (rng.random() < 0.3 or len(tie_ids) + len(filler) >= capacity):
            rule_id, _ = filler.pop(rng.randrange(len(filler)))
            await bench.ok(acl_delete(bench.tag(), Table.A4, rule_id))
            spare.append(rule_id)
            continue
        rule_id = spare.pop(0)
        rule_class = rng.choice((2, 7, 12, 19))
        value, mask = a4_rule((A4_PROTOCOL_BYTE, COLD_PROTOCOL, 0xFF), (A4_DESTINATION_BYTE, rule_id & 0xFF, 0xFF))
        await bench.ok(acl_insert(bench.tag(), Table.A4, rule_class, rule_id, rng.getrandbits(24), value, mask))
        filler.append((rule_id, rule_class))
    remaining[0] = 0
    await reader
    await bench.finish_traffic(remaining)
    await bench.read_all(targets)

    counted = {record.result_tuser >> COUNTER_ID_BITS for record in env.lookups[first:]
               if record.result_tuser is not None}
    env.log.info("the hot flow counted into %d of the %d tied rules", len(counted & set(tie_ids)), len(tie_ids))
    if len(counted & set(tie_ids)) > 1:
        coverage.counter_moving("acl_shift_tie")
    await env.finish()


# RESET

async def run_reset(dut, seed):
    """A reset in mid-traffic zeroes every counter, and a read taken at the first register cycle returns zero."""
    bench = await CounterBench.start(dut, seed)
    env = bench.env
    rng = bench.rng
    route_ids, acl_ids = [0, bench.draw_id()], [0, bench.draw_id()]
    flows = await hot_tables(bench, route_ids, acl_ids)
    remaining = bench.run_flows(flows, 1 << 20)
    for _ in range(3):
        await env.cycles(rng.randint(50, 150))
        await env.read_counter(ROUTE, route_ids[0])

    # The reset meets a command in flight and a read with clear that is still busy
    env.send_command(bench.raw.write(Table.R4, 0, 5, 0, 0, 0))
    await env.cycles(rng.randint(1, 12))
    await env.write(Reg.CNT_CMD, READ_CLEAR)
    await env.cycles(rng.randint(0, 4))
    await env.reset(assert_delay_ns=rng.randrange(1, 2500) / 1000)
    coverage.counter_reset("mid_traffic")

    # CNT_SEL is 0 after reset, which selects route id 0, the id of the hot route
    op = await env.counter_command(ROUTE, 0, READ, select=False)
    env.log.info("first counter read after reset: W transfer %d cycles after E3", op.w_cycle - env.e3_cycle)
    coverage.counter_reset("first_access")
    await env.wait_init()
    for kind, ids in ((ROUTE, route_ids), (ACL, acl_ids)):
        for counter_id in ids:
            await env.read_counter(kind, counter_id)

    # Counting starts again from zero
    bench.raw = RawTables(env.config, rng, bench.profiles)
    await bench.write_setup()
    flows = await hot_tables(bench, route_ids, acl_ids)
    remaining = bench.run_flows(flows, 400)
    await bench.finish_traffic(remaining)
    for kind, ids in ((ROUTE, route_ids), (ACL, acl_ids)):
        for counter_id in ids:
            await env.read_counter(kind, counter_id)
    await env.finish()


# IDS THAT SHARE A COUNTER

async def run_alias(dut, seed, lookups):
    """Ids that differ only above the counter index share one counter of each kind."""
    bench = await CounterBench.start(dut, seed)
    env = bench.env
    rng = bench.rng
    step = env.config.num_counters
    if step >= 1 << COUNTER_ID_BITS:
        # The release build keeps a counter per id, so the pairs stay apart there
        step = 1 << (COUNTER_ID_BITS - 1)
    base = rng.randrange(step - 2)
    route_ids = [base, base + step]
    acl_ids = [base + 1, base + 1 + step]
    rule_ids = [base + 2, base + 2 + step]
    flows = await hot_tables(bench, route_ids, acl_ids)
    targets = {(ROUTE, counter_id) for counter_id in route_ids} | {(ACL, counter_id) for counter_id in acl_ids}

    # Managed rules need a third bank, which the layout build does not have
    if env.config.num_banks > 2:
        await bench.managed_rules(Table.A6, [2])
        protocol_shift = 4 * ROW_BITS - 16
        for index, rule_id in enumerate(rule_ids):
            value, mask = (index + 1) << protocol_shift, 0xFF << protocol_shift
            await bench.ok(acl_insert(bench.tag(), Table.A6, 5, rule_id, rng.getrandbits(24), value, mask))
            flows.append(bench.flow(acl=(Table.A6, value, mask), profile=A6_ONLY_PROFILE))
            targets.add((ACL, rule_id))
    if step == env.config.num_counters:
        env.log.info("ids %s share a counter in pairs", sorted(targets))
    remaining = bench.run_flows(flows, lookups)
    await bench.random_commands(targets, remaining, gap=(10, 60), clear_share=0.4, kind_share=0)
    await bench.finish_traffic(remaining)
    await bench.read_all(targets)
    await env.finish()


# TESTS

@cocotb.test(timeout_time=4000, timeout_unit="us")
async def counters_random(dut):
    """Both kinds at a lookup per cycle: managed and raw entries with drawn ids, updates and random reads."""
    await run_random(dut, seed=0xC001, lookups=3000)


@cocotb.test(timeout_time=4000, timeout_unit="us")
async def counters_hot_flow(dut):
    """One flow won every cycle, then two flows in turn."""
    await run_hot_flow(dut, seed=0xC002, lookups=1500)


@cocotb.test(timeout_time=8000, timeout_unit="us")
async def counters_clear_sweep(dut):
    """Reads with clear and clears of a kind swept over 16 issue cycles against one flow."""
    await run_clear_sweep(dut, seed=0xC003)


@cocotb.test(timeout_time=4000, timeout_unit="us")
async def counters_after_completion(dut):
    """Reads with clear in the cycle after delete and rewrite completions."""
    await run_after_completion(dut, seed=0xC004)


@cocotb.test(timeout_time=20000, timeout_unit="us")
async def counters_moves(dut):
    """Counting through moves, slides, repairs and rewrites."""
    await run_moves(dut, seed=0xC005, updates=16)


@cocotb.test(timeout_time=4000, timeout_unit="us")
async def counters_acl_tie(dut):
    """Tied ACL rules of one class while inserts shift the class."""
    await run_acl_tie(dut, seed=0xC006, updates=20)


@cocotb.test(timeout_time=4000, timeout_unit="us")
async def counters_reset(dut):
    """Reset in mid-traffic and a counter read at the first register cycle."""
    await run_reset(dut, seed=0xC007)


@cocotb.test(timeout_time=4000, timeout_unit="us")
async def counters_alias(dut):
    """Ids that share a counter in the compact build."""
    await run_alias(dut, seed=0xC008, lookups=1200)
