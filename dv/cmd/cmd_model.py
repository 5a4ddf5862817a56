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

# Slot operation codes of the writer port
SOP_WRITE = 0
SOP_INVALIDATE = 2
SOP_HIT_QUERY = 6
SOP_OK = 0
SOP_SHADOW_ERR = 1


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


def slot_write(tag, table, bank, row, valid, ad, value=0, mask=0):
    word = beat0(OP_SLOT_WRITE, tag, table)
    word = put(word, 40, 4, bank)
    word = put(word, 48, 8, row)
    word = put(word, 63, 1, valid)
    word = put(word, 64, 24, ad)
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


def route_command(opcode, tag, table, prefix_len, vrf, address, next_hop=0):
    word = beat0(opcode, tag, table)
    word = put(word, 40, 8, prefix_len)
    word = put(word, 48, 12, vrf)
    if opcode == OP_ROUTE_INSERT:
        word = put(word, 64, 20, next_hop)
    return [word, address]


def acl_insert(tag, table, rule_class, rule_id, action, value, mask, value_table=None):
    word = beat0(OP_ACL_INSERT, tag, table)
    word = put(word, 40, 8, rule_class)
    word = put(word, 48, 12, rule_id)
    word = put(word, 64, 24, action)
    return [word] + ternary_beats(table if value_table is None else value_table, value, mask)


def acl_delete(tag, table, rule_id):
    return [put(beat0(OP_ACL_DELETE, tag, table), 48, 12, rule_id)]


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
class Expect:
    opcode: int
    tag: int
    status: int
    detail: int
    op: SlotOp = None
    move: tuple = None  # (bank, dest, rank) as in the command
    kind: str = "none"


def expected_beats(opcode, table):
    if opcode in ROUTE_OPS or opcode == OP_HIT_QUERY:
        return 2
    if opcode in (OP_ACL_DELETE, OP_BANK_MOVE, OP_TABLE_MODE):
        return 1
    # ACL_INSERT on a route table has no documented count. We take the
    # count of the table's entry width, as for SLOT_WRITE.
    return 1 + 2 * value_beat_count(table)


class CmdModel:
    # The bank map and the valid rows stand for the state that every earlier
    # command left. The release has no managed table.

    def __init__(self, num_banks, bank_rows):
        self.num_banks = num_banks
        self.bank_rows = bank_rows
        self.bankmap = BankMapModel(num_banks)
        self.valid_rows = [set() for _ in range(num_banks)]
        self.managed = [False] * 4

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
        row = bits(b0, 48, 8)
        if opcode in SLOT_OPS:
            if bank >= self.num_banks or row >= self.bank_rows or row % ROWS_PER_ENTRY[table]:
                fail.add(8)
        if opcode == OP_BANK_MOVE:
            if bank >= self.num_banks:
                fail.add(8)
            if bits(b0, 48, 3) > DEST_NONE:
                fail.add(9)
        return fail

    def state_reasons(self, beats):
        b0 = beats[0]
        opcode = bits(b0, 0, 8)
        table = bits(b0, 32, 2)
        bank = bits(b0, 40, 4)
        fail = set()
        if (opcode in SLOT_OPS and self.managed[table]) or (
                opcode in ROUTE_OPS + ACL_OPS and not self.managed[table]):
            fail.add(10)
        if opcode in SLOT_OPS and self.owner(bank) != table:
            fail.add(11)
        if opcode == OP_BANK_MOVE and self.valid_rows[bank]:
            fail.add(12)
        if opcode == OP_TABLE_MODE:
            if self.bankmap.owns_banks(table):
                fail.add(13)
            if bits(b0, 40, 1):
                fail.add(15)
        return fail

    def execute(self, beats):
        # Decide one command and apply its effect, as the next in order.
        b0 = beats[0]
        opcode = bits(b0, 0, 8)
        tag = bits(b0, 16, 16)
        table = bits(b0, 32, 2)
        fail = self.format_reasons(beats)
        if not fail:
            fail = self.state_reasons(beats)
        if fail:
            reason = min(fail)
            return Expect(opcode, tag, ST_MALFORMED, reason, kind="malformed")
        bank = bits(b0, 40, 4)
        row = bits(b0, 48, 8)
        width_log2 = WIDTH_LOG2[table]
        rows = ROWS_PER_ENTRY[table]
        if opcode == OP_SLOT_WRITE:
            if bits(b0, 63, 1):
                op = SlotOp(SOP_WRITE, bank, row, width_log2, valid=(1 << rows) - 1,
                            ad=bits(b0, 64, 24))
                count = value_beat_count(table)
                value = sum(beats[1 + i] << (BEAT_W * i) for i in range(count))
                mask = sum(beats[1 + count + i] << (BEAT_W * i) for i in range(count))
                width = ROW_W * rows
                for i in range(rows):
                    lo = width - ROW_W * (i + 1)
                    v = bits(value, lo, ROW_W)
                    m = bits(mask, lo, ROW_W)
                    op.x[i] = v & m
                    op.y[i] = ~v & m & ((1 << ROW_W) - 1)
                self.valid_rows[bank].update(range(row, row + rows))
            else:
                op = SlotOp(SOP_INVALIDATE, bank, row, width_log2)
                self.valid_rows[bank].difference_update(range(row, row + rows))
            return Expect(opcode, tag, ST_OK, 0, op=op, kind="op")
        if opcode == OP_HIT_QUERY:
            op = SlotOp(SOP_HIT_QUERY, bank, row, width_log2, hit_clear=bits(b0, 63, 1))
            return Expect(opcode, tag, ST_OK, 0, op=op, kind="op")
        if opcode == OP_BANK_MOVE:
            dest = bits(b0, 48, 3)
            rank = bits(b0, 56, 4)
            self.bankmap.move(bank, dest, rank)
            return Expect(opcode, tag, ST_OK, 0, move=(bank, dest, rank), kind="move")
        return Expect(opcode, tag, ST_OK, 0)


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
                          ("y", MAX_GROUP * ROW_W), ("ad", 24), ("owner", 13),
                          ("hit_clear", 1), ("retire_moved", 1), ("moved_to", self.slot_w)]

    def unpack_op(self, word):
        result = {}
        lo = 0
        for name, width in reversed(self.op_fields):
            result[name] = bits(word, lo, width)
            lo += width
        return result

    def op_width(self):
        return sum(width for _, width in self.op_fields)

    def pack_resp(self, status, stamp, hit, err_bank=0, err_row=0):
        slot = (err_bank << self.row_w) | err_row
        return (((status << 32 | stamp) << 1 | hit) << self.slot_w) | slot

    def slot_fields(self, slot):
        return slot >> self.row_w, slot & ((1 << self.row_w) - 1)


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
