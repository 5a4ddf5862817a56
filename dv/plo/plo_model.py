from dataclasses import dataclass, field

# SIZES AND CODES
ROW_W = 80
ROW_MASK = (1 << ROW_W) - 1
MAX_GROUP = 4
AD_W = 36  # counter id above the action
OWNER_W = 13
RULE_ID_W = 12
PREFIX_LEN_W = 8
ROUTE_TRIE_W = 12 + 128  # VRF, then the address left aligned
NUM_RULES = 1 << RULE_ID_W
NUM_CLASSES = 64
HALF_CLASSES = NUM_CLASSES // 2
SEQ_W = 32
MOVE_CNT_W = 16

TBL_A4 = 2
TBL_A6 = 3
ACL_TABLES = (TBL_A4, TBL_A6)
TABLE_NAMES = {TBL_A4: "A4", TBL_A6: "A6"}
WIDTH_LOG2 = {TBL_A4: 1, TBL_A6: 2}

OP_ACL_INSERT = 0x03
OP_ACL_DELETE = 0x04
OP_HIT_QUERY = 0x08

ST_OK = 0x00
ST_TABLE_FULL = 0x01
ST_KEY_MISSING = 0x02
ST_MALFORMED = 0x03
ST_SHADOW_ERROR = 0x04
REASON_OTHER_CLASS = 14

SOP_WRITE = 0
SOP_MOVE = 1
SOP_INVALIDATE = 2
SOP_CHECK = 5
SOP_HIT_QUERY = 6
SOP_NAMES = {SOP_WRITE: "WRITE", SOP_MOVE: "MOVE", SOP_INVALIDATE: "INVALIDATE",
             SOP_CHECK: "CHECK", SOP_HIT_QUERY: "HIT_QUERY"}
SOP_OK = 0
SOP_SHADOW_ERR = 1
SOP_SKIPPED = 2

MAX_INSERT_MOVES = HALF_CLASSES - 1
MAX_DELETE_MOVES = HALF_CLASSES


def clog2(value):
    return max(0, (value - 1).bit_length())


def rows_of(table):
    return 1 << WIDTH_LOG2[table]


def key_width(table):
    return rows_of(table) * ROW_W


def field_of(word, lo, width):
    return (word >> lo) & ((1 << width) - 1)


# TERNARY ENCODING
# A care bit of value 1 is stored as x = 1, a care bit of value 0 as y = 1,
# and a don't-care bit as x = y = 0. Group row 0 holds the key's top bits.
def encode_rows(table, value, mask):
    rows = rows_of(table)
    width = rows * ROW_W
    x_rows = [0] * MAX_GROUP
    y_rows = [0] * MAX_GROUP
    for row in range(rows):
        lo = width - ROW_W * (row + 1)
        v = field_of(value, lo, ROW_W)
        m = field_of(mask, lo, ROW_W)
        x_rows[row] = v & m
        y_rows[row] = ~v & m & ROW_MASK
    return x_rows, y_rows


def join_rows(table, rows_list):
    rows = rows_of(table)
    width = rows * ROW_W
    word = 0
    for row in range(rows):
        word |= rows_list[row] << (width - ROW_W * (row + 1))
    return word


def stored_matches(x_word, y_word, key, width):
    key_bar = ~key & ((1 << width) - 1)
    return (x_word & key_bar) == 0 and (y_word & key) == 0


# PORT LAYOUT
class Layout:
    """Bit layout of the engine's port structs at one array size."""

    def __init__(self, map_width, op_width):
        self.num_banks = None
        for num_banks in range(1, 65):
            bank_w = max(1, clog2(num_banks))
            if num_banks * (3 + bank_w) == map_width:
                self.num_banks = num_banks
                self.bank_w = bank_w
                break
        assert self.num_banks, f"no bank count fits a map of {map_width} bits"
        fixed = 4 + 2 + MAX_GROUP + 2 * MAX_GROUP * ROW_W + AD_W + OWNER_W + 3
        self.slot_w = (op_width - fixed) // 3
        assert fixed + 3 * self.slot_w == op_width, "slot_op_t layout differs"
        self.row_idx_w = self.slot_w - self.bank_w
        self.bank_rows = 1 << self.row_idx_w
        self.map_entry_w = 3 + self.bank_w
        lanes = MAX_GROUP * ROW_W
        self.op_fields = [
            ("op", 4), ("dst", self.slot_w), ("src", self.slot_w), ("width_log2", 2),
            ("valid", MAX_GROUP), ("x", lanes), ("y", lanes), ("ad", AD_W), ("owner", OWNER_W),
            ("hit_clear", 1), ("retire_moved", 1), ("moved_to", self.slot_w), ("poison", 1),
        ]
        self.resp_fields = [("status", 2), ("moved", 1), ("stamp", SEQ_W), ("hit", 1),
                            ("err_slot", self.slot_w), ("owner", OWNER_W)]
        self.cmd_fields = [("opcode", 8), ("table_id", 2), ("acl_class", 6),
                           ("rule_id", RULE_ID_W), ("prefix_len", PREFIX_LEN_W),
                           ("route_key", ROUTE_TRIE_W), ("ad", AD_W), ("hit_clear", 1),
                           ("x", lanes), ("y", lanes)]
        self.result_fields = [("status", 8), ("detail", 32), ("commit_seq", SEQ_W),
                              ("moves", MOVE_CNT_W), ("hit", 1)]

    @staticmethod
    def pack(fields, values):
        word = 0
        for name, width in fields:
            value = values.get(name, 0)
            assert 0 <= value < (1 << width), f"{name} = {value:#x} does not fit {width} bits"
            word = (word << width) | value
        return word

    @staticmethod
    def unpack(fields, word):
        values = {}
        lo = 0
        for name, width in reversed(fields):
            values[name] = field_of(word, lo, width)
            lo += width
        return values

    def slot(self, bank, row):
        return (bank << self.row_idx_w) | row

    def slot_parts(self, slot):
        return slot >> self.row_idx_w, slot & ((1 << self.row_idx_w) - 1)

    def pack_rows(self, rows_list):
        word = 0
        for row in reversed(range(MAX_GROUP)):
            word = (word << ROW_W) | rows_list[row]
        return word

    def unpack_rows(self, word):
        return [field_of(word, ROW_W * row, ROW_W) for row in range(MAX_GROUP)]

    def pack_map(self, banks):
        word = 0
        for bank, entry in enumerate(banks):
            value = (int(entry.assigned) << (2 + self.bank_w)) | (entry.table << self.bank_w) \
                | entry.rank
            word |= value << (bank * self.map_entry_w)
        return word


# BANK MAP
@dataclass
class BankEntry:
    assigned: bool = False
    table: int = 0
    rank: int = 0


class TableGeometry:
    """Positions of one table in its banks, in table order."""

    def __init__(self, layout, banks, table):
        self.layout = layout
        self.table = table
        self.width_log2 = WIDTH_LOG2[table]
        self.per_bank = layout.bank_rows >> self.width_log2
        owned = sorted((entry.rank, bank) for bank, entry in enumerate(banks)
                       if entry.assigned and entry.table == table)
        self.banks = [bank for _, bank in owned]
        self.rank_of = {bank: rank for rank, bank in enumerate(self.banks)}
        self.capacity = len(self.banks) * self.per_bank
        self.slots = [self.slot_of(position) for position in range(self.capacity)]

    def slot_of(self, position):
        bank = self.banks[position // self.per_bank]
        row = (position % self.per_bank) << self.width_log2
        return self.layout.slot(bank, row)

    def position_of(self, slot):
        bank, row = self.layout.slot_parts(slot)
        if bank not in self.rank_of or row & ((1 << self.width_log2) - 1):
            return None
        return self.rank_of[bank] * self.per_bank + (row >> self.width_log2)


# COMMANDS AND RULES
@dataclass
class Command:
    opcode: int
    table: int
    rule_id: int
    acl_class: int = 0
    value: int = 0
    mask: int = 0
    ad: int = 0
    hit_clear: int = 0

    def __str__(self):
        name = {OP_ACL_INSERT: "insert", OP_ACL_DELETE: "delete", OP_HIT_QUERY: "query"}
        text = f"{name[self.opcode]} {TABLE_NAMES[self.table]} id {self.rule_id}"
        if self.opcode == OP_ACL_INSERT:
            text += f" class {self.acl_class}"
        return text


@dataclass
class Rule:
    table: int
    acl_class: int
    value: int
    mask: int
    ad: int
    hit: bool = False
    x_word: int = 0
    y_word: int = 0

    def __post_init__(self):
        x_rows, y_rows = encode_rows(self.table, self.value, self.mask)
        self.x_word = join_rows(self.table, x_rows)
        self.y_word = join_rows(self.table, y_rows)

    def matches(self, key):
        return ((key ^ self.value) & self.mask) == 0


@dataclass
class Outcome:
    status: int
    detail: int = 0
    kind: str = "none"  # insert, delete, replace, query or none


@dataclass
class RuleModel:
    """Rule sets of the two ACL tables with no notion of placement."""

    rules: dict = field(default_factory=dict)
    capacity: dict = field(default_factory=lambda: {TBL_A4: 0, TBL_A6: 0})

    def table_rules(self, table):
        return {rule_id: rule for rule_id, rule in self.rules.items() if rule.table == table}

    def live_count(self, table):
        return sum(1 for rule in self.rules.values() if rule.table == table)

    def class_counts(self, table):
        counts = [0] * NUM_CLASSES
        for rule in self.rules.values():
            if rule.table == table:
                counts[rule.acl_class] += 1
        return counts

    def expect(self, command):
        rule = self.rules.get(command.rule_id)
        if command.opcode == OP_ACL_INSERT:
            if rule is not None:
                if rule.table == command.table and rule.acl_class == command.acl_class:
                    return Outcome(ST_OK, kind="replace")
                return Outcome(ST_MALFORMED, REASON_OTHER_CLASS)
            if self.live_count(command.table) >= self.capacity[command.table]:
                return Outcome(ST_TABLE_FULL)
            return Outcome(ST_OK, kind="insert")
        if rule is None or rule.table != command.table:
            return Outcome(ST_KEY_MISSING)
        return Outcome(ST_OK, kind="delete" if command.opcode == OP_ACL_DELETE else "query")

    def commit(self, command, outcome):
        if outcome.kind in ("insert", "replace"):
            self.rules[command.rule_id] = Rule(command.table, command.acl_class, command.value,
                                               command.mask, command.ad)
        elif outcome.kind == "delete":
            del self.rules[command.rule_id]

    def drop(self, table):
        """Forget every rule of the table; returns their ids."""
        ids = list(self.table_rules(table))
        for rule_id in ids:
            del self.rules[rule_id]
        return ids

    def best_class(self, table, key):
        classes = [rule.acl_class for rule in self.rules.values()
                   if rule.table == table and rule.matches(key)]
        return min(classes) if classes else None

    def moves_between(self, table, acl_class):
        """Non-empty classes strictly between the class and the pool."""
        counts = self.class_counts(table)
        if acl_class < HALF_CLASSES:
            between = range(acl_class + 1, HALF_CLASSES)
        else:
            between = range(HALF_CLASSES, acl_class)
        return sum(1 for other in between if counts[other])
