from collections import Counter
from dataclasses import dataclass

import cocotb

from tcam_env import TcamEnv
from test_top_bankmove_errors import (
    FROZEN,
    INJECT_SHADOW_CORRECTABLE,
    INJECT_SHADOW_UNCORRECTABLE,
    Bench,
    slot_id,
)
from solgen import AclRules, RawTables, RouteTable, standard_profiles, standard_ranges
from solmodel import ADDRESS_BITS, Reg, Status, Table, bank_move, table_mode
from solmodel.spec import DEST_NONE, ROWS_PER_ENTRY

READERS = 2  # reads kept waiting at the port, so that AR is offered in every cycle
SETTLE = 24
UPPER_CLASS = 10
LOWER_CLASS = 50
ROUTE_VRFS = (1, 2, 3, 0x7FF)
ROUTE_LENGTHS = (8, 16, 20, 24, 28, 32)
ROUTE_FILL = 0.9
ROUTE_LOW = 0.8
ROUTE_UPDATES = 200
NEW_FAMILY_SHARE = 0.3

# A delete can leave its hole open for a single cycle before the first move
# fills it, while each register is read only every eighth cycle. Each command
# therefore starts at a random point of the read rotation.
PHASES = 8


def valid_count(bank):
    return Reg.VALID_COUNT + 4 * bank


def register_label(addr):
    if Reg.VALID_COUNT <= addr < Reg.VALID_COUNT + 0x40:
        return f"VALID_COUNT[{(addr - Reg.VALID_COUNT) // 4}]"
    if Reg.BANK_MAP <= addr < Reg.BANK_MAP + 0x10:
        return f"BANK_MAP[{(addr - Reg.BANK_MAP) // 4}]"
    return Reg(addr).name


class StateReader:
    """Reads of a few state registers, back to back in turn, while one command runs."""

    def __init__(self, env, addresses):
        self.env = env
        self.addresses = list(addresses)
        self.turn = 0
        self.running = False
        self.tasks = []
        self.first = 0

    def start(self):
        self.first = len(self.env.reads)
        self.running = True
        self.tasks = [cocotb.start_soon(self._loop()) for _ in range(READERS)]

    async def _loop(self):
        while self.running:
            addr = self.addresses[self.turn % len(self.addresses)]
            self.turn += 1
            await self.env.axil.read(addr, 4)

    async def stop(self):
        self.running = False
        for task in self.tasks:
            await task
        await self.env.cycles(2)
        return [read for read in self.env.reads[self.first:] if read.addr in self.addresses]


async def idle_values(env, addresses):
    values = {}
    for addr in addresses:
        value, resp = await env.read(addr)
        if resp != 0:
            env.error(f"idle read of {register_label(addr)} gave response {resp}")
        values[addr] = value
    return values


def check_reads(env, record, reads, before, after, what):
    """Every read gives the state before or after the command, never back once it has given the after state."""
    start, end = record.accept_cycle, record.cpl_cycle
    inside = 0
    wrong = {}
    went_back = None
    after_seen = None
    for read in reads:
        old, new = before[read.addr], after[read.addr]
        label = register_label(read.addr)
        if read.resp != 0:
            env.error(f"{what}: read of {label} in cycle {read.r_cycle} gave response {read.resp}")
            continue
        if read.r_cycle <= start:
            allowed = {old}
        elif read.ar_cycle > end:
            allowed = {new}
        else:
            allowed = {old, new}
            inside += 1
        if read.data not in allowed:
            wrong.setdefault(read.addr, []).append(read)
        elif old != new and read.data == old and after_seen is not None and went_back is None:
            went_back = (read, after_seen)
        if old != new and read.data == new and after_seen is None:
            after_seen = read
    if not inside:
        env.error(f"{what}: no register read fell between the last beat (cycle {start}) and the "
                  f"completion (cycle {end}), so nothing was checked")
    for addr, bad in wrong.items():
        label = register_label(addr)
        shown = ", ".join(f"0x{read.data:x}" for read in bad[:12])
        env.error(f"{what}: {label} read 0x{before[addr]:x} before and 0x{after[addr]:x} after the command, "
                  f"but {len(bad)} reads from cycle {bad[0].r_cycle} gave {shown} (last beat in cycle {start}, "
                  f"completion in cycle {end})")
    if went_back is not None:
        read, earlier = went_back
        env.error(f"{what}: {register_label(read.addr)} read 0x{read.data:x}, the state before the command, in "
                  f"cycle {read.r_cycle}, after {register_label(earlier.addr)} had read 0x{earlier.data:x}, the "
                  f"state after it, in cycle {earlier.r_cycle}")
    return inside


def trace(reads, addr):
    """Values of one register as read, with each run of equal values shown once."""
    values = []
    for read in reads:
        if read.addr == addr and (not values or values[-1] != read.data):
            values.append(read.data)
    return ", ".join(str(value) for value in values)


async def watched(env, beats, addresses, what, expected_after=None, phase=0):
    """Run one command with its state registers read back to back from before its last beat to after its completion."""
    before = await idle_values(env, addresses)
    reader = StateReader(env, addresses)
    reader.start()
    await env.cycles(4 + phase)
    record = env.send_command(beats)
    await env.wait_command(record)
    await env.cycles(SETTLE)
    reads = await reader.stop()
    after = await idle_values(env, addresses)
    if expected_after is not None:
        for addr, value in expected_after.items():
            if after[addr] != value:
                env.error(f"{what}: {register_label(addr)} read 0x{after[addr]:x} after the command, "
                          f"expected 0x{value:x}")
    inside = check_reads(env, record, reads, before, after, what)
    return record, reads, before, after, inside


async def standard_env(dut, seed, environment=TcamEnv):
    env = environment(dut, seed=seed)
    await env.reset()
    await env.wait_init()
    profiles = standard_profiles()
    ranges = standard_ranges()
    for number, profile in profiles.items():
        await env.write_profile(number, profile)
    for index, port_range in enumerate(ranges):
        await env.write(Reg.RANGE + 4 * index, port_range.to_word())
    env.watch_routes()
    return env, profiles, ranges


async def expect_ok(env, beats, what):
    record = await env.command(beats)
    if record.seen.status != Status.OK:
        env.error(f"{what}: {record.seen.describe()}")
    return record


@cocotb.test(timeout_time=3000, timeout_unit="us")
async def bank_move_slide_reads(dut):
    """A bank joins A4 in front of a pool in the middle of bank 0; VALID_COUNT and BANK_MAP read during the slides."""
    env, profiles, ranges = await standard_env(dut, 131)
    per_bank = env.config.entries_per_bank(Table.A4)
    width = ROWS_PER_ENTRY[Table.A4]
    rules = AclRules(env.config, env.rng, profiles, ranges, classes=[UPPER_CLASS, LOWER_CLASS])
    rules.banks[Table.A4] = 1
    await expect_ok(env, table_mode(1, Table.A4, True), "TABLE_MODE managed on A4")
    await expect_ok(env, bank_move(2, 0, Table.A4, 0), "BANK_MOVE of bank 0 to A4")

    # Two free entries in the middle of bank 0
    env.start_traffic(lambda: rules.lookup(Table.A4))
    count = per_bank - 2
    for rule_id in range(count):
        rule_class = UPPER_CLASS if rule_id % 2 else LOWER_CLASS
        await expect_ok(env, rules.insert(Table.A4, rule_class, rule_id), f"ACL_INSERT of rule {rule_id}")

    # Bank 1 takes rank 0 and the upper half of bank 0 slides into it
    slides = count // 2
    addresses = [valid_count(0), valid_count(1), Reg.BANK_MAP]
    after = {
        valid_count(0): (count - slides) * width,
        valid_count(1): slides * width,
        Reg.BANK_MAP: 0xC0 << 8 | 0xC1,
    }
    record, reads, before, _, inside = await watched(env, bank_move(3, 1, Table.A4, 0), addresses,
                                                     "BANK_MOVE of bank 1 to A4 rank 0", after)
    stated = {valid_count(0): count * width, valid_count(1): 0, Reg.BANK_MAP: 0xC0}
    for addr, value in stated.items():
        if before[addr] != value:
            env.error(f"{register_label(addr)} read 0x{before[addr]:x} before the BANK_MOVE, expected 0x{value:x}")
    if record.seen.moves != slides:
        env.error(f"BANK_MOVE of bank 1 to A4 rank 0: {record.seen.moves} slides, expected {slides}")
    env.log.info("BANK_MOVE with %d slides: %d reads between the last beat and the completion (%d cycles)",
                 record.seen.moves, inside, record.cpl_cycle - record.accept_cycle)
    env.log.info("VALID_COUNT[1] as read: %s", trace(reads, valid_count(1)))
    await env.finish()


class NestedRoutes:
    """Nested prefixes of a few addresses in each VRF, inserted and deleted at random around a fill level."""

    def __init__(self, env, profiles, capacity):
        self.env = env
        self.rng = env.rng
        self.view = RouteTable(Table.R4, self.rng, vrfs=ROUTE_VRFS, capacity=capacity, profiles=profiles)
        self.capacity = capacity
        self.families = []

    def new_family(self):
        self.families.append((self.rng.choice(ROUTE_VRFS), self.rng.getrandbits(ADDRESS_BITS[Table.R4])))

    def new_key(self):
        for _ in range(64):
            if not self.families or self.rng.random() < NEW_FAMILY_SHARE:
                self.new_family()
            vrf, address = self.rng.choice(self.families)
            key = self.view.key(vrf, address, self.rng.choice(ROUTE_LENGTHS))
            if key not in self.view.live:
                return key
        return None

    def command(self, filling):
        live = len(self.view.live)
        grow = filling or live < ROUTE_LOW * self.capacity or (
            live < ROUTE_FILL * self.capacity and self.rng.random() < 0.5)
        if grow:
            key = self.new_key()
            if key is not None:
                return self.view.insert(key), "ROUTE_INSERT"
        return self.view.delete(self.rng.choice(list(self.view.live))), "ROUTE_DELETE"


@cocotb.test(timeout_time=6000, timeout_unit="us")
async def route_update_reads(dut):
    """Random nested route inserts and deletes in a two-bank R4; VALID_COUNT of both banks read during each."""
    env, profiles, _ = await standard_env(dut, 137)
    banks = (0, 1)
    capacity = len(banks) * env.config.entries_per_bank(Table.R4)
    routes = NestedRoutes(env, profiles, capacity)
    await expect_ok(env, table_mode(1, Table.R4, True), "TABLE_MODE managed on R4")
    for rank, bank in enumerate(banks):
        await expect_ok(env, bank_move(2 + rank, bank, Table.R4, rank), f"BANK_MOVE of bank {bank} to R4")
    env.start_traffic(routes.view.lookup)

    addresses = [valid_count(bank) for bank in banks]
    tally = {"commands": 0, "changed": 0, "moved": 0, "exposed": 0, "inside": 0}

    async def update(filling):
        beats, name = routes.command(filling)
        tally["commands"] += 1
        what = f"{name} {tally['commands']}"
        record, _, before, after, inside = await watched(env, beats, addresses, what,
                                                        phase=env.rng.randrange(PHASES))
        tally["inside"] += inside
        held = len(env.model.held(Table.R4))
        if sum(after.values()) != held:
            counts = ", ".join(f"{register_label(addr)} {value}" for addr, value in after.items())
            env.error(f"{what}: {counts} after the command, but R4 holds {held} routes")
        tally["changed"] += before != after
        moved = record.seen.status == Status.OK and record.seen.moves > 0
        tally["moved"] += moved
        tally["exposed"] += moved and any(before[addr] == after[addr] for addr in addresses)

    # Fill to 90%, then inserts and deletes around that level
    target = int(ROUTE_FILL * capacity)
    while len(routes.view.live) < target:
        await update(True)
    for _ in range(ROUTE_UPDATES):
        await update(False)

    env.log.info("%d route commands, %d changed a bank count, %d made moves, %d of them leaving a bank count as it "
                 "was, %d reads inside commands, %d routes held", tally["commands"], tally["changed"], tally["moved"],
                 tally["exposed"], tally["inside"],
                 len(env.model.held(Table.R4)))
    if not tally["exposed"]:
        env.error("no route command made moves and left a bank count as it was, so no read could see a move "
                  "inside a command")
    await env.finish()


@cocotb.test(timeout_time=3000, timeout_unit="us")
async def table_mode_reads(dut):
    """TABLE_MODES read during TABLE_MODE commands, an ACL insert that freezes A4 and TABLE_MODE raw of frozen A4."""
    bench = await Bench.start(dut, seed=139)
    modes = [Reg.TABLE_MODES]
    a4 = 1 << Table.A4
    a6 = 1 << Table.A6
    frozen_a4 = 1 << (4 + Table.A4)

    # Managed from raw
    for table, old in ((Table.A4, 0), (Table.A6, a4)):
        await watched(bench, table_mode(bench.next_tag(), table, True), modes,
                      f"TABLE_MODE managed on {table.name}", {Reg.TABLE_MODES: old | 1 << table})
    await bench.manage(Table.A4, [3, 4], mode=False)
    await bench.manage(Table.A6, [6], mode=False)
    await bench.acl_add(Table.A6, 0x201, 3, 0x444444, moves=0)
    await bench.acl_add(Table.A4, 0x101, 5, 0x111111, moves=0, inject=INJECT_SHADOW_CORRECTABLE)
    await bench.acl_add(Table.A4, 0x102, 10, 0x222222, moves=0)

    # Rule 0x101 is the second move source, and its check write-back takes two flips
    bench.traffic()
    await bench.cycles(24)
    await bench.write(Reg.ERR_INJECT, INJECT_SHADOW_UNCORRECTABLE)
    new = bench.acl_item(Table.A4, 0x103, 3, 0x333333)
    record, *_ = await watched(bench, bench.acl_command(Table.A4, 0x103, new), modes,
                               "ACL_INSERT that freezes A4", {Reg.TABLE_MODES: a4 | a6 | frozen_a4})
    bench.judge(record, Status.SHADOW_ERROR, FROZEN | slot_id(3, 0), 1, what="ACL_INSERT of rule 0x103")

    # Raw clears the managed and the frozen bit at one completion
    record, *_ = await watched(bench, table_mode(bench.next_tag(), Table.A4, False), modes,
                               "TABLE_MODE raw on frozen A4", {Reg.TABLE_MODES: a6})
    bench.judge(record, Status.OK, 0, 0, what="TABLE_MODE raw on frozen A4")
    await bench.cycles(40)
    await bench.close()


# BACK-TO-BACK COMMANDS

ROUTE_BANKS = (0, 1)
ACL_BANK = 2
SLOT_BANK = 4
SPARE_BANK = 5
ROUTE_START = 40
ACL_START = 10
SLOT_START = 8
ACL_CLASSES = (4, 12, 20, 28, 36, 44, 52, 60)
ROUNDS = 3
MOVED_PAIRS = 2
EXTRA_PAIRS = 12

# A count may move only after eight cycles of a command (a_count_change), so a
# late count change of the first command lands within eight cycles of its
# completion. Reads of a count whose AR falls there are counted.
COUNT_WINDOW = 8


class HandoverEnv(TcamEnv):
    """The shared environment, which also keeps the command port's TVALID and TREADY of every cycle."""

    def __init__(self, dut, seed=1):
        self.cmd_levels = {}
        self.first_beats = []
        super().__init__(dut, seed=seed)

    def _sample_commands(self):
        valid = self.level(self.dut.s_axis_cmd_tvalid)
        ready = self.level(self.dut.s_axis_cmd_tready)
        self.cmd_levels[self.cycle] = (valid, ready)
        if valid and ready and not self.cmd_beats:
            self.first_beats.append(self.cycle)
        super()._sample_commands()


@dataclass
class Handover:
    what: str
    kind: str
    beats: int  # beats of the second command
    moves: int  # moves of the first command
    accept: int
    completion: int
    rise: int
    head: int
    second_accept: int
    second_completion: int
    waited: bool

    @property
    def tight(self):
        dropped = self.rise > self.accept + 1
        return dropped and self.waited and self.head == self.rise and self.second_accept == self.rise + self.beats - 1


def handover(env, records, what, kind):
    """Timing of the second command against the first one's completion and the rise of tready."""
    first, second = records
    rise = first.accept_cycle + 1
    while rise < second.accept_cycle and not env.cmd_levels.get(rise, (0, 0))[1]:
        rise += 1
    head = next((cycle for cycle in env.first_beats if cycle > first.accept_cycle), None)
    waited = all(env.cmd_levels.get(cycle, (0, 0))[0] for cycle in range(first.accept_cycle + 1, rise + 1))
    return Handover(what, kind, len(second.beats), first.seen.moves, first.accept_cycle, first.cpl_cycle, rise,
                    head, second.accept_cycle, second.cpl_cycle, waited)


def check_prefix_reads(env, records, reads, states, what):
    """Every read gives the state after some prefix of the completed commands, never a shorter one than before."""
    floor = 0
    floor_read = None
    wrong = {}
    went_back = None
    for read in reads:
        label = register_label(read.addr)
        if read.resp != 0:
            env.error(f"{what}: read of {label} in cycle {read.r_cycle} gave response {read.resp}")
            continue
        lowest = sum(1 for record in records if record.cpl_cycle < read.ar_cycle)
        highest = sum(1 for record in records if record.accept_cycle < read.r_cycle)
        fits = [k for k in range(lowest, highest + 1) if states[k][read.addr] == read.data]
        if not fits:
            wrong.setdefault(read.addr, []).append((read, lowest, highest))
            continue
        later = [k for k in fits if k >= floor]
        if not later:
            if went_back is None:
                went_back = (read, max(fits), floor_read, floor)
            continue
        if later[0] > floor:
            floor, floor_read = later[0], read

    marks = ", ".join(f"last beat {record.accept_cycle} completion {record.cpl_cycle}" for record in records)
    for addr, bad in wrong.items():
        read, lowest, highest = bad[0]
        values = dict.fromkeys(states[k][addr] for k in range(lowest, highest + 1))
        allowed = " or ".join(f"0x{value:x}" for value in values)
        env.error(f"{what}: {register_label(addr)} read 0x{read.data:x} in cycle {read.r_cycle} (AR in cycle "
                  f"{read.ar_cycle}), expected {allowed}, {len(bad)} wrong reads in all ({marks})")
    if went_back is not None:
        read, taken, earlier, prefix = went_back
        env.error(f"{what}: {register_label(read.addr)} read 0x{read.data:x} in cycle {read.r_cycle}, the state "
                  f"after {taken} command(s), after {register_label(earlier.addr)} had read 0x{earlier.data:x}, the "
                  f"state after {prefix}, in cycle {earlier.r_cycle} ({marks})")


class SecondCommands:
    """One-beat commands that change TABLE_MODES or BANK_MAP and no count."""

    def __init__(self, raw):
        self.raw = raw
        self.managed = False
        self.spare_held = False

    def table_mode(self):
        self.managed = not self.managed
        return table_mode(self.raw.next_tag(), Table.A6, self.managed), Reg.TABLE_MODES, "TABLE_MODE"

    def bank_move(self):
        self.spare_held = not self.spare_held
        destination = Table.R6 if self.spare_held else DEST_NONE
        return self.raw.move(SPARE_BANK, destination, 1), Reg.BANK_MAP + 4, "BANK_MOVE"


class BackToBack:
    """Pairs of commands offered with no idle cycle between them, under reads of the state registers."""

    def __init__(self, env, raw, routes, rules):
        self.env = env
        self.raw = raw
        self.routes = routes
        self.rules = rules
        self.seconds = SecondCommands(raw)
        self.handovers = []
        self.window_reads = 0

    async def pair(self, first, counts, second, kind, what):
        env = self.env
        beats, changed, name = second
        what = f"{what} then {name}"
        addresses = list(counts) + [Reg.BANK_MAP + 4, Reg.TABLE_MODES]
        before = await idle_values(env, addresses)
        reader = StateReader(env, addresses)
        reader.start()
        await env.cycles(4 + env.rng.randrange(PHASES))
        records = [env.send_command(first), env.send_command(beats)]
        for record in records:
            await env.wait_command(record)
        await env.cycles(SETTLE)
        reads = await reader.stop()
        after = await idle_values(env, addresses)

        # Each command changes its own registers only
        middle = {addr: after[addr] if addr in counts else before[addr] for addr in addresses}
        for addr in addresses:
            if addr != changed and addr not in counts and after[addr] != before[addr]:
                env.error(f"{what}: {register_label(addr)} went from 0x{before[addr]:x} to 0x{after[addr]:x}")
            expect = env.model.read_register(addr)
            if not expect.accepts(after[addr], 0):
                env.error(f"{what}: {register_label(addr)} read 0x{after[addr]:x} after the pair, expected "
                          f"{expect.describe()}")
        for record in records:
            if record.seen.status != Status.OK:
                env.error(f"{what}: {record.seen.describe()}")
        check_prefix_reads(env, records, reads, [before, middle, after], what)

        end = records[0].cpl_cycle
        self.window_reads += sum(1 for read in reads
                                 if read.addr in counts and end < read.ar_cycle <= end + COUNT_WINDOW)
        timing = handover(env, records, what, kind)
        self.handovers.append(timing)
        env.log.info("%s: moves %d, last beat %d, completion %d, tready up %d, second last beat %d, completion %d",
                     what, timing.moves, timing.accept, timing.completion, timing.rise, timing.second_accept,
                     timing.second_completion)
        return after

    async def slot_write(self, second):
        free = [(bank, row) for bank, row in self.raw.free_rows(Table.R6) if bank == SLOT_BANK]
        bank, row = self.env.rng.choice(free)
        value, mask = self.raw.random_entry(Table.R6)
        beats = self.raw.write(Table.R6, bank, row, value, mask, self.env.rng.getrandbits(24))
        await self.pair(beats, [valid_count(SLOT_BANK)], second, "SLOT_WRITE", f"SLOT_WRITE of row {row}")

    def live_slot(self):
        return self.env.rng.choice([slot for slot, _ in self.raw.entries_of(Table.R6)])

    async def slot_invalidate(self, second):
        bank, row = self.live_slot()
        beats = self.raw.invalidate(Table.R6, bank, row)
        await self.pair(beats, [valid_count(SLOT_BANK)], second, "SLOT_WRITE", f"SLOT_WRITE invalidate of row {row}")

    def hit_query(self):
        bank, row = self.live_slot()
        return self.raw.query(Table.R6, bank, row, False), None, "HIT_QUERY"

    async def route_delete(self, second):
        key = self.env.rng.choice(list(self.routes.view.live))
        beats = self.routes.view.delete(key)
        counts = [valid_count(bank) for bank in ROUTE_BANKS]
        after = await self.pair(beats, counts, second, "ROUTE_DELETE", f"ROUTE_DELETE of /{key.length}")
        total = sum(after[addr] for addr in counts)
        held = len(self.env.model.held(Table.R4))
        if total != held:
            self.env.error(f"ROUTE_DELETE of /{key.length}: bank counts add up to {total}, but R4 holds {held} routes")
        beats, name = self.routes.command(True)
        await expect_ok(self.env, beats, f"{name} that restores the fill")

    async def acl_insert(self, second):
        rule_class = self.env.rng.choice(ACL_CLASSES)
        beats = self.rules.insert(Table.A4, rule_class)
        await self.pair(beats, [valid_count(ACL_BANK)], second, "ACL_INSERT", f"ACL_INSERT of class {rule_class}")
        rule_id = self.env.rng.choice(self.rules.rules_of(Table.A4))
        await expect_ok(self.env, self.rules.delete(Table.A4, rule_id), "ACL_DELETE that restores the fill")

    def tight(self, kind, moved=False):
        return [timing for timing in self.handovers
                if timing.kind == kind and timing.tight and timing.beats == 1 and (timing.moves or not moved)]


@cocotb.test(timeout_time=3000, timeout_unit="us")
async def back_to_back_reads(dut):
    """SLOT_WRITE, ROUTE_DELETE and ACL_INSERT, each followed at once by a second command, under state reads."""
    env, profiles, ranges = await standard_env(dut, 149, HandoverEnv)
    raw = RawTables(env.config, env.rng, profiles)
    routes = NestedRoutes(env, profiles, len(ROUTE_BANKS) * env.config.entries_per_bank(Table.R4))
    rules = AclRules(env.config, env.rng, profiles, ranges, classes=list(ACL_CLASSES))
    rules.banks[Table.A4] = 1

    # Managed R4 and A4, raw R6
    await expect_ok(env, table_mode(1, Table.R4, True), "TABLE_MODE managed on R4")
    for rank, bank in enumerate(ROUTE_BANKS):
        await expect_ok(env, bank_move(2 + rank, bank, Table.R4, rank), f"BANK_MOVE of bank {bank} to R4")
    await expect_ok(env, table_mode(4, Table.A4, True), "TABLE_MODE managed on A4")
    await expect_ok(env, bank_move(5, ACL_BANK, Table.A4, 0), f"BANK_MOVE of bank {ACL_BANK} to A4")
    await expect_ok(env, raw.move(SLOT_BANK, Table.R6, 0), f"BANK_MOVE of bank {SLOT_BANK} to R6")

    # Lookups on all three tables
    def request():
        choice = env.rng.random()
        if choice < 0.4:
            return routes.view.lookup()
        if choice < 0.7:
            return rules.lookup(Table.A4)
        return raw.lookup(ranges)

    env.start_traffic(request)
    while len(routes.view.live) < ROUTE_START:
        beats, _ = routes.command(True)
        await expect_ok(env, beats, "ROUTE_INSERT")
    for _ in range(ACL_START):
        await expect_ok(env, rules.insert(Table.A4, env.rng.choice(ACL_CLASSES)), "ACL_INSERT")
    for row in range(SLOT_START):
        value, mask = raw.random_entry(Table.R6)
        beats = raw.write(Table.R6, SLOT_BANK, ROWS_PER_ENTRY[Table.R6] * row, value, mask, env.rng.getrandbits(24))
        await expect_ok(env, beats, "SLOT_WRITE")

    # Pairs
    pairs = BackToBack(env, raw, routes, rules)
    seconds = pairs.seconds
    for _ in range(ROUNDS):
        await pairs.slot_write(seconds.table_mode())
        await pairs.slot_invalidate(pairs.hit_query())
        await pairs.slot_write(seconds.bank_move())
        await pairs.slot_invalidate(seconds.table_mode())
        await pairs.route_delete(seconds.table_mode())
        await pairs.route_delete(seconds.bank_move())
        await pairs.acl_insert(seconds.table_mode())
        await pairs.acl_insert(seconds.bank_move())

    # More pairs until the first command moved entries often enough
    for _ in range(EXTRA_PAIRS):
        if len(pairs.tight("ROUTE_DELETE", moved=True)) < MOVED_PAIRS:
            await pairs.route_delete(seconds.table_mode())
        if len(pairs.tight("ACL_INSERT", moved=True)) < MOVED_PAIRS:
            await pairs.acl_insert(seconds.bank_move())

    # Timing seen on the command port
    handovers = pairs.handovers
    tight = [timing for timing in handovers if timing.tight]
    after_completion = Counter(timing.rise - timing.completion for timing in handovers)
    env.log.info("%d pairs, %d with the second command taken from the edge after tready rose; tready rose d cycles "
                 "after the first completion, by d: %s; %d count reads with AR within %d cycles after a first "
                 "completion", len(handovers), len(tight), dict(sorted(after_completion.items())),
                 pairs.window_reads, COUNT_WINDOW)
    for kind, moved in (("SLOT_WRITE", False), ("ROUTE_DELETE", True), ("ACL_INSERT", True)):
        if not pairs.tight(kind, moved):
            env.error(f"no {kind}{' with moves' if moved else ''} was followed by a one-beat command whose last beat "
                      f"was accepted at the edge after tready rose")
    if not pairs.window_reads:
        env.error(f"no count was read with AR within {COUNT_WINDOW} cycles after a first completion")
    await env.finish()
