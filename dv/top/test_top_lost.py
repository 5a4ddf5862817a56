import itertools

import cocotb

from tcam_env import TcamEnv, build_config
from refresh_monitor import REPAIR_BOUND, RefreshMonitor
from test_top_refresh import ACL_PROFILE, BOTH_PROFILE, EMPTY_PROFILE, ROUTE_PROFILE, RefreshBench
from test_top_refresh import R4_BANK as R4_RAW_BANK
from solgen import HeaderBuilder, prefix_mask, prefix_value, standard_profiles, standard_ranges
from solmodel import (
    REFRESH_SEEN,
    ROWS_PER_ENTRY,
    Reg,
    Status,
    Table,
    acl_delete,
    acl_insert,
    bank_move,
    make_key,
    route_delete,
    route_insert,
    slot_write,
    table_mode,
)
from solmodel.commands import Command
from solmodel.scrub import REPAIR_MARGIN
from solmodel.spec import ROW_BITS

AD_DOUBLE = 0x2
SHADOW_DOUBLE = 0x8
PARITY = 0x10
LOST = AD_DOUBLE | SHADOW_DOUBLE
NO_SWEEP = 0x0
BANK_ONLY = 0x1
SHADOW_ONLY = 0x2
BOTH_SWEEPS = 0x3
ALL_CAUSES = 0x3F
SETTLE = 3 * REFRESH_SEEN  # lookups this long after a take read only the word it wrote
ROUTE_ERROR = 1 << 62
ACL_ERROR = 1 << 63

ERROR_REGISTERS = (
    Reg.REFRESH_DROP_CNT,
    Reg.SHADOW_ERR_CNT,
    Reg.SHADOW_ERR_SLOT,
    Reg.AD_CORR_CNT,
    Reg.AD_UNCORR_CNT,
    Reg.AD_ERR_SLOT,
    Reg.IRQ_STATUS,
)


def next_hop_of(result):
    return result >> 16 & 0xFFFFF


def action_of(result):
    return result >> 36 & 0xFFFFFF


async def run_stream(env, requests, bound=None):
    """One request a cycle from a finite list, then wait until every result is checked."""
    source = iter(requests)
    env.start_traffic(lambda: next(source, None))
    await env.quiet(bound=bound or 40 * len(requests) + 2000)


# FOUR LOST ENTRIES BESIDE A REPAIRABLE ONE

async def plant_five(bench):
    """Routes 0 and 1 and ACL entries 0 and 1 lost, route 2 with an associated-data error and a good shadow word."""
    for index in (0, 1):
        await bench.write(Table.R4, index, LOST)
        await bench.write(Table.A4, index, LOST)
    await bench.write(Table.R4, 2, AD_DOUBLE)


def shuffled_turns(bench, targets, rounds):
    """Blocks of four lookups, the repairable entry at a random place in each and three lost entries around it."""
    rng = bench.rng
    lost, repairable = targets[:-1], targets[-1]
    for _ in range(rounds):
        block = rng.sample(lost, 3)
        block.insert(rng.randrange(4), repairable)
        yield from block


async def run_lost_beside_repairable(dut, seed, rounds):
    """A lookup every cycle winning four lost entries and a repairable one, in turn in three orders, shuffled,
    and a route and an ACL entry at once.

    Each pass writes the five entries again, which removes the marks, so the
    four finds of the next pass count again. Every pass wins the repairable
    entry within every eight lookups, as the refresh bound asks.
    """
    bench = await RefreshBench.start(dut, seed)
    env = bench.env
    monitor = bench.monitor
    monitor.repair_bound = REPAIR_BOUND
    for index in range(3, 6):
        await bench.write(Table.R4, index)
    targets = [(ROUTE_PROFILE, 0, None), (ROUTE_PROFILE, 1, None), (ACL_PROFILE, None, 0),
               (ACL_PROFILE, None, 1), (ROUTE_PROFILE, 2, None)]
    # Two requests in one lookup fill the queue, so drops meet the windows of the lost entries
    paired = [(BOTH_PROFILE, route, acl) for route, acl in ((0, 0), (1, 1), (2, 0), (0, 1), (1, 0), (2, 1))]
    orders = (targets, targets[-1:] + targets[:-1], targets[:2] + targets[-1:] + targets[2:4], None, paired)
    for order in orders:
        await plant_five(bench)
        if order is None:
            turns = list(shuffled_turns(bench, targets, 5 * rounds // 4))
        else:
            turns = list(itertools.islice(itertools.cycle(order), 5 * rounds))
        await run_stream(env, [bench.request(*target) for target in turns])
        await monitor.drain()
        env.log.info("after %s turns: %d values of REFRESH_DROP_CNT left open before the read",
                     "shuffled" if order is None else "fixed", len(env.model.refresh_drop_extra))
        await bench.check(ERROR_REGISTERS)

        # Past the windows the poisoned words request nothing and count nothing
        await env.write(Reg.AD_UNCORR_CNT, 0)
        await env.write(Reg.REFRESH_DROP_CNT, 0)
        await env.write(Reg.IRQ_STATUS, ALL_CAUSES)
        taken = monitor.taken
        await run_stream(env, [bench.request(*target) for target in turns])
        await monitor.drain()
        await bench.check(ERROR_REGISTERS)
        if monitor.taken != taken:
            env.error(f"{monitor.taken - taken} refreshes taken for lookups of poisoned and repaired words")
    monitor.report()
    monitor.require(("poisoned_word", "window_repaired"))
    await env.finish()


# EVERY FINDER MEETS ONE LOST ENTRY

def finder_request(bench, rng):
    kind = rng.random()
    if kind < 0.4:
        return bench.request(ROUTE_PROFILE, route=0)
    if kind < 0.8:
        return bench.request(ROUTE_PROFILE, route=rng.choice([1, 2]))
    return bench.request(rng.choice([EMPTY_PROFILE, ACL_PROFILE]))


async def scrub_wait(bench, cycles, addresses):
    """Let the sweeps run under traffic, reading the scrub registers now and then."""
    env = bench.env
    step = max(64, cycles // 6)
    for _ in range(cycles // step):
        await env.cycles(step)
        for addr in addresses:
            await env.check_read(addr, quiet=False)


async def run_every_finder(dut, seed):
    """One lost entry met by lookups, by passes of the shadow sweep and by the parity sweep, counted once."""
    bench = await RefreshBench.start(dut, seed)
    env = bench.env
    monitor = bench.monitor
    rng = bench.rng
    bound = env.config.scrub_bound + REPAIR_MARGIN
    await env.write(Reg.SCRUB_CTRL, NO_SWEEP)
    for index in (1, 2):
        await bench.write(Table.R4, index)
    await bench.write(Table.R4, 0, LOST | PARITY)

    # Lookups find it first, through its refresh
    await run_stream(env, [finder_request(bench, rng) for _ in range(400)])
    await monitor.drain()
    await bench.check(ERROR_REGISTERS + (Reg.PARITY_ERR_CNT,))
    await env.write(Reg.IRQ_STATUS, ALL_CAUSES)
    await env.write(Reg.AD_UNCORR_CNT, 0)

    # Several passes of the shadow sweep meet the marked row
    env.start_traffic(lambda: finder_request(bench, rng))
    await env.write(Reg.SCRUB_CTRL, SHADOW_ONLY)
    await scrub_wait(bench, 3 * bound, (Reg.SHADOW_ERR_CNT, Reg.SHADOW_ERR_SLOT))

    # The parity sweep finds the row on every pass, and its refreshes only poison the word again
    await env.write(Reg.SCRUB_CTRL, BOTH_SWEEPS)
    await scrub_wait(bench, 4 * bound, (Reg.PARITY_ERR_CNT, Reg.SHADOW_ERR_CNT))
    await env.check_read(Reg.PARITY_ERR_SLOT, quiet=False)
    env.stop_traffic()
    await env.quiet()
    await monitor.drain()
    await bench.check(ERROR_REGISTERS + (Reg.PARITY_ERR_CNT, Reg.PARITY_ERR_SLOT))
    repeats = [event for event in env.model.scrub_events if event.repeats]
    if not repeats:
        env.error("the parity error of the lost entry was never seen found by the bank sweep")

    # A write of good data ends the loss, and the sweeps find nothing more
    await env.write(Reg.SCRUB_CTRL, NO_SWEEP)
    await env.cycles(REPAIR_MARGIN)
    await env.check_read(Reg.PARITY_ERR_CNT)
    await bench.write(Table.R4, 0)
    await env.write(Reg.IRQ_STATUS, ALL_CAUSES)
    await env.write(Reg.SCRUB_CTRL, BOTH_SWEEPS)
    await run_stream(env, [finder_request(bench, rng) for _ in range(300)])
    await env.cycles(2 * bound)
    await bench.check(ERROR_REGISTERS + (Reg.PARITY_ERR_CNT,))
    monitor.report()
    await env.finish()


# MANAGED TABLES WITH LOST ENTRIES

R4_BANK = 2
A4_BANK = 3
A6_BANK = 4
BOTH = 0
ROUTE_ONLY = 2
A4_ONLY = 3
NONE = 6
A6_ONLY = 7
VRF = 1
PARENT = (0x0A000000, 8)
CHILD = (0x0A0B0000, 16)
LOST_ID = 0x101
LOST_CLASS = 5
SHIFT_ID = 0x102
SHIFT_CLASS = 2  # above the lost rule's class, so its insert moves the lost rule
KEY_BYTE = 6


def byte_rule(table, value):
    shift = ROWS_PER_ENTRY[table] * ROW_BITS - 8 - 8 * KEY_BYTE
    return value << shift, 0xFF << shift


class ManagedBench:
    """Managed R4 and A4 tables and a raw A6 table, one entry of each made lost, and a lookup every cycle."""

    def __init__(self, env, profiles, ranges):
        self.env = env
        self.rng = env.rng
        self.profiles = profiles
        self.ranges = ranges
        self.builder = HeaderBuilder(env.rng)
        self.routes = env.watch_routes()
        self.monitor = None
        self.tag = 0
        self.headers = {}
        self.hops = {PARENT: 0x10008, CHILD: 0x10016}
        self.actions = {LOST_ID: 0x0A0005, SHIFT_ID: 0x0A0002}
        self.a6_data = 0x6A0000
        self.slots = {}

    @classmethod
    async def start(cls, dut, seed):
        env = TcamEnv(dut, seed=seed, config=build_config(dut))
        await env.reset()
        await env.wait_init()
        profiles = standard_profiles()
        ranges = standard_ranges()
        for number in (BOTH, ROUTE_ONLY, A4_ONLY, NONE, A6_ONLY):
            await env.write_profile(number, profiles[number])
        for index, port_range in enumerate(ranges):
            await env.write(Reg.RANGE + 4 * index, port_range.to_word())
        bench = cls(env, profiles, ranges)

        # The shadow sweep would find the wide entries' words at a time of its own
        await env.write(Reg.SCRUB_CTRL, BANK_ONLY)
        await env.write(Reg.IRQ_ENABLE, ALL_CAUSES)
        for table, bank in ((Table.R4, R4_BANK), (Table.A4, A4_BANK)):
            await bench.expect(table_mode(bench.next_tag(), table, True), Status.OK)
            await bench.expect(bank_move(bench.next_tag(), bank, table, 0), Status.OK)
        await bench.expect(bank_move(bench.next_tag(), A6_BANK, Table.A6, 0), Status.OK)
        await env.quiet()
        bench.monitor = RefreshMonitor(env)
        env.refresh = bench.monitor
        bench.build_headers()
        return bench

    def next_tag(self):
        self.tag = (self.tag + 1) & 0xFFFF
        return self.tag

    # COMMANDS

    async def expect(self, beats, status, detail=None, moves=None):
        """Run one command and check the status it is aimed at; the model checks every field."""
        env = self.env
        record = await env.command(beats)
        seen = record.seen
        if seen.status != status or (detail is not None and seen.detail not in detail) or (
                moves is not None and seen.moves != moves):
            env.error(f"command {Command(beats).opcode:#x} tag 0x{seen.tag:04x}: {seen.describe()}, aimed at "
                      f"{status.name}" + (f" detail in {list(detail)}" if detail is not None else "")
                      + (f" moves {moves}" if moves is not None else ""))
        return record

    def route(self, key, hop=None):
        address, length = key
        return route_insert(self.next_tag(), Table.R4, length, VRF, address, self.hops[key] if hop is None else hop)

    def rule(self, rule_id, rule_class, action=None):
        value, mask = byte_rule(Table.A4, 0x40 + rule_id % 0x40)
        action = self.actions[rule_id] if action is None else action
        return acl_insert(self.next_tag(), Table.A4, rule_class, rule_id, action, value, mask)

    def a6_write(self, data=None, valid=True):
        value, mask = byte_rule(Table.A6, 0x77)
        return slot_write(self.next_tag(), Table.A6, A6_BANK, 0, value, mask, self.a6_data if data is None else data,
                          valid=valid)

    async def arm(self, inject, slot):
        env = self.env
        await env.wait_until(env.commands_idle, 20000, "end of the commands before an armed write")
        await env.write(Reg.ERR_INJECT, inject)
        env.model.planted_slot = slot

    # SLOTS SEEN ON THE BANK WRITES

    def route_slot(self, key):
        self.routes.flush()
        wanted = make_key(Table.R4, VRF, *key)
        for position, held in self.routes.positions[Table.R4].items():
            if held == wanted:
                return self.routes.slot_of(Table.R4, position)
        self.env.error(f"no bank write placed the route {key}")
        return None

    def rule_slot(self, rule_id):
        self.routes.flush()
        value, mask = byte_rule(Table.A4, 0x40 + rule_id % 0x40)
        for position, rows in self.routes.positions[Table.A4].items():
            held_value = held_mask = 0
            for _, x, y in rows:
                held_value = held_value << ROW_BITS | x
                held_mask = held_mask << ROW_BITS | x | y
            if held_value == value and held_mask == mask:
                return self.routes.slot_of(Table.A4, position)
        self.env.error(f"no bank write placed rule 0x{rule_id:03x}")
        return None

    # LOOKUPS

    def build_headers(self):
        builder = self.builder
        route_value = prefix_value(Table.R4, VRF, 0x0A0B0C0D, 32)
        rule_value, rule_mask = byte_rule(Table.A4, 0x40 + LOST_ID % 0x40)
        both = builder.route_header(self.profiles[BOTH], Table.R4, route_value, prefix_mask(Table.R4, 32))
        self.headers["both"] = builder.acl_header(self.profiles[BOTH], self.ranges, Table.A4, rule_value, rule_mask,
                                                  base=both)
        parent = prefix_value(Table.R4, VRF, 0x0A200000, 32)
        self.headers["parent"] = builder.route_header(self.profiles[ROUTE_ONLY], Table.R4, parent,
                                                      prefix_mask(Table.R4, 32))
        a6_value, a6_mask = byte_rule(Table.A6, 0x77)
        self.headers["a6"] = builder.acl_header(self.profiles[A6_ONLY], self.ranges, Table.A6, a6_value, a6_mask)
        self.numbers = {"both": BOTH, "parent": ROUTE_ONLY, "a6": A6_ONLY}

    def request(self):
        kind = self.rng.choice(["both", "both", "parent", "a6", "a6", "none"])
        tuser = self.rng.getrandbits(16) << 4
        if kind == "none":
            return self.builder.random_header(), NONE | tuser
        return self.headers[kind], self.numbers[kind] | tuser

    def traffic(self):
        self.env.start_traffic(self.request)

    async def pause(self):
        self.env.stop_traffic()
        await self.env.quiet()
        await self.monitor.drain()

    async def check(self, addresses):
        for addr in addresses:
            await self.env.check_read(addr)
        await self.env.check_irq()

    # LOST ENTRIES

    async def make_lost(self):
        """Write the route, the rule and the A6 entry clean, then again with both faults armed where they sit.

        Lookups then find each fault and their refreshes poison the words.
        """
        env = self.env
        await self.expect(self.route(PARENT), Status.OK, moves=0)
        await self.expect(self.rule(LOST_ID, LOST_CLASS), Status.OK, moves=0)
        await self.expect(self.a6_write(), Status.OK)
        self.slots = {"route": self.route_slot(PARENT), "rule": self.rule_slot(LOST_ID), "a6": (A6_BANK, 0)}
        env.log.info("route at %s, rule at %s", self.slots["route"], self.slots["rule"])
        await self.arm(LOST, self.slots["route"])
        await self.expect(self.route(PARENT), Status.OK, moves=0)
        await self.arm(LOST, self.slots["rule"])
        await self.expect(self.rule(LOST_ID, LOST_CLASS), Status.OK, moves=0)
        await self.arm(LOST, None)
        await self.expect(self.a6_write(), Status.OK)
        await self.check((Reg.ERR_INJECT,))
        self.traffic()
        await env.cycles(400)
        await self.pause()
        await self.check(ERROR_REGISTERS)
        found = sum(1 for entry in self.lost_entries() if entry.lost and entry.poisoned)
        if found != 3:
            env.error(f"{found} of the three entries were found lost and poisoned by their refreshes")
        await env.write(Reg.IRQ_STATUS, ALL_CAUSES)

    def lost_entries(self):
        model = self.env.model
        return [model.entry_for_slot(*slot) for slot in self.slots.values()
                if slot is not None and model.entry_for_slot(*slot) is not None]

    def straddle(self, record, header, flag, field, value):
        """Lookups of one header read the lost word below the commit and the new word from it on."""
        env = self.env
        commit = record.seen.commit_seq
        before = [r for r in env.lookups[:commit] if r.header == header and r.result is not None]
        after = [r for r in env.lookups[commit:] if r.header == header and r.result is not None]
        if not before or not after:
            env.error(f"no lookup of the entry on both sides of commit {commit}, so the case was not reached")
            return
        last, first = before[-1].result, after[0].result
        if not last & flag or first & flag or field(first) != value:
            env.error(f"around commit {commit}: result 0x{last:016x} of lookup {before[-1].seq} and "
                      f"0x{first:016x} of lookup {after[0].seq}, expected the error flag and then 0x{value:x}")
        env.log.info("commit %d: lookup %d read the lost word, lookup %d the rewritten one",
                     commit, before[-1].seq, after[0].seq)


async def run_rewrites(dut, seed):
    """A route rewrite, an ACL replace and a SLOT_WRITE end the loss of their entries under a lookup every cycle."""
    bench = await ManagedBench.start(dut, seed)
    env = bench.env
    await bench.make_lost()
    bench.traffic()

    # Route rewrite of the present key
    new_hop = 0x2AAAA
    record = await bench.expect(bench.route(PARENT, new_hop), Status.OK, moves=0)
    await env.cycles(40)
    parent_record = record

    # ACL replace with the same id and class
    new_action = 0x0A0A0A
    record = await bench.expect(bench.rule(LOST_ID, LOST_CLASS, new_action), Status.OK, moves=0)
    await env.cycles(40)
    rule_record = record

    # SLOT_WRITE of the raw entry, with an associated-data error that its good shadow word repairs. The
    # lookups wait for the completion, because a take of the entry's refresh before it is not modelled.
    outcomes = dict(bench.monitor.outcomes)
    await bench.pause()
    await bench.arm(AD_DOUBLE, None)
    await bench.expect(bench.a6_write(0x6A0001), Status.OK)
    bench.traffic()
    await env.cycles(200)
    await bench.pause()
    bench.straddle(parent_record, bench.headers["parent"], ROUTE_ERROR, next_hop_of, new_hop)
    bench.straddle(rule_record, bench.headers["both"], ACL_ERROR, action_of, new_action)
    if bench.monitor.outcomes["repaired"] == outcomes["repaired"] or \
            bench.monitor.outcomes["poisoned"] != outcomes["poisoned"]:
        env.error(f"refreshes after the SLOT_WRITE: {bench.monitor.outcomes}, before it {outcomes}; "
                  "expected a repair from the rewritten shadow word and no poisoning")
    await bench.check(ERROR_REGISTERS + (Reg.CMD_ERR_CNT,))

    # Moves of the rewritten entries read good shadow words
    bench.traffic()
    record = await bench.expect(bench.route(CHILD), Status.OK)
    if not record.seen.moves:
        env.error("the insert of the child route moved nothing, so the rewritten route was not moved")
    await bench.expect(bench.rule(SHIFT_ID, SHIFT_CLASS), Status.OK, moves=1)
    await env.cycles(100)
    await bench.pause()
    await bench.check(ERROR_REGISTERS + (Reg.CMD_ERR_CNT,))
    bench.monitor.report()
    await env.finish()


async def run_chain_meets_lost(dut, seed):
    """Inserts whose moves meet a lost entry fail with no move and no new count; deletes end the loss."""
    bench = await ManagedBench.start(dut, seed)
    env = bench.env
    await bench.make_lost()
    slots = bench.slots
    route_detail = [slots["route"][0] << 8 | slots["route"][1]]
    rule_detail = [slots["rule"][0] << 8 | slots["rule"][1] + offset for offset in range(ROWS_PER_ENTRY[Table.A4])]
    bench.traffic()

    # The child goes ahead of the lost parent, and the class 2 rule ahead of the lost class 5 rule
    await bench.expect(bench.route(CHILD), Status.SHADOW_ERROR, detail=route_detail, moves=0)
    await bench.expect(bench.rule(SHIFT_ID, SHIFT_CLASS), Status.SHADOW_ERROR, detail=rule_detail, moves=0)
    await env.cycles(100)
    await bench.pause()
    await bench.check(ERROR_REGISTERS + (Reg.CMD_ERR_CNT, Reg.UPDATE_CNT, Reg.UPDATE_CNT + 16 * Table.A4))
    still = sum(1 for entry in bench.lost_entries() if entry.poisoned)
    if still != 3:
        env.error(f"{still} of the three entries are still poisoned after the failed moves, expected 3")

    # Deletes never read the lost shadow words, and the places take new entries
    bench.traffic()
    await bench.expect(route_delete(bench.next_tag(), Table.R4, PARENT[1], VRF, PARENT[0]), Status.OK)
    await bench.expect(acl_delete(bench.next_tag(), Table.A4, LOST_ID), Status.OK, moves=0)
    await bench.expect(bench.a6_write(valid=False), Status.OK)
    await env.cycles(60)
    await bench.expect(bench.route(PARENT, 0x3CCCC), Status.OK, moves=0)
    await bench.expect(bench.rule(LOST_ID, LOST_CLASS, 0x0B0B0B), Status.OK, moves=0)
    await bench.expect(bench.a6_write(0x6A0002), Status.OK)
    placed = {"route": bench.route_slot(PARENT), "rule": bench.rule_slot(LOST_ID)}
    for name, slot in placed.items():
        where = "the place of the lost one" if slot == slots[name] else f"not the place of the lost one {slots[name]}"
        env.log.info("the %s inserted again sits at %s, %s", name, slot, where)
    await bench.expect(bench.route(CHILD), Status.OK)
    await bench.expect(bench.rule(SHIFT_ID, SHIFT_CLASS), Status.OK, moves=1)
    await env.cycles(100)
    await bench.pause()
    await bench.check(ERROR_REGISTERS + (Reg.CMD_ERR_CNT, Reg.UPDATE_CNT, Reg.UPDATE_CNT + 16 * Table.A4))
    bench.monitor.report()
    await env.finish()


# ARMED INJECTION AT A REFRESH

def spaced(bench, target, other, count, gap):
    """count lookups of target, each followed by gap lookups of the others."""
    rng = bench.rng
    requests = []
    for _ in range(count):
        requests.append(bench.request(ROUTE_PROFILE, route=target))
        requests += [bench.request(ROUTE_PROFILE, route=rng.choice(other)) for _ in range(gap)]
    return requests


async def run_armed_refresh(dut, seed):
    """A poisoning refresh takes an armed ERR_INJECT[1:0] only, and a repairing one plants every armed field."""
    bench = await RefreshBench.start(dut, seed)
    env = bench.env
    monitor = bench.monitor
    gap = SETTLE
    for index in (3, 4):
        await bench.write(Table.R4, index)
    others = [3, 4]

    # A lost entry whose poisoning refresh finds all three fields armed
    await bench.write(Table.R4, 0, LOST)
    await bench.look(gap, ROUTE_PROFILE, route=3)
    await env.write(Reg.ERR_INJECT, AD_DOUBLE | SHADOW_DOUBLE | PARITY)
    await bench.check((Reg.ERR_INJECT,))
    await run_stream(env, spaced(bench, 0, others, 1, gap))
    await monitor.drain()
    await bench.check((Reg.ERR_INJECT,) + ERROR_REGISTERS)

    # The poisoned word carries the planted double error, so the next lookups count and request once more
    await run_stream(env, spaced(bench, 0, others, 4, gap))
    await monitor.drain()
    await bench.check((Reg.ERR_INJECT,) + ERROR_REGISTERS)
    if monitor.outcomes["counted"] != 1 or monitor.outcomes["poisoned"] < 2:
        env.error(f"refreshes of the lost entry: {monitor.outcomes}, expected two poisonings and one count")

    # The next write takes the shadow and parity fields, and the bank sweep then finds its entry lost
    value, mask = bench.route_entry(5)
    await env.command(bench.tables.write(Table.R4, R4_RAW_BANK, 5, value, mask, 0x5A0005))
    await bench.check((Reg.ERR_INJECT,))
    bound = env.config.scrub_bound + REPAIR_MARGIN
    env.start_traffic(lambda: bench.request(ROUTE_PROFILE, route=bench.rng.choice([0] + others)))
    start = env.cycle
    while not any(event.done for event in env.model.scrub_events if event.bank == 0 and event.row == 5):
        if env.cycle - start > 2 * bound:
            env.error("the parity error planted by the armed write was not found")
            break
        await env.check_read(Reg.PARITY_ERR_CNT, quiet=False)
        await env.cycles(64)
    await env.cycles(SETTLE)
    env.stop_traffic()
    await env.quiet()
    await monitor.drain()
    await run_stream(env, spaced(bench, 5, others, 4, gap))
    await monitor.drain()
    await bench.check(ERROR_REGISTERS + (Reg.PARITY_ERR_SLOT,))
    await bench.write(Table.R4, 5)

    # A parity repair of row 5 that the sweep began before the rewrite can still run and take an
    # armed field, so the next arming waits for the sweep to pass the row
    await env.cycles(bound)

    # A repairable entry whose refresh plants the armed error again
    await bench.write(Table.R4, 1, AD_DOUBLE)
    await env.write(Reg.ERR_INJECT, AD_DOUBLE)
    await bench.check((Reg.ERR_INJECT,))
    repaired = monitor.outcomes["repaired"]
    await run_stream(env, spaced(bench, 1, others, 4, gap))
    await monitor.drain()
    await bench.check((Reg.ERR_INJECT,) + ERROR_REGISTERS)
    if monitor.outcomes["repaired"] - repaired != 2:
        env.error(f"{monitor.outcomes['repaired'] - repaired} repairs of the entry, expected two: "
                  "one planting the armed error again and one clean")
    monitor.report()
    await env.finish()


# TESTS

@cocotb.test(timeout_time=1500, timeout_unit="us")
async def lost_beside_repairable(dut):
    await run_lost_beside_repairable(dut, seed=1101, rounds=100)


@cocotb.test(timeout_time=1500, timeout_unit="us")
async def lost_every_finder(dut):
    await run_every_finder(dut, seed=1102)


@cocotb.test(timeout_time=1000, timeout_unit="us")
async def lost_rewrites(dut):
    await run_rewrites(dut, seed=1103)


@cocotb.test(timeout_time=1000, timeout_unit="us")
async def lost_chain_moves(dut):
    await run_chain_meets_lost(dut, seed=1104)


@cocotb.test(timeout_time=1000, timeout_unit="us")
async def lost_armed_refresh(dut):
    await run_armed_refresh(dut, seed=1105)
