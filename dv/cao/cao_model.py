from dataclasses import dataclass

from placement.cao import Prefix

# SIZES AND CODES
ROW_W = 80
ROW_MASK = (1 << ROW_W) - 1
MAX_GROUP = 4
AD_DATA_W = 24
CNT_ID_W = 12
AD_W = CNT_ID_W + AD_DATA_W  # counter id above the next hop
NEXT_HOP_W = 20
OWNER_W = 13
RULE_ID_W = 12
CLASS_W = 6
SEQ_W = 32
MOVE_CNT_W = 16
PREFIX_LEN_W = 8
VRF_W = 12
V6_ADDR_W = 128
ROUTE_TRIE_W = VRF_W + V6_ADDR_W
ROUTE_KEY_W = 2 * ROW_W

TBL_R4 = 0
TBL_R6 = 1
ROUTE_TABLES = (TBL_R4, TBL_R6)
TABLE_NAMES = {TBL_R4: "R4", TBL_R6: "R6"}
WIDTH_LOG2 = {TBL_R4: 0, TBL_R6: 1}
ADDR_W = {TBL_R4: 32, TBL_R6: 128}

OP_ROUTE_INSERT = 0x01
OP_ROUTE_DELETE = 0x02
OP_HIT_QUERY = 0x08
OPCODE_NAMES = {OP_ROUTE_INSERT: "insert", OP_ROUTE_DELETE: "delete", OP_HIT_QUERY: "query"}

ST_OK = 0x00
ST_TABLE_FULL = 0x01
ST_KEY_MISSING = 0x02
ST_MALFORMED = 0x03
ST_SHADOW_ERROR = 0x04

SOP_WRITE = 0
SOP_MOVE = 1
SOP_INVALIDATE = 2
SOP_AD_WRITE = 3
SOP_CHECK = 5
SOP_HIT_QUERY = 6
SOP_NAMES = {SOP_WRITE: "WRITE", SOP_MOVE: "MOVE", SOP_INVALIDATE: "INVALIDATE",
             SOP_AD_WRITE: "AD_WRITE", SOP_CHECK: "CHECK", SOP_HIT_QUERY: "HIT_QUERY"}
MODEL_OPS = {"WRITE": SOP_WRITE, "MOVE": SOP_MOVE, "INVALIDATE": SOP_INVALIDATE,
             "AD_WRITE": SOP_AD_WRITE, "HIT_QUERY": SOP_HIT_QUERY}
SOP_OK = 0
SOP_SHADOW_ERR = 1
SOP_SKIPPED = 2


def clog2(value):
    return max(0, (value - 1).bit_length())


def field_of(word, lo, width):
    return (word >> lo) & ((1 << width) - 1)


def rows_of(table):
    return 1 << WIDTH_LOG2[table]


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
        lanes = MAX_GROUP * ROW_W
        fixed = 4 + 2 + MAX_GROUP + 2 * lanes + AD_W + OWNER_W + 3
        self.slot_w = (op_width - fixed) // 3
        assert fixed + 3 * self.slot_w == op_width, "slot_op_t layout differs"
        self.row_idx_w = self.slot_w - self.bank_w
        self.bank_rows = 1 << self.row_idx_w
        self.map_entry_w = 3 + self.bank_w
        self.op_fields = [
            ("op", 4), ("dst", self.slot_w), ("src", self.slot_w), ("width_log2", 2),
            ("valid", MAX_GROUP), ("x", lanes), ("y", lanes), ("ad", AD_W), ("owner", OWNER_W),
            ("hit_clear", 1), ("retire_moved", 1), ("moved_to", self.slot_w), ("poison", 1),
        ]
        self.resp_fields = [("status", 2), ("moved", 1), ("stamp", SEQ_W), ("hit", 1),
                            ("err_slot", self.slot_w), ("owner", OWNER_W)]
        self.cmd_fields = [("opcode", 8), ("table_id", 2), ("acl_class", CLASS_W),
                           ("rule_id", RULE_ID_W), ("prefix_len", PREFIX_LEN_W),
                           ("route_key", ROUTE_TRIE_W), ("ad", AD_W), ("hit_clear", 1),
                           ("x", lanes), ("y", lanes)]
        self.result_fields = [("status", 8), ("detail", 32), ("commit_seq", SEQ_W),
                              ("moves", MOVE_CNT_W), ("hit", 1)]

    @staticmethod
    def width(fields):
        return sum(width for _, width in fields)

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

    def detail(self, slot):
        bank, row = self.slot_parts(slot)
        return (bank << 8) | row

    @staticmethod
    def pack_rows(rows_list):
        word = 0
        for row in reversed(range(MAX_GROUP)):
            word = (word << ROW_W) | rows_list[row]
        return word

    @staticmethod
    def unpack_rows(word):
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


# ROUTES
@dataclass(frozen=True)
class RouteName:
    """A route as software names it: table, VRF and the address's first length bits."""

    table: int
    vrf: int
    bits: int  # the first length address bits, right aligned
    length: int

    def __post_init__(self):
        assert 0 <= self.length <= ADDR_W[self.table]
        assert 0 <= self.bits < (1 << self.length)
        assert 0 <= self.vrf < (1 << VRF_W)

    @classmethod
    def parse(cls, table, text, vrf=0):
        bits, length = text.split("/")
        return cls(table, vrf, int(bits, 2) if bits else 0, int(length))

    def route_key(self):
        """{VRF, address left aligned in 128 bits}"""
        return (self.vrf << V6_ADDR_W) | (self.bits << (V6_ADDR_W - self.length))

    def trie_key(self):
        return Prefix((self.vrf << self.length) | self.bits, VRF_W + self.length)

    def value_mask(self):
        """Value and mask over the 160-bit route key of the lookup."""
        top = ROUTE_KEY_W - VRF_W
        value = (self.vrf << top) | (self.bits << (top - self.length))
        mask = (((1 << VRF_W) - 1) << top) | (((1 << self.length) - 1) << (top - self.length))
        return value, mask

    def rows(self):
        """Entry rows x, y, group row 0 the top 80 key bits."""
        value, mask = self.value_mask()
        x_rows = [0] * MAX_GROUP
        y_rows = [0] * MAX_GROUP
        for row in range(rows_of(self.table)):
            lo = ROUTE_KEY_W - ROW_W * (row + 1)
            v = field_of(value, lo, ROW_W)
            m = field_of(mask, lo, ROW_W)
            x_rows[row] = v & m
            y_rows[row] = ~v & m & ROW_MASK
        return x_rows, y_rows

    def __str__(self):
        text = format(self.bits, f"0{self.length}b") if self.length else ""
        if self.length > 16:
            text = f"{self.bits:#x}"
        return f"{TABLE_NAMES[self.table]} vrf {self.vrf} {text}/{self.length}"


def name_of(table, prefix):
    """The route of a trie key."""
    length = prefix.length - VRF_W
    return RouteName(table, prefix.value >> length, prefix.value & ((1 << length) - 1), length)


@dataclass
class Command:
    opcode: int
    route: RouteName
    ad: int = 0
    hit_clear: int = 0

    @property
    def table(self):
        return self.route.table

    def __str__(self):
        text = f"{OPCODE_NAMES[self.opcode]} {self.route}"
        if self.opcode == OP_ROUTE_INSERT:
            text += f" ad {self.ad:#x}"
        if self.opcode == OP_HIT_QUERY and self.hit_clear:
            text += " clear"
        return text
