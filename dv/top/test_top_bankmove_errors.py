import bisect
import copy
from dataclasses import dataclass

import cocotb

import tcam_coverage as coverage
from tcam_env import INIT_BOUND, TcamEnv, TestbenchError
from placement.cao import HARDWARE, Prefix
from placement.cao import RouteTable as Placement
from placement.ops import MOVE
from solgen import HeaderBuilder, prefix_mask, prefix_value, standard_profile
from solmodel import (
    ADDRESS_BITS,
    ROWS_PER_ENTRY,
    Cause,
    Completion,
    Opcode,
    PortRange,
    Profile,
    Reg,
    Status,
    Table,
    acl_delete,
    acl_insert,
    bank_move,
    hit_query_rule,
    result_word,
    route_delete,
    route_insert,
    table_mode,
)
from solmodel.commands import beat0
from solmodel.keys import acl_key, route_key, table_key
from solmodel.routes import VRF_BITS
from solmodel.scrub import REPAIR_MARGIN
from solmodel.spec import DEST_NONE, ID_VALUE, ROW_BITS, ones, seq_before

FROZEN = 1 << 16
REFUSED = 1 << 17
INJECT_AD_CORRECTABLE = 0x1
INJECT_SHADOW_CORRECTABLE = 0x4
INJECT_SHADOW_UNCORRECTABLE = 0x8
INJECT_PARITY = 0x10
ALL_CAUSES = 0x3F
BANK_SWEEP = 0x1
SHADOW_SWEEP = 0x2
BOTH_SWEEPS = 0x3
SLOT_VALID = 1 << 31

VRF = 1
PROFILE_R4 = 2
PROFILE_A4 = 3
PROFILE_R6_A4 = 4
PROFILE_A6 = 7
PROFILE_OF = {Table.R4: PROFILE_R4, Table.R6: PROFILE_R6_A4, Table.A4: PROFILE_A4, Table.A6: PROFILE_A6}
NO_RANGES = [PortRange()] * 32

# A write at the end of cycle T is first searched by the lookup accepted in T - 4
SEARCH_LEAD = 4

# Nets between the command unit, the bank map and the route engine that mark the phases of a BANK_MOVE
UNIT_NETS = ("bankmap_cmd_move_done", "cao_cmd_renumber_busy")


def slot_id(bank, row):
    return bank << 8 | row


def is_route(table):
    return Table(table) in (Table.R4, Table.R6)


@dataclass
class Item:
    value: int
    mask: int
    data: int
    rank: int  # class of a rule, length of a route


class Contents:
    """Rules and routes each table holds by the specification."""

    def __init__(self):
        self.items = {table: {} for table in Table}

    def copy(self):
        return copy.deepcopy(self)

    def best(self, table, key):
        matching = [item for item in self.items[table].values() if (key ^ item.value) & item.mask == 0]
        if not matching:
            return {None}
        if is_route(table):
            top = max(item.rank for item in matching)
        else:
            top = min(item.rank for item in matching)
        return {item.data for item in matching if item.rank == top}

    def answers(self, header, tuser, profiles):
        number = tuser & 0xF
        tag = (tuser >> 4) & 0xFFFF
        profile = profiles.get(number, Profile())
        route_value = route_key(header, profile)
        acl_value = acl_key(header, number, profile, NO_RANGES)
        hops, actions = {None}, {None}
        if profile.route_table is not None:
            table = profile.route_table
            hops = self.best(table, table_key(table, route_value, acl_value))
        if profile.acl_table is not None:
            table = profile.acl_table
            actions = self.best(table, table_key(table, route_value, acl_value))
        results = set()
        for hop in hops:
            for action in actions:
                results.add(result_word(
                    tag,
                    profile.default_next_hop if hop is None else hop,
                    profile.default_action if action is None else action,
                    hop is not None,
                    action is not None,
                    False,
                    False,
                ))
        return results


@dataclass
class BankWrite:
    cycle: int
    bank: int
    row: int
    rows: int
    valid: int


class ArrayMirror:
    """Bank rows as the writer's bank-write bus leaves them."""

    def __init__(self, env):
        config = env.config
        self.env = env
        self.signal = env.dut.writer_bank_write
        self.row_bits = config.row_index_bits
        self.bank_bits = max(1, (config.num_banks - 1).bit_length())
        self.rows = {}
        self.writes = []
        self.listeners = []

    def clear(self):
        self.rows = {}

    def sample(self, cycle):
        text = str(self.signal.value)
        if not text or text[0] != "1":
            return
        value = self.env.level(self.signal)
        if value is None:
            self.env.error("writer_bank_write has X or Z bits while enabled")
            return
        group = 4
        y = [(value >> (1 + ROW_BITS * j)) & ones(ROW_BITS) for j in range(group)]
        base = 1 + group * ROW_BITS
        x = [(value >> (base + ROW_BITS * j)) & ones(ROW_BITS) for j in range(group)]
        base += group * ROW_BITS
        valid = [(value >> (base + j)) & 1 for j in range(group)]
        base += group
        rows = 1 << ((value >> base) & 3)
        base += 2
        row = (value >> base) & ones(self.row_bits)
        bank = (value >> (base + self.row_bits)) & ones(self.bank_bits)
        for offset in range(rows):
            self.rows[(bank, row + offset)] = (valid[offset], x[offset], y[offset])
        write = BankWrite(cycle, bank, row, rows, valid[0])
        self.writes.append(write)
        for listener in list(self.listeners):
            listener(write)

    def group(self, bank, row, rows):
        """Valid bit, value and mask of the entry whose first row is (bank, row)."""
        valid, _, _ = self.rows.get((bank, row), (0, 0, 0))
        value = mask = 0
        for offset in range(rows):
            _, x, y = self.rows.get((bank, row + offset), (0, 0, 0))
            value = value << ROW_BITS | x
            mask = mask << ROW_BITS | x | y
        return valid, value, mask

    def places(self, banks, table, item):
        """Slots of the banks that hold the item as a valid entry."""
        rows = ROWS_PER_ENTRY[table]
        found = []
        for bank in banks:
            for row in range(0, self.env.config.bank_rows, rows):
                valid, value, mask = self.group(bank, row, rows)
                if valid and value == item.value & item.mask and mask == item.mask:
                    found.append((bank, row))
        return found


class Placer:
    """Positions of one managed route table by the placement rules (hardware mode)."""

    def __init__(self, table, banks, config):
        self.table = Table(table)
        self.banks = list(banks)
        self.per_bank = config.entries_per_bank(self.table)
        self.rows = ROWS_PER_ENTRY[self.table]
        self.bits = ADDRESS_BITS[self.table]
        self.engine = Placement(VRF_BITS + self.bits, len(self.banks) * self.per_bank, **HARDWARE)

    def prefix(self, address, length):
        return Prefix(VRF << length | address >> (self.bits - length), VRF_BITS + length)

    def insert(self, address, length):
        return self.engine.insert(self.prefix(address, length), 0)

    def delete(self, address, length):
        return self.engine.delete(self.prefix(address, length))

    def slot(self, address, length):
        position = self.engine.entries()[self.prefix(address, length)]
        rank, index = divmod(position, self.per_bank)
        return self.banks[rank], index * self.rows


def move_count(outcome):
    return sum(1 for op in outcome.ops if op.kind == MOVE)


class Bench(TcamEnv):
    """The shared drivers and monitors, with expectations that each test states itself."""

    def __init__(self, dut, seed):
        self.mirror = None
        self.levels = {}
        super().__init__(dut, seed=seed)
        self.mirror = ArrayMirror(self)
        self.builder = HeaderBuilder(self.rng)
        self.profiles = {}
        self.contents = Contents()
        self.timeline = [(self.contents.copy(), 0, 0)]
        self.map = {}
        self.tag = 0
        self.aims = []
        self.focus = []
        self.focus_share = 0.5
        self.levels = {}
        self.changes = []
        for name in UNIT_NETS:
            try:
                self.levels[name] = (getattr(dut, name), 0)
            except AttributeError:
                self.log.warning("no net %s in the top, so its phase is not followed", name)

    @classmethod
    async def start(cls, dut, seed, scrub=BANK_SWEEP):
        bench = cls(dut, seed)
        await bench.reset()
        await bench.wait_init()
        await bench.configure(scrub)
        return bench

    async def configure(self, scrub):
        await self.write(Reg.SCRUB_CTRL, scrub)
        for number in sorted(set(PROFILE_OF.values())):
            profile = standard_profile(number)
            await self.write_profile(number, profile)
            self.profiles[number] = profile
        await self.write(Reg.IRQ_ENABLE, ALL_CAUSES)

    # SCOREBOARD

    def idle(self):
        return not self.inflight and self.commands_idle()

    def _score(self):
        if self.mirror is not None:
            self.mirror.sample(self.cycle)
        for name, (handle, old) in self.levels.items():
            value = self.level(handle)
            if value != old:
                self.levels[name] = (handle, value)
                self.changes.append((self.cycle, name, value))
        while self.cmd_done:
            record = self.cmd_done.popleft()
            record.seen = Completion.from_int(record.raw)
            if seq_before(record.seen.commit_seq, self.last_commit):
                self.error(f"commit {record.seen.commit_seq} of tag 0x{record.seen.tag:04x} is below "
                           f"the previous {self.last_commit}")
            else:
                self.last_commit = record.seen.commit_seq
            if Completion.reserved_bits(record.raw):
                self.error(f"completion 0x{record.raw:032x} has reserved bits set")
            record.done.set()

    def index_at(self, cycle):
        """Index of the first lookup accepted in or after the cycle."""
        return bisect.bisect_left([record.cycle for record in self.lookups], cycle)

    def change(self, earliest, latest):
        """The present contents become visible at a lookup index from earliest to latest."""
        self.timeline.append((self.contents.copy(), earliest, latest))

    def commit(self, record):
        index = self.index_of(record.seen.commit_seq)
        self.change(index, index)

    def check_lookups(self, records, timeline, profiles):
        """Every answer comes from the states in order, each state inside its window."""
        index = 0
        for record in records:
            if record.result is None:
                continue
            position = record.index
            forced = max(i for i, (_, _, latest) in enumerate(timeline) if latest <= position)
            start = max(index, forced)
            fit = None
            for i in range(start, len(timeline)):
                state, earliest, _ = timeline[i]
                if earliest > position:
                    break
                if record.result in state.answers(record.header, record.tuser, profiles):
                    fit = i
                    break
            if fit is None:
                allowed = timeline[start][0].answers(record.header, record.tuser, profiles)
                shown = ", ".join(f"0x{value:016x}" for value in sorted(allowed))
                self.error(f"lookup {record.seq} (cycle {record.cycle}, tuser 0x{record.tuser:05x}, header "
                           f"0x{record.header:064x}): result 0x{record.result:016x}, expected {shown}")
                continue
            index = fit

    async def restart(self, **options):
        records, timeline, profiles = self.lookups, self.timeline, dict(self.profiles)
        await self.reset(**options)
        self.check_lookups(records, timeline, profiles)
        self.mirror.clear()
        self.contents = Contents()
        self.timeline = [(self.contents.copy(), 0, 0)]
        self.profiles = {}
        self.map = {}
        self.aims = []
        self.focus = []

    async def close(self):
        self.stop_traffic()
        await self.quiet()
        await self.cycles(4)
        self.check_lookups(self.lookups, self.timeline, self.profiles)
        coverage.export(self.log, "coverage.xml")
        self.raise_errors()

    # COMMANDS

    def next_tag(self):
        self.tag = (self.tag + 1) & 0xFFFF
        return self.tag

    def judge(self, record, status, detail=0, moves=None, hit=0, what=""):
        seen = record.seen
        head = record.beats[0]
        wrong = []
        if seen.opcode != head & 0xFF or seen.tag != (head >> 16) & 0xFFFF:
            wrong.append("opcode or tag")
        if seen.status != status:
            wrong.append("status")
        if detail is not None and seen.detail != detail:
            wrong.append("detail")
        if moves is not None and seen.moves != moves:
            wrong.append("moves")
        if hit is not None and seen.hit != hit:
            wrong.append("hit")
        if wrong:
            self.error(f"{what}: completion {seen.describe()}, expected status {Status(status).name} "
                       f"detail 0x{detail if detail is not None else 0:x} moves {moves} ({', '.join(wrong)} wrong)")
        return record

    async def expect(self, beats, status=Status.OK, detail=0, moves=None, hit=0, what="command"):
        record = await self.command(beats)
        return self.judge(record, status, detail, moves, hit, what)

    async def manage(self, table, banks, mode=True):
        if mode:
            await self.expect(table_mode(self.next_tag(), table, True), what=f"TABLE_MODE {table.name}")
        for rank, bank in enumerate(banks):
            await self.expect(bank_move(self.next_tag(), bank, table, rank), moves=0,
                              what=f"BANK_MOVE of bank {bank} to {table.name}")
            self.map[bank] = (table, rank)

    def acl_item(self, table, rule_id, rule_class, action):
        width = ROWS_PER_ENTRY[table] * ROW_BITS
        shift = width - 48  # key bytes 2 to 5, header bytes 2 to 5 in both ACL profiles
        return Item((0xC0000000 | rule_id << 8 | 0x5A) << shift, ones(32) << shift, action, rule_class)

    def acl_command(self, table, rule_id, item):
        return acl_insert(self.next_tag(), table, item.rank, rule_id, item.data, item.value, item.mask)

    async def acl_add(self, table, rule_id, rule_class, action, moves=None, inject=0):
        item = self.acl_item(table, rule_id, rule_class, action)
        if inject:
            await self.write(Reg.ERR_INJECT, inject)
        record = await self.expect(self.acl_command(table, rule_id, item), moves=moves,
                                   what=f"ACL_INSERT of rule 0x{rule_id:03x} into {table.name}")
        self.contents.items[table][rule_id] = item
        self.commit(record)
        self.aims.append((table, item))
        return item

    async def acl_remove(self, table, rule_id, moves=None):
        record = await self.expect(acl_delete(self.next_tag(), table, rule_id), moves=moves,
                                   what=f"ACL_DELETE of rule 0x{rule_id:03x} from {table.name}")
        item = self.contents.items[table].pop(rule_id)
        self.aims.remove((table, item))
        self.commit(record)

    def route_item(self, table, address, length, hop):
        return Item(prefix_value(table, VRF, address, length), prefix_mask(table, length), hop, length)

    async def route_add(self, table, address, length, hop, moves=None, inject=0):
        key = (address, length)
        if inject:
            await self.write(Reg.ERR_INJECT, inject)
        record = await self.expect(route_insert(self.next_tag(), table, length, VRF, address, hop), moves=moves,
                                   what=f"ROUTE_INSERT of {address:x}/{length} into {table.name}")
        old = self.contents.items[table].get(key)
        if old is not None:
            self.aims.remove((table, old))
        item = self.route_item(table, address, length, hop)
        self.contents.items[table][key] = item
        self.aims.append((table, item))
        self.commit(record)
        return item

    async def route_remove(self, table, address, length, moves=None):
        record = await self.expect(route_delete(self.next_tag(), table, length, VRF, address), moves=moves,
                                   what=f"ROUTE_DELETE of {address:x}/{length} from {table.name}")
        item = self.contents.items[table].pop((address, length))
        self.aims.remove((table, item))
        self.commit(record)

    def route_query(self, table, address, length, clear=False):
        head = beat0(Opcode.HIT_QUERY, self.next_tag(), table, length << 40 | VRF << 48 | int(clear) << 63)
        return [head, address]

    # LOOKUPS

    def header(self, table, item):
        profile = self.profiles[PROFILE_OF[table]]
        if is_route(table):
            return self.builder.route_header(profile, table, item.value, item.mask)
        return self.builder.acl_header(profile, NO_RANGES, table, item.value, item.mask)

    def request(self):
        rng = self.rng
        if self.focus and rng.random() < self.focus_share:
            table, item = rng.choice(self.focus)
        elif self.aims and rng.random() < 0.9:
            table, item = rng.choice(self.aims)
        else:
            number = rng.choice(sorted(self.profiles))
            return self.builder.random_header(), number | rng.getrandbits(16) << 4
        return self.header(table, item), PROFILE_OF[table] | rng.getrandbits(16) << 4

    def traffic(self):
        self.start_traffic(self.request)

    # REGISTERS

    async def expect_register(self, addr, value, what=""):
        read, resp = await self.read(addr)
        if resp != 0 or read != value:
            self.error(f"read of 0x{addr:04x} {what}gave 0x{read:08x} response {resp}, expected 0x{value:08x}")
        return read

    def bank_map_word(self, index):
        word = 0
        for offset in range(4):
            entry = self.map.get(4 * index + offset)
            if entry is not None:
                table, rank = entry
                word |= (0x80 | table << 5 | rank) << (8 * offset)
        return word

    async def expect_bank_map(self, what=""):
        for index in range(self.config.bank_map_words):
            await self.expect_register(Reg.BANK_MAP + 4 * index, self.bank_map_word(index), what)

    async def expect_valid_counts(self, what=""):
        """VALID_COUNT of every bank against the rows the bank-write bus left valid."""
        for bank in range(self.config.num_banks):
            rows = sum(1 for (owner, _), (valid, _, _) in self.mirror.rows.items() if owner == bank and valid)
            await self.expect_register(Reg.VALID_COUNT + 4 * bank, rows, what)

    def expect_places(self, table, banks, item, count, what):
        places = self.mirror.places(banks, table, item)
        if len(places) != count:
            self.error(f"{what}: held in {len(places)} places {places}, expected {count}")
        return places

    def expect_at(self, table, bank, row, item, what):
        valid, value, mask = self.mirror.group(bank, row, ROWS_PER_ENTRY[table])
        if not valid or value != item.value & item.mask or mask != item.mask:
            raise TestbenchError(f"{what}: bank {bank} row {row} does not hold the entry the placement rules give")


# MOVE-SOURCE UPSET

async def upset(bench, beats, source, moves, what):
    """Arm two flips for the source's check write-back, run the command under traffic and read the outcome."""
    await bench.quiet()
    await bench.write(Reg.IRQ_STATUS, ALL_CAUSES)
    await bench.expect_register(Reg.SHADOW_ERR_CNT, 0, "before the upset ")
    await bench.expect_register(Reg.CMD_ERR_CNT, 0, "before the upset ")
    bench.traffic()
    await bench.cycles(24)
    await bench.write(Reg.ERR_INJECT, INJECT_SHADOW_UNCORRECTABLE)
    record = await bench.command(beats)
    bench.judge(record, Status.SHADOW_ERROR, FROZEN | slot_id(*source), moves, what=what)
    await bench.cycles(40)
    bench.stop_traffic()
    await bench.quiet()

    causes = 1 << Cause.SHADOW_UNCORRECTABLE | 1 << Cause.COMMAND_ERROR | 1 << Cause.SCRUB_SHADOW_CORRECTED
    await bench.expect_register(Reg.SHADOW_ERR_CNT, 1, f"after {what} ")
    await bench.expect_register(Reg.SHADOW_ERR_SLOT, SLOT_VALID | slot_id(*source), f"after {what} ")
    await bench.expect_register(Reg.IRQ_STATUS, causes, f"after {what} ")
    await bench.expect_register(Reg.CMD_ERR_CNT, 1, f"after {what} ")
    await bench.expect_register(Reg.ERR_INJECT, 0, f"after {what} ")
    await bench.expect_valid_counts(f"after {what} ")
    if int(bench.dut.irq.value) != 1:
        bench.error("irq low with causes 2, 3 and 5 set and enabled")
    return record


async def expect_frozen(bench, table, refusals, managed, what):
    """Every update, query and bank move of the frozen table is refused and changes nothing."""
    modes = sum(1 << t for t in managed) | 1 << (4 + table)
    await bench.expect_register(Reg.TABLE_MODES, modes, f"after {what} ")
    await bench.expect_bank_map(f"after {what} ")
    writes = len(bench.mirror.writes)
    bench.traffic()
    for beats, name in refusals:
        await bench.expect(beats, Status.SHADOW_ERROR, REFUSED, 0, what=f"{name} of frozen {table.name}")
        coverage.frozen_refusal("BANK_MOVE" if name.startswith("BANK_MOVE") else "update")
    bench.stop_traffic()
    await bench.quiet()
    touched = [w for w in bench.mirror.writes[writes:] if bench.map.get(w.bank, (None,))[0] == table]
    if touched:
        bench.error(f"refused commands of frozen {table.name} wrote {len(touched)} bank groups, first bank "
                    f"{touched[0].bank} row {touched[0].row}")
    await bench.expect_register(Reg.TABLE_MODES, modes, "after the refusals ")
    await bench.expect_bank_map("after the refusals ")
    await bench.expect_register(Reg.CMD_ERR_CNT, 1 + len(refusals), "after the refusals ")
    await bench.expect_register(Reg.SHADOW_ERR_CNT, 1, "after the refusals ")
    await bench.expect_valid_counts("after the refusals ")


async def frozen_acl_checks(bench, what, present, free_id=None):
    rule = bench.contents.items[Table.A4][present]
    refusals = [
        (bench.acl_command(Table.A4, 0x1FF, bench.acl_item(Table.A4, 0x1FF, 20, 0x666666)), "new rule"),
        (bench.acl_command(Table.A4, present, bench.acl_item(Table.A4, present, rule.rank, 0x777777)),
         "rule rewrite"),
        (acl_delete(bench.next_tag(), Table.A4, present), "ACL_DELETE"),
        (hit_query_rule(bench.next_tag(), Table.A4, present, clear=True), "HIT_QUERY"),
        (bank_move(bench.next_tag(), 7, Table.A4, 0), "BANK_MOVE joining"),
        (bank_move(bench.next_tag(), 4, DEST_NONE), "BANK_MOVE leaving"),
    ]
    await expect_frozen(bench, Table.A4, refusals, (Table.A4, Table.A6), what)
    await bench.expect(acl_insert(bench.next_tag(), Table.A4, 64, 0x1FE, 0, 0, 0), Status.MALFORMED, 7,
                       what="ACL_INSERT with class 64 on frozen A4")

    # The engine's other table keeps working, moves included
    bench.focus = []
    bench.traffic()
    await bench.acl_add(Table.A6, 0x203, 0, 0x888888, moves=1)
    await bench.acl_remove(Table.A6, 0x201, moves=0)
    await bench.acl_add(Table.A6, 0x204, 41, 0x999999, moves=1)

    # The rule id of a failed insert never became live, so the other table takes it
    if free_id is not None:
        await bench.acl_add(Table.A6, free_id, 63, 0xAAAAAA)
    await bench.cycles(40)
    await bench.close()


async def acl_tables(bench):
    await bench.manage(Table.A4, [3, 4])
    await bench.manage(Table.A6, [6])
    await bench.acl_add(Table.A6, 0x201, 3, 0x444444, moves=0)
    await bench.acl_add(Table.A6, 0x202, 40, 0x555555, moves=0)


@cocotb.test(timeout_time=1500, timeout_unit="us")
async def upset_acl_insert(dut):
    """An ACL insert whose second move source turns uncorrectable after its check freezes A4."""
    bench = await Bench.start(dut, seed=81)
    await acl_tables(bench)
    first = await bench.acl_add(Table.A4, 0x101, 5, 0x111111, moves=0, inject=INJECT_SHADOW_CORRECTABLE)
    second = await bench.acl_add(Table.A4, 0x102, 10, 0x222222, moves=0)
    bench.expect_at(Table.A4, 3, 0, first, "rule 0x101")
    bench.expect_at(Table.A4, 3, 2, second, "rule 0x102")

    # Rule 0x102 moves first, then 0x101, whose shadow word fails
    new = bench.acl_item(Table.A4, 0x103, 3, 0x333333)
    bench.focus = [(Table.A4, new)]
    await upset(bench, bench.acl_command(Table.A4, 0x103, new), (3, 0), 1, "ACL insert")
    bench.expect_places(Table.A4, [3, 4], first, 1, "rule 0x101")
    bench.expect_places(Table.A4, [3, 4], second, 2, "rule 0x102")
    bench.expect_places(Table.A4, [3, 4], new, 0, "rule 0x103")

    await frozen_acl_checks(bench, "the ACL insert", 0x102, free_id=0x103)

    # A reset clears the freeze
    await bench.restart()
    await bench.wait_init()
    await bench.configure(BANK_SWEEP)
    await bench.expect_register(Reg.TABLE_MODES, 0, "after reset ")
    await bench.manage(Table.A4, [3])
    await bench.acl_add(Table.A4, 0x101, 5, 0x121212, moves=0)
    await bench.acl_add(Table.A4, 0x103, 3, 0x131313, moves=1)
    bench.traffic()
    await bench.cycles(60)
    await bench.expect_register(Reg.TABLE_MODES, 1 << Table.A4, "after reset and inserts ")
    await bench.close()


@cocotb.test(timeout_time=1500, timeout_unit="us")
async def upset_acl_delete(dut):
    """An ACL delete whose second ripple source turns uncorrectable after its check freezes A4."""
    bench = await Bench.start(dut, seed=89)
    await acl_tables(bench)
    rules = {}
    for rule_id, rule_class, inject in ((0x101, 5, 0), (0x102, 10, 0), (0x103, 20, INJECT_SHADOW_CORRECTABLE)):
        rules[rule_id] = await bench.acl_add(Table.A4, rule_id, rule_class, 0x110000 | rule_id, moves=0,
                                             inject=inject)
    for rule_id, row in ((0x101, 0), (0x102, 2), (0x103, 4)):
        bench.expect_at(Table.A4, 3, row, rules[rule_id], f"rule 0x{rule_id:03x}")

    # After the commit 0x102 fills the hole, then 0x103, whose shadow word fails
    bench.focus = [(Table.A4, rules[0x101])]
    bench.contents.items[Table.A4].pop(0x101)
    bench.aims.remove((Table.A4, rules[0x101]))
    record = await upset(bench, acl_delete(bench.next_tag(), Table.A4, 0x101), (3, 4), 1, "ACL delete")
    bench.change(bench.index_at(record.accept_cycle - SEARCH_LEAD), bench.index_of(record.seen.commit_seq))
    bench.expect_places(Table.A4, [3, 4], rules[0x101], 0, "rule 0x101")
    bench.expect_places(Table.A4, [3, 4], rules[0x102], 2, "rule 0x102")
    bench.expect_places(Table.A4, [3, 4], rules[0x103], 1, "rule 0x103")
    await frozen_acl_checks(bench, "the ACL delete", 0x103)


def chain_routes():
    return [(0x0A000000, 8, 0x1A), (0x0A010000, 16, 0x2A), (0x0A010100, 24, 0x3A)]


@cocotb.test(timeout_time=1500, timeout_unit="us")
async def upset_route_insert(dut):
    """A route insert whose chain's second source turns uncorrectable after its check freezes R4."""
    bench = await Bench.start(dut, seed=82)
    banks = [3, 4, 8]
    await bench.manage(Table.R4, banks)
    await bench.manage(Table.R6, [6])
    placer = Placer(Table.R4, banks, bench.config)
    items = {}
    for address, length, hop in chain_routes():
        items[length] = await bench.route_add(Table.R4, address, length, hop,
                                              moves=move_count(placer.insert(address, length)))
    await bench.route_add(Table.R6, 0x20010DB8 << 96, 32, 0x61, moves=0)
    await bench.route_add(Table.R6, 0x20010DB8ABCD << 80, 48, 0x62)

    # 10.1.1.0/24 sits in the first entry and is the chain's second source
    source = placer.slot(0x0A010100, 24)
    bench.expect_at(Table.R4, *source, items[24], "10.1.1.0/24")
    bench.expect_at(Table.R4, *placer.slot(0x0A010000, 16), items[16], "10.1.0.0/16")
    items[24] = await bench.route_add(Table.R4, 0x0A010100, 24, 0x3B, moves=0, inject=INJECT_SHADOW_CORRECTABLE)
    outcome = placer.insert(0x0A010180, 25)
    if move_count(outcome) != 2 or outcome.ops[1].src != 0:
        raise TestbenchError(f"placement rules give {[str(op) for op in outcome.ops]} for 10.1.1.128/25")

    new = bench.route_item(Table.R4, 0x0A010180, 25, 0x4A)
    bench.focus = [(Table.R4, new)]
    await upset(bench, route_insert(bench.next_tag(), Table.R4, 25, VRF, 0x0A010180, 0x4A), source, 1,
                "route insert")
    bench.expect_places(Table.R4, banks, items[24], 1, "10.1.1.0/24")
    bench.expect_places(Table.R4, banks, items[16], 2, "10.1.0.0/16")
    bench.expect_places(Table.R4, banks, items[8], 1, "10.0.0.0/8")
    bench.expect_places(Table.R4, banks, new, 0, "10.1.1.128/25")
    await frozen_route_checks(bench, "the route insert", (0x0A000000, 8), leave=4)


async def frozen_route_checks(bench, what, present, leave=None):
    address, length = present
    refusals = [
        (route_insert(bench.next_tag(), Table.R4, 8, VRF, 0x2A000000, 0x5A), "new route"),
        (route_insert(bench.next_tag(), Table.R4, length, VRF, address, 0x5B), "next hop rewrite"),
        (route_delete(bench.next_tag(), Table.R4, length, VRF, address), "ROUTE_DELETE"),
        (bench.route_query(Table.R4, address, length, clear=True), "HIT_QUERY"),
        (bank_move(bench.next_tag(), 7, Table.R4, 1), "BANK_MOVE joining"),
    ]
    if leave is not None:
        refusals.append((bank_move(bench.next_tag(), leave, DEST_NONE), "BANK_MOVE leaving"))
    await expect_frozen(bench, Table.R4, refusals, (Table.R4, Table.R6), what)
    await bench.expect(route_insert(bench.next_tag(), Table.R4, 33, VRF, 0, 0x5C), Status.MALFORMED, 4,
                       what="ROUTE_INSERT of length 33 on frozen R4")

    # The engine's other table keeps working
    bench.focus = []
    bench.traffic()
    await bench.route_add(Table.R6, 0x20010DB8ABCD0001 << 64, 64, 0x63)
    await bench.route_remove(Table.R6, 0x20010DB8ABCD << 80, 48)
    await bench.route_add(Table.R6, 0x20010DB8 << 96, 32, 0x64, moves=0)
    await bench.cycles(40)
    await bench.close()


def ripple_routes():
    """Inserted in this order they leave 96.0.0.0/3 first and the chain of 128/6, /5, /4 after it."""
    return [(0x60000000, 3, 0x11), (0x80000000, 4, 0x12), (0x80000000, 3, 0x13), (0x80000000, 1, 0x14),
            (0x80000000, 5, 0x15), (0x80000000, 6, 0x16)]


@cocotb.test(timeout_time=1500, timeout_unit="us")
async def upset_route_delete(dut):
    """A route delete whose ripple's second source turns uncorrectable after its check freezes R4."""
    bench = await Bench.start(dut, seed=83)
    banks = [3, 4, 8]
    await bench.manage(Table.R4, banks)
    await bench.manage(Table.R6, [6])
    placer = Placer(Table.R4, banks, bench.config)
    items = {}
    for address, length, hop in ripple_routes():
        items[length, address] = await bench.route_add(Table.R4, address, length, hop,
                                                        moves=move_count(placer.insert(address, length)))
    await bench.route_add(Table.R6, 0x20010DB8 << 96, 32, 0x61, moves=0)
    await bench.route_add(Table.R6, 0x20010DB8ABCD << 80, 48, 0x62)
    for (length, address), item in items.items():
        bench.expect_at(Table.R4, *placer.slot(address, length), item, f"{address:x}/{length}")

    # The ripple moves 128/6, 128/5 and 128/4 up by one entry
    source = placer.slot(0x80000000, 5)
    items[5, 0x80000000] = await bench.route_add(Table.R4, 0x80000000, 5, 0x25, moves=0,
                                                 inject=INJECT_SHADOW_CORRECTABLE)
    outcome = placer.delete(0x60000000, 3)
    moves = [op for op in outcome.ops if op.kind == MOVE]
    if len(moves) < 3 or moves[1].src != source[1]:
        raise TestbenchError(f"placement rules give {[str(op) for op in outcome.ops]} for the delete")

    bench.focus = [(Table.R4, items[3, 0x60000000])]
    bench.contents.items[Table.R4].pop((0x60000000, 3))
    bench.aims.remove((Table.R4, items[3, 0x60000000]))
    record = await upset(bench, route_delete(bench.next_tag(), Table.R4, 3, VRF, 0x60000000), source, 1,
                         "route delete")
    bench.change(bench.index_at(record.accept_cycle - SEARCH_LEAD), bench.index_of(record.seen.commit_seq))
    bench.expect_places(Table.R4, banks, items[6, 0x80000000], 2, "128.0.0.0/6")
    for length in (5, 4, 3, 1):
        bench.expect_places(Table.R4, banks, items[length, 0x80000000], 1, f"128.0.0.0/{length}")
    bench.expect_places(Table.R4, banks, items[3, 0x60000000], 0, "96.0.0.0/3")
    await frozen_route_checks(bench, "the route delete", (0x80000000, 1), leave=4)


async def a6_rules(bench, inject):
    await bench.manage(Table.A6, [3])
    await bench.manage(Table.A4, [6])
    rules = {
        0x300: await bench.acl_add(Table.A6, 0x300, 0, 0x030000, moves=0),
        0x301: await bench.acl_add(Table.A6, 0x301, 1, 0x030001, moves=0, inject=inject),
    }
    for rule_id in (0x302, 0x303, 0x304):
        rules[rule_id] = await bench.acl_add(Table.A6, rule_id, 63, 0x030000 | rule_id, moves=0)
    await bench.acl_add(Table.A4, 0x401, 7, 0x040001, moves=0)
    await bench.acl_add(Table.A4, 0x402, 50, 0x040002, moves=0)
    last = bench.config.bank_rows - 4
    for rule_id, row in ((0x300, 0), (0x301, 4), (0x302, last), (0x303, last - 4), (0x304, last - 8)):
        bench.expect_at(Table.A6, 3, row, rules[rule_id], f"rule 0x{rule_id:03x}")
    return rules


@cocotb.test(timeout_time=1500, timeout_unit="us")
async def upset_bank_move_slide(dut):
    """A BANK_MOVE whose second slide source turns uncorrectable after its check freezes A6."""
    bench = await Bench.start(dut, seed=84)
    rules = await a6_rules(bench, INJECT_SHADOW_CORRECTABLE)

    # Two rules before the pool and three after it, so bank 5 goes first and rows 0 and 4 slide up
    await upset(bench, bank_move(bench.next_tag(), 5, Table.A6, 1), (3, 4), 1, "BANK_MOVE")
    bench.map[5] = (Table.A6, 0)
    bench.map[3] = (Table.A6, 1)
    places = bench.expect_places(Table.A6, [3, 5], rules[0x300], 1, "rule 0x300")
    if places and places[0] != (5, 0):
        bench.error(f"rule 0x300 held at {places[0]} after its slide, expected bank 5 row 0")
    for rule_id in (0x301, 0x302, 0x303, 0x304):
        bench.expect_places(Table.A6, [3, 5], rules[rule_id], 1, f"rule 0x{rule_id:03x}")

    refusals = [
        (bench.acl_command(Table.A6, 0x305, bench.acl_item(Table.A6, 0x305, 9, 0x030005)), "new rule"),
        (acl_delete(bench.next_tag(), Table.A6, 0x302), "ACL_DELETE"),
        (hit_query_rule(bench.next_tag(), Table.A6, 0x300), "HIT_QUERY"),
        (bank_move(bench.next_tag(), 7, Table.A6, 0), "BANK_MOVE joining"),
    ]
    await expect_frozen(bench, Table.A6, refusals, (Table.A4, Table.A6), "the BANK_MOVE")

    bench.traffic()
    await bench.acl_add(Table.A4, 0x403, 2, 0x040003, moves=1)
    await bench.acl_remove(Table.A4, 0x401, moves=0)
    await bench.cycles(40)
    await bench.close()


@cocotb.test(timeout_time=1500, timeout_unit="us")
async def upset_bank_move_down_slide(dut):
    """A BANK_MOVE sliding R4 routes down whose second source turns uncorrectable after its check freezes R4."""
    bench = await Bench.start(dut, seed=88)
    await bench.manage(Table.R4, [3])
    await bench.manage(Table.R6, [6])
    placer = Placer(Table.R4, [3], bench.config)
    items = await build_pairs(bench, 3, {("parent", 1): INJECT_SHADOW_CORRECTABLE}, placer)
    for index in range(2):
        address = 0x1E000000 | index << 16
        items["single", index] = await bench.route_add(Table.R4, address, 16, 0x30000 | index,
                                                       moves=move_count(placer.insert(address, 16)))
    await bench.route_add(Table.R6, 0x20010DB8 << 96, 32, 0x61, moves=0)
    await bench.route_add(Table.R6, 0x20010DB8ABCD << 80, 48, 0x62)

    # Five routes before the pool and three after it, so bank 5 goes last and the top three rows slide down
    top = bench.config.bank_rows - 1
    await upset(bench, bank_move(bench.next_tag(), 5, Table.R4, 0), (3, top - 1), 1, "BANK_MOVE")
    bench.map[5] = (Table.R4, 1)
    places = bench.expect_places(Table.R4, [3, 5], items["parent", 0], 1, "parent route 0")
    if places and places[0] != (5, top):
        bench.error(f"parent route 0 held at {places[0]} after its slide, expected bank 5 row {top}")
    for name, index in items:
        bench.expect_places(Table.R4, [3, 5], items[name, index], 1, f"{name} route {index}")
    await frozen_route_checks(bench, "the BANK_MOVE", (0x14000000, 16))


@cocotb.test(timeout_time=1500, timeout_unit="us")
async def bank_move_bad_source(dut):
    """A slide source already uncorrectable fails the BANK_MOVE before the switch, and nothing freezes."""
    bench = await Bench.start(dut, seed=85)
    rules = await a6_rules(bench, INJECT_SHADOW_UNCORRECTABLE)
    await bench.write(Reg.IRQ_STATUS, ALL_CAUSES)
    writes = len(bench.mirror.writes)
    bench.traffic()
    await bench.expect(bank_move(bench.next_tag(), 5, Table.A6, 0), Status.SHADOW_ERROR, slot_id(3, 4), 0,
                       what="BANK_MOVE over an uncorrectable slide source")
    await bench.cycles(30)
    bench.stop_traffic()
    await bench.quiet()
    if len(bench.mirror.writes) != writes:
        bench.error(f"the failed BANK_MOVE wrote {len(bench.mirror.writes) - writes} bank groups")
    await bench.expect_bank_map("after the failed BANK_MOVE ")
    await bench.expect_register(Reg.TABLE_MODES, 1 << Table.A4 | 1 << Table.A6, "after the failed BANK_MOVE ")
    await bench.expect_register(Reg.SHADOW_ERR_CNT, 1, "after the failed BANK_MOVE ")
    await bench.expect_register(Reg.SHADOW_ERR_SLOT, SLOT_VALID | slot_id(3, 4), "after the failed BANK_MOVE ")
    await bench.expect_register(Reg.IRQ_STATUS, 1 << Cause.SHADOW_UNCORRECTABLE | 1 << Cause.COMMAND_ERROR,
                                "after the failed BANK_MOVE ")
    await bench.expect_register(Reg.CMD_ERR_CNT, 1, "after the failed BANK_MOVE ")
    await bench.expect_valid_counts("after the failed BANK_MOVE ")

    # Still open to updates and to a BANK_MOVE whose slides avoid the bad word
    bench.traffic()
    await bench.acl_add(Table.A6, 0x305, 5, 0x030005, moves=0)
    await bench.acl_remove(Table.A6, 0x304, moves=0)
    record = await bench.expect(bank_move(bench.next_tag(), 5, Table.A6, 0), moves=2,
                                what="BANK_MOVE sliding the class 63 rules down")
    bench.map[5] = (Table.A6, 1)
    await bench.acl_remove(Table.A6, 0x302, moves=1)
    await bench.cycles(40)
    bench.stop_traffic()
    await bench.quiet()
    await bench.expect_bank_map("after the second BANK_MOVE ")
    bench.expect_places(Table.A6, [3, 5], rules[0x303], 1, "rule 0x303")
    place = bench.mirror.places([3, 5], Table.A6, rules[0x303])
    row = bench.config.bank_rows - 4
    if place and place[0] != (5, row):
        bench.error(f"rule 0x303 held at {place[0]}, expected bank 5 row {row} after its slide and the delete")
    await bench.expect_register(Reg.TABLE_MODES, 1 << Table.A4 | 1 << Table.A6, "after the second BANK_MOVE ")
    bench.log.info("BANK_MOVE with two slides completed with commit %d", record.seen.commit_seq)
    await bench.close()


# REPAIRS MEETING SLIDES

def pair_routes(count):
    """Children fill the entries before the pool, their parents the entries after it."""
    for index in range(count):
        child = (0x14000100 | index << 16, 24, 0x10000 | index)
        parent = (0x14000000 | index << 16, 16, 0x20000 | index)
        yield index, child, parent


async def build_pairs(bench, count, plant=None, placer=None):
    plant = plant or {}
    items = {}
    placer = placer or Placer(Table.R4, [3], bench.config)
    for index, child, parent in pair_routes(count):
        for name, (address, length, hop) in (("child", child), ("parent", parent)):
            inject = plant.get((name, index), 0)
            outcome = placer.insert(address, length)
            items[name, index] = await bench.route_add(Table.R4, address, length, hop,
                                                       moves=move_count(outcome), inject=inject)
    for index in (0, count - 1):
        bench.expect_at(Table.R4, 3, index, items["child", index], f"child route {index}")
        bench.expect_at(Table.R4, 3, bench.config.bank_rows - 1 - index, items["parent", index],
                              f"parent route {index}")
    return items


@cocotb.test(timeout_time=2500, timeout_unit="us")
async def repairs_meet_slides(dut):
    """Parity repairs and associated-data refreshes of R4 entries that slides are copying, under traffic."""
    bench = await Bench.start(dut, seed=86, scrub=SHADOW_SWEEP)

    # 100 pairs at 256 rows a bank, fewer on smaller builds, with the refreshed children (all odd)
    # spread over the slides as at the release size
    count = min(100, bench.config.bank_rows // 2 - 2)
    refreshed = tuple(row * count // 100 | 1 for row in (31, 51, 71, 91))
    plant = {("child", index): INJECT_PARITY for index in range(0, count, 2)}
    plant.update({("child", index): INJECT_AD_CORRECTABLE for index in refreshed})
    await bench.manage(Table.R4, [3])
    items = await build_pairs(bench, count, plant)
    faulty = [items["child", index] for index in refreshed]
    for item in faulty:
        bench.aims.remove((Table.R4, item))
    await bench.write(Reg.IRQ_STATUS, ALL_CAUSES)

    # Aim at a refreshed child from a few slides before its own until it has slid. The leads
    # differ so that the refreshes land before, during and after the copies of their rows.
    leads = dict(zip(refreshed, (24, 12, 6, 2) if count == 100 else (4, 3, 2, 1)))

    def steer(write):
        if write.bank != 5:
            return
        for index, item in zip(refreshed, faulty):
            if write.row == index - leads[index]:
                bench.focus.append((Table.R4, item))
            elif write.row == index and (Table.R4, item) in bench.focus:
                bench.focus.remove((Table.R4, item))

    bench.mirror.listeners.append(steer)
    bench.focus_share = 0.7
    bench.traffic()
    await bench.cycles(30)
    start = len(bench.mirror.writes)
    await bench.write(Reg.SCRUB_CTRL, BOTH_SWEEPS)
    record = await bench.expect(bank_move(bench.next_tag(), 5, Table.R4, 0), moves=count,
                                what=f"BANK_MOVE sliding {count} routes up")
    bench.map[5] = (Table.R4, 0)
    bench.map[3] = (Table.R4, 1)
    await bench.cycles(200)
    bench.stop_traffic()
    bench.mirror.listeners.remove(steer)
    bench.focus = []
    await bench.quiet()

    # Repairs during the slides, the writes of sliding rows other than their retirements
    writes = bench.mirror.writes[start:]
    slides = [w for w in writes if w.bank == 5]
    window = (slides[0].cycle, slides[-1].cycle) if slides else (0, -1)
    retirements = {}
    repairs = []
    for write in writes:
        if write.bank != 3 or write.row >= count or not window[0] <= write.cycle <= window[1]:
            continue
        if not write.valid and write.row not in retirements:
            retirements[write.row] = write
        else:
            repairs.append(write)
    bench.log.info("%d slides from cycle %d to %d, %d repair writes of sliding rows among them (rows %s)",
                   len(slides), window[0], window[1], len(repairs), sorted({w.row for w in repairs}))
    for index in refreshed:
        moved = [w.cycle for w in slides if w.row == index]
        rows = [(w.cycle, w.valid) for w in writes if w.bank == 3 and w.row == index]
        bench.log.info("child %d: slide write in cycle %s, writes of its old row (cycle, valid) %s", index, moved, rows)
    if not repairs:
        bench.error("no repair of a sliding row executed while the slides ran")

    await bench.expect_bank_map("after the BANK_MOVE ")
    await bench.expect_valid_counts("after the BANK_MOVE ")
    for name, index in items:
        bench.expect_places(Table.R4, [3, 5], items[name, index], 1, f"{name} route {index}")

    # Each planted fault counted at most once, at its old slot
    parity_rows = {index for (_, index), inject in plant.items() if inject == INJECT_PARITY}
    parity, _ = await bench.read(Reg.PARITY_ERR_CNT)
    parity_slot, _ = await bench.read(Reg.PARITY_ERR_SLOT)
    if parity > len(parity_rows):
        bench.error(f"PARITY_ERR_CNT {parity} with {len(parity_rows)} parity errors planted")
    if parity and (parity_slot >> 8 & 0xFF != 3 or parity_slot & 0xFF not in parity_rows or not parity_slot >> 31):
        bench.error(f"PARITY_ERR_SLOT 0x{parity_slot:08x} names no planted row")
    hops = {item.data for item in faulty}
    seen = sum(1 for r in bench.lookups if r.result is not None and r.result >> 60 & 1
               and (r.result >> 16) & ones(20) in hops)
    corrected, _ = await bench.read(Reg.AD_CORR_CNT)
    ad_slot, _ = await bench.read(Reg.AD_ERR_SLOT)
    if not 1 <= corrected <= seen:
        bench.error(f"AD_CORR_CNT {corrected} with {seen} lookups won by the planted entries")
    if ad_slot >> 31 != 1 or ad_slot >> 8 & 0xFF != 3 or ad_slot & 0xFF not in refreshed:
        bench.error(f"AD_ERR_SLOT 0x{ad_slot:08x} names no planted row")
    await bench.expect_register(Reg.AD_UNCORR_CNT, 0)
    status = 1 << Cause.AD_CORRECTED | (1 << Cause.SCRUB_PARITY if parity else 0)
    await bench.expect_register(Reg.IRQ_STATUS, status, "after the BANK_MOVE ")
    bench.log.info("%d parity repairs, %d corrected associated-data reads over %d lookups of the planted entries",
                   parity, corrected, seen)

    # No fault left behind
    bench.aims = [aim for aim in bench.aims if aim[1] not in faulty]
    for item in faulty:
        for _ in range(10):
            bench.lookup(bench.header(Table.R4, item), PROFILE_R4)
    await bench.quiet()
    await bench.cycles(bench.config.scrub_bound + REPAIR_MARGIN)
    await bench.expect_register(Reg.PARITY_ERR_CNT, parity, "a sweep after the BANK_MOVE ")
    await bench.expect_register(Reg.AD_CORR_CNT, corrected, "after lookups of the moved copies ")

    # The table keeps working after the renumber
    bench.traffic()
    await bench.route_remove(Table.R4, 0x14000000 | (count - 1) << 16, 16, moves=0)
    await bench.route_add(Table.R4, 0x15000000, 8, 0x30000, moves=0)
    bench.expect_at(Table.R4, 5, count, bench.contents.items[Table.R4][0x15000000, 8], "15.0.0.0/8")
    bench.log.info("BANK_MOVE committed at %d", record.seen.commit_seq)
    await bench.close()


# RESET INSIDE A BANK MOVE

async def first_accesses_after_reset(bench, phase, **options):
    header = bench.builder.random_header()
    first = {}

    def offer():
        bench.lookup(header, 0)
        first["command"] = bench.send_command(table_mode(0x77, Table.R4, True))
        first["read"] = cocotb.start_soon(bench.read(Reg.ID))

    await bench.restart(before_release=offer, **options)
    command, read_task = first["command"], first["read"]

    await bench.wait_until(lambda: bench.req_count > 0, 16, "first request")
    if bench.lookups[0].cycle != bench.e3_cycle:
        bench.error(f"{phase}: first request taken in cycle {bench.lookups[0].cycle}, E3 is {bench.e3_cycle}")
    value, resp = await read_task
    if (value, resp) != (ID_VALUE, 0):
        bench.error(f"{phase}: first read of ID gave 0x{value:08x} response {resp}")
    first_read = next(read for read in bench.reads if read.addr == Reg.ID)
    if first_read.ar_cycle < bench.e3_cycle:
        bench.error(f"{phase}: first read taken in cycle {first_read.ar_cycle}, before E3 ({bench.e3_cycle})")

    last_busy = None
    while not command.done.is_set():
        value, _ = await bench.read(Reg.STATUS)
        if not value & 1:
            last_busy = bench.reads[-1].ar_cycle
        if bench.cycle - bench.e3_cycle > INIT_BOUND + 200:
            break
    await bench.wait_command(command)
    bench.judge(command, Status.OK, what=f"{phase}: first command")
    if last_busy is not None and command.accept_cycle <= last_busy:
        bench.error(f"{phase}: command accepted in cycle {command.accept_cycle} while STATUS showed init busy")
    await bench.wait_init()

    # Empty, with R4 managed by the first command
    await bench.expect_register(Reg.TABLE_MODES, 1 << Table.R4, f"{phase}: ")
    await bench.expect_bank_map(f"{phase}: ")
    for bank in range(bench.config.num_banks):
        await bench.expect_register(Reg.VALID_COUNT + 4 * bank, 0, f"{phase}: ")
    for addr in (Reg.SHADOW_ERR_CNT, Reg.CMD_ERR_CNT, Reg.IRQ_STATUS, Reg.ERR_INJECT, Reg.PARITY_ERR_CNT):
        await bench.expect_register(addr, 0, f"{phase}: ")
    await bench.expect_register(Reg.SCRUB_CTRL, BOTH_SWEEPS, f"{phase}: ")
    await bench.configure(BOTH_SWEEPS)


@cocotb.test(timeout_time=2500, timeout_unit="us")
async def reset_inside_bank_move(dut):
    """Reset during the checks, the slides and the renumber of a BANK_MOVE, then the first access on each port."""
    bench = await Bench.start(dut, seed=87, scrub=BOTH_SWEEPS)
    count = min(40, bench.config.bank_rows // 2 - 4)
    await bench.expect(table_mode(bench.next_tag(), Table.R4, True), what="TABLE_MODE R4")
    for phase, delay in (("checks", 0.7), ("slides", 1.9), ("renumber", 0.1)):
        await bench.manage(Table.R4, [3], mode=False)
        await build_pairs(bench, count)
        bench.traffic()
        await bench.cycles(20)
        writes = len(bench.mirror.writes)
        changes = len(bench.changes)
        record = bench.send_command(bank_move(bench.next_tag(), 5, Table.R4, 0))

        def slides():
            return [w for w in bench.mirror.writes[writes:] if w.bank == 5]

        def risen(name):
            return [cycle for cycle, net, value in bench.changes[changes:] if net == name and value == 1]

        def ended(what):
            if record.done.is_set():
                raise TestbenchError(f"the BANK_MOVE completed ({record.seen.describe()}) before {what}")

        if phase == "checks":
            await bench.wait_until(lambda: record.accept_cycle is not None, 2000, "BANK_MOVE accepted")
            await bench.cycles(8)
            if slides() or risen("bankmap_cmd_move_done"):
                bench.error(f"the map switched within 8 cycles of the BANK_MOVE, before its {count} checks")
            ended("the reset in its checks")
        elif phase == "slides":
            await bench.wait_until(lambda: len(slides()) >= count // 2 or record.done.is_set(), 4000,
                                   "half of the slides")
            ended("half of its slides")
        else:
            await bench.wait_until(lambda: risen("cao_cmd_renumber_busy") or record.done.is_set(), 4000,
                                   "the route engine's renumber")
            ended("its renumber")
            await bench.cycles(2)
            if not bench.level(bench.dut.cao_cmd_renumber_busy):
                bench.log.warning("the renumber lasted under 2 cycles, so the reset followed it")
        bench.log.info("reset in the %s, %d cycles after the last beat: %d slides written", phase,
                       bench.cycle - record.accept_cycle, len(slides()))
        await first_accesses_after_reset(bench, f"reset in the {phase}", hold=3, assert_delay_ns=delay)

    # From empty, a BANK_MOVE runs to its end
    await bench.manage(Table.R4, [3], mode=False)
    items = await build_pairs(bench, count)
    bench.traffic()
    await bench.cycles(20)
    writes = len(bench.mirror.writes)
    changes = len(bench.changes)
    record = await bench.expect(bank_move(bench.next_tag(), 5, Table.R4, 0), moves=count,
                                what="BANK_MOVE after the resets")
    slides = [w.cycle for w in bench.mirror.writes[writes:] if w.bank in (3, 5)]
    bench.log.info("BANK_MOVE of %d slides: last beat in cycle %d, unit nets %s, slide writes from %s to %s, "
                   "completion in %d", count, record.accept_cycle, bench.changes[changes:], slides[:1], slides[-1:],
                   record.cpl_cycle)
    bench.map[5] = (Table.R4, 0)
    bench.map[3] = (Table.R4, 1)
    await bench.cycles(60)
    bench.stop_traffic()
    await bench.quiet()
    await bench.expect_bank_map("after the last BANK_MOVE ")
    await bench.expect_valid_counts("after the last BANK_MOVE ")
    for name, index in items:
        bench.expect_places(Table.R4, [3, 5], items[name, index], 1, f"{name} route {index}")
    await bench.close()
