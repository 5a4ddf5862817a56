from dataclasses import dataclass, field

from bankmap.bankmap_model import DEST_NONE, BankMapModel

BEAT_W = 128
ROW_W = 80
MAX_GROUP = 4
MAX_BEATS = 7
NUM_CLASSES = 64

OP_ROUTE_INSERT = 0x01
OP_ROUTE_DELETE = 0x02
OP_ACL_INSERT = 0x03
OP_ACL_DELETE = 0x04
OP_SLOT_WRITE = 0x05
OP_BANK_MOVE = 0x06
OP_TABLE_MODE = 0x07
OP_HIT_QUERY = 0x08
OPCODES = range(OP_ROUTE_INSERT, OP_HIT_QUERY + 1)
ROUTE_OPS = (OP_ROUTE_INSERT, OP_ROUTE_DELETE)
ACL_OPS = (OP_ACL_INSERT, OP_ACL_DELETE)
SLOT_OPS = (OP_SLOT_WRITE, OP_HIT_QUERY)
UPDATE_OPS = ROUTE_OPS + ACL_OPS + (OP_SLOT_WRITE,)

ST_OK = 0x00
ST_TABLE_FULL = 0x01
ST_KEY_MISSING = 0x02
ST_MALFORMED = 0x03
ST_SHADOW_ERROR = 0x04

R4, R6, A4, A6 = 0, 1, 2, 3
TABLE_NAMES = ("R4", "R6", "A4", "A6")
ROWS_PER_ENTRY = {R4: 1, R6: 2, A4: 2, A6: 4}
WIDTH_LOG2 = {R4: 0, R6: 1, A4: 1, A6: 2}

ROUTE_TABLES = (R4, R6)
ACL_TABLES = (A4, A6)
DETAIL_FREEZES = 1 << 16  # SHADOW_ERROR of the command that froze its table
DETAIL_FROZEN = 1 << 17  # refused because the table is frozen
VRF_W = 12
V4_ADDR_W = 32
V6_ADDR_W = 128
ROUTE_KEY_W = 2 * 80  # route key of a lookup, VRF first
ROUTE_TRIE_W = VRF_W + V6_ADDR_W
NEXT_HOP_W = 20
AD_DATA_W = 24  # next hop or action
CNT_ID_W = 12
AD_W = CNT_ID_W + AD_DATA_W  # counter id above the data

# Slot operation codes of the writer port
SOP_WRITE = 0
SOP_MOVE = 1
SOP_INVALIDATE = 2
SOP_CHECK = 5
SOP_HIT_QUERY = 6
ENGINE_SOPS = (SOP_WRITE, SOP_MOVE, SOP_INVALIDATE, SOP_CHECK, SOP_HIT_QUERY)
SOP_OK = 0
SOP_SHADOW_ERR = 1
SOP_SKIPPED = 2


def bits(word, lo, width):
    return (word >> lo) & ((1 << width) - 1)


def put(word, lo, width, value):
    assert 0 <= value < (1 << width), (lo, width, value)
    return word | (value << lo)


def value_beat_count(table):
    # Beats that carry W = 80 x rows bits
    return (ROW_W * ROWS_PER_ENTRY[table] + BEAT_W - 1) // BEAT_W


def ternary_beats(table, value, mask):
    count = value_beat_count(table)
    beat_mask = (1 << BEAT_W) - 1
    values = [(value >> (BEAT_W * i)) & beat_mask for i in range(count)]
    masks = [(mask >> (BEAT_W * i)) & beat_mask for i in range(count)]
    return values + masks


# COMMAND BUILDERS
def beat0(opcode, tag, table=0):
    word = put(0, 0, 8, opcode)
    word = put(word, 16, 16, tag)
    return put(word, 32, 2, table)


def slot_write(tag, table, bank, row, valid, ad, value=0, mask=0, counter_id=0):
    word = beat0(OP_SLOT_WRITE, tag, table)
    word = put(word, 40, 4, bank)
    word = put(word, 48, 8, row)
    word = put(word, 63, 1, valid)
    word = put(word, 64, AD_DATA_W, ad)
    word = put(word, 96, CNT_ID_W, counter_id)
    return [word] + ternary_beats(table, value, mask)


def bank_move(tag, bank, dest, rank, table=0):
    word = beat0(OP_BANK_MOVE, tag, table)
    word = put(word, 40, 4, bank)
    word = put(word, 48, 3, dest)
    return [put(word, 56, 4, rank)]


def table_mode(tag, table, managed):
    return [put(beat0(OP_TABLE_MODE, tag, table), 40, 1, managed)]


def hit_query(tag, table, bank, row, clear, beat1=0):
    word = beat0(OP_HIT_QUERY, tag, table)
    word = put(word, 40, 4, bank)
    word = put(word, 48, 8, row)
    word = put(word, 63, 1, clear)
    return [word, beat1]


def rule_query(tag, table, rule_id, clear, beat1=0):
    # HIT_QUERY of a managed ACL table names the rule
    word = beat0(OP_HIT_QUERY, tag, table)
    word = put(word, 48, 12, rule_id)
    word = put(word, 63, 1, clear)
    return [word, beat1]


def route_command(opcode, tag, table, prefix_len, vrf, address, next_hop=0, counter_id=0):
    word = beat0(opcode, tag, table)
    word = put(word, 40, 8, prefix_len)
    word = put(word, 48, 12, vrf)
    if opcode == OP_ROUTE_INSERT:
        word = put(word, 64, NEXT_HOP_W, next_hop)
        word = put(word, 96, CNT_ID_W, counter_id)
    return [word, address]


def acl_insert(tag, table, rule_class, rule_id, action, value, mask, value_table=None,
               reserved_id=0):
    # reserved_id fills beat 0 [107:96], which ACL_INSERT ignores
    word = beat0(OP_ACL_INSERT, tag, table)
    word = put(word, 40, 8, rule_class)
    word = put(word, 48, 12, rule_id)
    word = put(word, 64, AD_DATA_W, action)
    word = put(word, 96, CNT_ID_W, reserved_id)
    return [word] + ternary_beats(table if value_table is None else value_table, value, mask)


def acl_delete(tag, table, rule_id):
    return [put(beat0(OP_ACL_DELETE, tag, table), 48, 12, rule_id)]


def route_query(tag, table, prefix_len, vrf, address, clear):
    # HIT_QUERY of a managed route table names the route
    word = beat0(OP_HIT_QUERY, tag, table)
    word = put(word, 40, 8, prefix_len)
    word = put(word, 48, 12, vrf)
    word = put(word, 63, 1, clear)
    return [word, address]


def address_bits(table):
    return V6_ADDR_W if table == R6 else V4_ADDR_W


def route_key(table, vrf, address):
    # {VRF, address left aligned in 128 bits}; an R4 address takes [127:96]
    width = address_bits(table)
    aligned = bits(address, 0, width) << (V6_ADDR_W - width)
    return vrf << V6_ADDR_W | aligned


def route_rows(table, prefix_len, vrf, address):
    # x and y of a route entry: the value and mask laid out as the route key,
    # group row 0 holding the top 80 bits
    key = route_key(table, vrf, address) << (ROUTE_KEY_W - ROUTE_TRIE_W)
    prefix = ((1 << prefix_len) - 1) << (V6_ADDR_W - prefix_len)
    mask = (((1 << VRF_W) - 1) << V6_ADDR_W | prefix) << (ROUTE_KEY_W - ROUTE_TRIE_W)
    x = [0] * MAX_GROUP
    y = [0] * MAX_GROUP
    for i in range(ROWS_PER_ENTRY[table]):
        lo = ROUTE_KEY_W - ROW_W * (i + 1)
        v = bits(key, lo, ROW_W)
        m = bits(mask, lo, ROW_W)
        x[i] = v & m
        y[i] = ~v & m & ((1 << ROW_W) - 1)
    return x, y


def clean_ternary(table, rng, care=0.7):
    width = ROW_W * ROWS_PER_ENTRY[table]
    mask = 0
    for bit in range(width):
        if rng.random() < care:
            mask |= 1 << bit
    return rng.getrandbits(width) & mask, mask


# EXPECTED RESULTS
@dataclass
class SlotOp:
    op: int
    bank: int
    row: int
    width_log2: int
    valid: int = 0
    x: list = field(default_factory=lambda: [0] * MAX_GROUP)
    y: list = field(default_factory=lambda: [0] * MAX_GROUP)
    ad: int = 0
    hit_clear: int = 0


@dataclass
class MovePlan:
    # What the sequencer does for one BANK_MOVE: the sources it checks and
    # slides (bank, row) in order, the rank it asks for and the renumber of
    # each engine as {engine: (en, grow)} with bit 0 the R4 or A4 table.
    rank: int
    width_log2: int = 0
    sources: list = field(default_factory=list)
    slide_up: bool = True
    renumber: dict = field(default_factory=dict)
    check_error: int = None  # index of the source whose CHECK fails
    slide_error: int = None  # index of the slide whose MOVE fails
    switched: bool = True
    slides_done: int = 0
    exact_rank: bool = False  # the rank follows the pool, so it is asked for exactly

    def ops(self, bank):
        # Writer operations in issue order, as (op, src, dst, retire_moved, moved_to)
        result = [(SOP_CHECK, src, src, 0, None) for src in self.sources]
        if not self.switched:
            return result
        for index, (src_bank, row) in enumerate(self.sources):
            dst = (bank, row)
            result.append((SOP_MOVE, (src_bank, row), dst, 0, None))
            if index == self.slide_error:
                break
            result.append((SOP_INVALIDATE, None, (src_bank, row), 1, dst))
        return result


@dataclass
class Expect:
    opcode: int
    tag: int
    status: int
    detail: int
    op: SlotOp = None
    move: tuple = None  # (bank, dest, rank) as in the command
    kind: str = "none"
    engine: dict = None  # engine_cmd_t fields
    plan: MovePlan = None
    renumbered: int = 0  # bit t for table t
    modes: int = 0  # table modes once the command has completed
    frozen: int = 0  # frozen tables once the command has completed
    drop: int = None  # the table its engine forgets


def ternary_rows(beats, table):
    # x and y of every row, group row 0 holding the top 80 bits
    rows = ROWS_PER_ENTRY[table]
    count = value_beat_count(table)
    value = sum(beats[1 + i] << (BEAT_W * i) for i in range(count))
    mask = sum(beats[1 + count + i] << (BEAT_W * i) for i in range(count))
    width = ROW_W * rows
    x = [0] * MAX_GROUP
    y = [0] * MAX_GROUP
    for i in range(rows):
        lo = width - ROW_W * (i + 1)
        v = bits(value, lo, ROW_W)
        m = bits(mask, lo, ROW_W)
        x[i] = v & m
        y[i] = ~v & m & ((1 << ROW_W) - 1)
    return x, y


def expected_beats(opcode, table):
    if opcode in ROUTE_OPS or opcode == OP_HIT_QUERY:
        return 2
    if opcode in (OP_ACL_DELETE, OP_BANK_MOVE, OP_TABLE_MODE):
        return 1
    # ACL_INSERT on a route table has no documented count. We take the
    # count of the table's entry width, as for SLOT_WRITE.
    return 1 + 2 * value_beat_count(table)


class CmdModel:
    # The bank map, the valid rows, the modes and whether each ACL engine
    # table holds rules stand for the state that every earlier command left.

    def __init__(self, num_banks, bank_rows):
        self.num_banks = num_banks
        self.bank_rows = bank_rows
        self.bankmap = BankMapModel(num_banks)
        self.valid_rows = [set() for _ in range(num_banks)]
        self.managed = [False] * 4
        self.table_used = {R4: False, R6: False, A4: False, A6: False}
        self.frozen = set()
        # The engines' pool bounds [pool_first, pool_end) of each table
        self.pool = {table: (0, 0) for table in range(4)}

    def entries_per_bank(self, table):
        return self.bank_rows >> WIDTH_LOG2[table]

    def table_banks(self, table):
        return len(self.bankmap.order[table])

    def modes(self):
        return sum(1 << table for table in range(4) if self.managed[table])

    def frozen_mask(self):
        return sum(1 << table for table in self.frozen)

    def drops(self, beats):
        # TABLE_MODE raw is the way out of a freeze, banks and all.
        b0 = beats[0]
        return (bits(b0, 0, 8) == OP_TABLE_MODE and not bits(b0, 40, 1)
                and bits(b0, 32, 2) in self.frozen)

    def owner(self, bank):
        return self.bankmap.table_of(bank)

    def format_reasons(self, beats):
        b0 = beats[0]
        opcode = bits(b0, 0, 8)
        table = bits(b0, 32, 2)
        fail = set()
        if opcode not in OPCODES:
            return {1}
        if len(beats) != expected_beats(opcode, table):
            fail.add(2)
        is_route = opcode in ROUTE_OPS
        is_acl = opcode in ACL_OPS
        if (is_route and table in (A4, A6)) or (is_acl and table in (R4, R6)):
            fail.add(3)
        if is_route:
            length = bits(b0, 40, 8)
            family_bits = 128 if table == R6 else 32
            if length > family_bits:
                fail.add(4)
            elif len(beats) > 1:
                address = bits(beats[1], 0, family_bits)
                if address & ((1 << (family_bits - length)) - 1):
                    fail.add(5)
        check_care = opcode == OP_ACL_INSERT or (opcode == OP_SLOT_WRITE and bits(b0, 63, 1))
        if check_care and 2 not in fail:
            count = value_beat_count(table)
            width = ROW_W * ROWS_PER_ENTRY[table]
            value = sum(beats[1 + i] << (BEAT_W * i) for i in range(count))
            mask = sum(beats[1 + count + i] << (BEAT_W * i) for i in range(count))
            if value & ~mask & ((1 << width) - 1):
                fail.add(6)
        if opcode == OP_ACL_INSERT and bits(b0, 40, 8) >= NUM_CLASSES:
            fail.add(7)
        bank = bits(b0, 40, 4)
        if opcode == OP_SLOT_WRITE and self.slot_outside(b0):
            fail.add(8)
        if opcode == OP_BANK_MOVE:
            if bank >= self.num_banks:
                fail.add(8)
            if bits(b0, 48, 3) > DEST_NONE:
                fail.add(9)
        return fail

    def slot_outside(self, b0):
        table = bits(b0, 32, 2)
        bank = bits(b0, 40, 4)
        row = bits(b0, 48, 8)
        return bank >= self.num_banks or row >= self.bank_rows or row % ROWS_PER_ENTRY[table]

    def state_reasons(self, beats):
        # The form of HIT_QUERY follows the mode: a managed ACL table names a
        # rule, so the slot checks 8 and 11 belong to the raw form only.
        b0 = beats[0]
        opcode = bits(b0, 0, 8)
        table = bits(b0, 32, 2)
        bank = bits(b0, 40, 4)
        managed = self.managed[table]
        raw_slot = opcode == OP_SLOT_WRITE or (opcode == OP_HIT_QUERY and not managed)
        fail = set()
        if opcode == OP_HIT_QUERY and managed and table in ROUTE_TABLES:
            length = bits(b0, 40, 8)
            width = address_bits(table)
            if length > width:
                fail.add(4)
            elif bits(beats[1], 0, width) & ((1 << (width - length)) - 1):
                fail.add(5)
        if opcode == OP_HIT_QUERY and not managed and self.slot_outside(b0):
            fail.add(8)
        if (opcode == OP_SLOT_WRITE and managed) or (
                opcode in ROUTE_OPS + ACL_OPS and not managed):
            fail.add(10)
        if raw_slot and self.owner(bank) != table:
            fail.add(11)
        if opcode == OP_BANK_MOVE and self.valid_rows[bank]:
            fail.add(12)
        if (opcode == OP_TABLE_MODE and self.bankmap.owns_banks(table)
                and not self.drops(beats)):
            fail.add(13)
        return fail

    def refused_frozen(self, beats):
        b0 = beats[0]
        opcode = bits(b0, 0, 8)
        table = bits(b0, 32, 2)
        if opcode in ROUTE_OPS + ACL_OPS + (OP_HIT_QUERY,):
            return table in self.frozen
        if opcode == OP_BANK_MOVE:
            bank = bits(b0, 40, 4)
            return bool({self.owner(bank), bits(b0, 48, 3)} & self.frozen)
        return False

    def plan_move(self, bank, dest, rank):
        # The rank of the bank in its destination and the entries that slide
        # across it
        source = self.owner(bank)
        rank = min(rank, self.num_banks - 1)
        plan = MovePlan(rank)
        if dest == DEST_NONE:
            return self.plan_renumber(plan, source, None)
        plan.width_log2 = WIDTH_LOG2[dest]
        if not (self.managed[dest] and self.table_used[dest]):
            return self.plan_renumber(plan, source, dest)
        plan.exact_rank = True
        per_bank = self.entries_per_bank(dest)
        first, end = self.pool[dest]
        if source == dest:
            end -= per_bank
        low = -(-first // per_bank)
        high = end // per_bank
        if low <= high:
            plan.rank = min(max(rank, low), high)
            return self.plan_renumber(plan, source, dest)
        holder = first // per_bank
        up = first - holder * per_bank
        down = (holder + 1) * per_bank - end
        holder_bank = self.bankmap.order[dest][holder]
        if up <= down:
            plan.rank = holder
            indices = range(up)
        else:
            plan.rank = holder + 1
            plan.slide_up = False
            indices = range(per_bank - 1, end - holder * per_bank - 1, -1)
        plan.sources = [(holder_bank, index << plan.width_log2) for index in indices]
        return self.plan_renumber(plan, source, dest)

    def plan_renumber(self, plan, source, dest):
        # Managed tables that change size, as (en, grow) words of each engine
        changed = {}
        if source != dest:
            if source is not None and self.managed[source]:
                changed[source] = 0
            if dest is not None and dest != DEST_NONE and self.managed[dest]:
                changed[dest] = 1
        for engine, tables in (("cao", ROUTE_TABLES), ("plo", ACL_TABLES)):
            en = sum(1 << i for i, t in enumerate(tables) if t in changed)
            grow = sum(1 << i for i, t in enumerate(tables) if changed.get(t) == 1)
            if en:
                plan.renumber[engine] = (en, grow)
        return plan

    def renumbered_tables(self, plan):
        tables = []
        for engine, (en, _) in plan.renumber.items():
            group = ROUTE_TABLES if engine == "cao" else ACL_TABLES
            tables += [t for i, t in enumerate(group) if en >> i & 1]
        return tables

    def apply_move(self, bank, dest, plan, slides):
        self.bankmap.move(bank, dest, plan.rank)
        rows = 1 << plan.width_log2
        for src_bank, row in slides:
            span = range(row, row + rows)
            self.valid_rows[src_bank].difference_update(span)
            self.valid_rows[bank].update(span)
        for engine, (en, grow) in plan.renumber.items():
            group = ROUTE_TABLES if engine == "cao" else ACL_TABLES
            for index, table in enumerate(group):
                if en >> index & 1:
                    self.pool[table] = renumbered_pool(
                        self.pool[table], self.table_used[table], grow >> index & 1,
                        self.entries_per_bank(table), self.table_banks(table))

    def engine_fields(self, beats):
        # engine_cmd_t of a command for the engine of its table. Fields that
        # the opcode does not name are zero.
        b0 = beats[0]
        opcode = bits(b0, 0, 8)
        table = bits(b0, 32, 2)
        fields = {"opcode": opcode, "table_id": table, "acl_class": 0, "rule_id": 0,
                  "prefix_len": 0, "route_key": 0, "ad": 0, "hit_clear": 0,
                  "x": [0] * MAX_GROUP, "y": [0] * MAX_GROUP}
        if table in ROUTE_TABLES:
            length = bits(b0, 40, 8)
            vrf = bits(b0, 48, 12)
            fields["prefix_len"] = length
            fields["route_key"] = route_key(table, vrf, beats[1])
            if opcode == OP_ROUTE_INSERT:
                fields["ad"] = bits(b0, 96, CNT_ID_W) << AD_DATA_W | bits(b0, 64, NEXT_HOP_W)
                fields["x"], fields["y"] = route_rows(table, length, vrf, beats[1])
        else:
            fields["rule_id"] = bits(b0, 48, 12)
        if opcode == OP_ACL_INSERT:
            # A managed rule counts under its rule id.
            fields["acl_class"] = bits(b0, 40, 8)
            fields["ad"] = bits(b0, 48, CNT_ID_W) << AD_DATA_W | bits(b0, 64, AD_DATA_W)
            fields["x"], fields["y"] = ternary_rows(beats, table)
        if opcode == OP_HIT_QUERY:
            fields["hit_clear"] = bits(b0, 63, 1)
        return fields

    def execute(self, beats, faults=None):
        # Decide one command and apply its effect, as the next in order.
        faults = faults or {}
        b0 = beats[0]
        opcode = bits(b0, 0, 8)
        tag = bits(b0, 16, 16)
        table = bits(b0, 32, 2)
        # Format checks, then the freeze, then the state checks
        fail = self.format_reasons(beats)
        if not fail and self.refused_frozen(beats):
            return Expect(opcode, tag, ST_SHADOW_ERROR, DETAIL_FROZEN, kind="frozen",
                          modes=self.modes())
        if not fail:
            fail = self.state_reasons(beats)
        if fail:
            reason = min(fail)
            return Expect(opcode, tag, ST_MALFORMED, reason, kind="malformed",
                          modes=self.modes())
        bank = bits(b0, 40, 4)
        row = bits(b0, 48, 8)
        width_log2 = WIDTH_LOG2[table]
        rows = ROWS_PER_ENTRY[table]
        if opcode in ROUTE_OPS + ACL_OPS or (opcode == OP_HIT_QUERY and self.managed[table]):
            # Status, moves and hit come from the engine.
            return Expect(opcode, tag, None, None, kind="engine",
                          engine=self.engine_fields(beats), modes=self.modes())
        if opcode == OP_SLOT_WRITE:
            if bits(b0, 63, 1):
                op = SlotOp(SOP_WRITE, bank, row, width_log2, valid=(1 << rows) - 1,
                            ad=bits(b0, 96, CNT_ID_W) << AD_DATA_W | bits(b0, 64, AD_DATA_W))
                op.x, op.y = ternary_rows(beats, table)
                self.valid_rows[bank].update(range(row, row + rows))
            else:
                op = SlotOp(SOP_INVALIDATE, bank, row, width_log2)
                self.valid_rows[bank].difference_update(range(row, row + rows))
            return Expect(opcode, tag, ST_OK, 0, op=op, kind="op", modes=self.modes())
        if opcode == OP_HIT_QUERY:
            op = SlotOp(SOP_HIT_QUERY, bank, row, width_log2, hit_clear=bits(b0, 63, 1))
            return Expect(opcode, tag, ST_OK, 0, op=op, kind="op", modes=self.modes())
        if opcode == OP_BANK_MOVE:
            dest = bits(b0, 48, 3)
            rank = bits(b0, 56, 4)
            plan = self.plan_move(bank, dest, rank)
            plan.check_error = faults.get("check_error")
            plan.slide_error = faults.get("slide_error")
            expect = Expect(opcode, tag, ST_OK, 0, move=(bank, dest, plan.rank), kind="move",
                            plan=plan, modes=self.modes())
            if plan.check_error is not None:
                src_bank, row = plan.sources[plan.check_error]
                plan.switched = False
                expect.status, expect.detail = ST_SHADOW_ERROR, src_bank << 8 | row
                return expect
            slides = plan.sources
            if plan.slide_error is not None:
                src_bank, row = plan.sources[plan.slide_error]
                expect.status = ST_SHADOW_ERROR
                expect.detail = DETAIL_FREEZES | src_bank << 8 | row
                slides = plan.sources[:plan.slide_error]
                self.frozen.add(dest)
            plan.slides_done = len(slides)
            self.apply_move(bank, dest, plan, slides)
            expect.renumbered = sum(1 << t for t in self.renumbered_tables(plan))
            return expect
        if self.drops(beats):
            # The engine forgets the table, whose banks and rows stay.
            self.frozen.discard(table)
            self.managed[table] = False
            self.table_used[table] = False
            self.pool[table] = (0, 0)
            return Expect(opcode, tag, ST_OK, 0, kind="drop", drop=table, modes=self.modes())
        if opcode == OP_TABLE_MODE:
            self.managed[table] = bool(bits(b0, 40, 1))
        return Expect(opcode, tag, ST_OK, 0, modes=self.modes())


def renumbered_pool(pool, used, grow, per_bank, banks):
    # An empty table takes the whole new size as its pool, a table with
    # entries moves pool_end by one bank.
    if not used:
        return (0, banks * per_bank)
    first, end = pool
    return (first, end + per_bank if grow else end - per_bank)


# BIT LAYOUTS AT THE UNIT PORTS
def index_width(count):
    return max(1, (count - 1).bit_length())


class PortLayout:

    def __init__(self, num_banks, bank_rows):
        self.bank_w = index_width(num_banks)
        self.row_w = index_width(bank_rows)
        self.slot_w = self.bank_w + self.row_w
        # slot_op_t fields, most significant first
        self.op_fields = [("op", 4), ("dst", self.slot_w), ("src", self.slot_w),
                          ("width_log2", 2), ("valid", MAX_GROUP), ("x", MAX_GROUP * ROW_W),
                          ("y", MAX_GROUP * ROW_W), ("ad", AD_W), ("owner", 13),
                          ("hit_clear", 1), ("retire_moved", 1), ("moved_to", self.slot_w),
                          ("poison", 1)]

    def unpack_op(self, word):
        result = {}
        lo = 0
        for name, width in reversed(self.op_fields):
            result[name] = bits(word, lo, width)
            lo += width
        return result

    def op_width(self):
        return sum(width for _, width in self.op_fields)

    def pack_op(self, fields):
        word = 0
        for name, width in self.op_fields:
            word = put(word << width, 0, width, fields.get(name, 0))
        return word

    def pack_resp(self, status, stamp, hit, err_bank=0, err_row=0, owner=0, moved=0):
        slot = (err_bank << self.row_w) | err_row
        word = ((((status << 1 | moved) << 32 | stamp) << 1 | hit) << self.slot_w) | slot
        return word << 13 | owner

    def unpack_resp(self, word):
        return {"status": bits(word, 13 + self.slot_w + 34, 2),
                "moved": bits(word, 13 + self.slot_w + 33, 1),
                "stamp": bits(word, 13 + self.slot_w + 1, 32),
                "hit": bits(word, 13 + self.slot_w, 1),
                "err_slot": bits(word, 13, self.slot_w),
                "owner": bits(word, 0, 13)}

    def resp_width(self):
        return 2 + 1 + 32 + 1 + self.slot_w + 13

    def slot_fields(self, slot):
        return slot >> self.row_w, slot & ((1 << self.row_w) - 1)


# engine_cmd_t and engine_result_t, most significant field first
ENGINE_CMD_FIELDS = [("opcode", 8), ("table_id", 2), ("acl_class", 6), ("rule_id", 12),
                     ("prefix_len", 8), ("route_key", ROUTE_TRIE_W),
                     ("ad", AD_W), ("hit_clear", 1), ("x", MAX_GROUP * ROW_W),
                     ("y", MAX_GROUP * ROW_W)]
ENGINE_RESULT_FIELDS = [("status", 8), ("detail", 32), ("commit_seq", 32), ("moves", 16),
                        ("hit", 1)]


def pack_fields(layout, fields):
    word = 0
    for name, width in layout:
        value = fields[name]
        if isinstance(value, list):
            value = sum(row << (ROW_W * i) for i, row in enumerate(value))
        word = put(word << width, 0, width, value)
    return word


def unpack_fields(layout, word):
    result = {}
    lo = 0
    for name, width in reversed(layout):
        result[name] = bits(word, lo, width)
        lo += width
    return result


def layout_width(layout):
    return sum(width for _, width in layout)


def unpack_completion(word):
    return {
        "opcode": bits(word, 0, 8),
        "status": bits(word, 8, 8),
        "tag": bits(word, 16, 16),
        "commit_seq": bits(word, 32, 32),
        "moves": bits(word, 64, 16),
        "hit": bits(word, 80, 1),
        "reserved": bits(word, 81, 15),
        "detail": bits(word, 96, 32),
    }
