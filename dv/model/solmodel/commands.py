from dataclasses import dataclass

from .spec import (
    CMD_BEAT_BITS,
    COUNTER_ID_BITS,
    PACKET_LENGTH_BITS,
    PACKET_LENGTH_SHIFT,
    ROWS_PER_ENTRY,
    ROW_BITS,
    Opcode,
    Status,
    Table,
    field,
    ones,
)

BEAT_BYTES = CMD_BEAT_BITS // 8
COUNTER_ID_LOW = 96  # beat 0 [107:96] of ROUTE_INSERT and SLOT_WRITE


def data_beats(table):
    """Value beats (and mask beats) of a ternary entry of this table."""
    width = ROWS_PER_ENTRY[Table(table)] * ROW_BITS
    return (width + CMD_BEAT_BITS - 1) // CMD_BEAT_BITS


def entry_bits(table):
    return ROWS_PER_ENTRY[Table(table)] * ROW_BITS


def split_beats(value, count):
    return [(value >> (CMD_BEAT_BITS * i)) & ones(CMD_BEAT_BITS) for i in range(count)]


def join_beats(beats):
    value = 0
    for i, beat in enumerate(beats):
        value |= beat << (CMD_BEAT_BITS * i)
    return value


def beat0(opcode, tag, table=0, extra=0):
    return (opcode & 0xFF) | (tag & 0xFFFF) << 16 | (table & 0x3) << 32 | extra


def slot_write(tag, table, bank, row, value, mask, data, valid=True, counter_id=0):
    extra = (bank & 0xF) << 40 | (row & 0xFF) << 48 | int(valid) << 63 | (data & ones(24)) << 64
    extra |= (counter_id & ones(COUNTER_ID_BITS)) << COUNTER_ID_LOW
    count = data_beats(table)
    return (
        [beat0(Opcode.SLOT_WRITE, tag, table, extra)]
        + split_beats(value, count)
        + split_beats(mask, count)
    )


def bank_move(tag, bank, destination, rank=0):
    extra = (bank & 0xF) << 40 | (destination & 0x7) << 48 | (rank & 0xF) << 56
    return [beat0(Opcode.BANK_MOVE, tag, 0, extra)]


def table_mode(tag, table, managed):
    return [beat0(Opcode.TABLE_MODE, tag, table, int(managed) << 40)]


def hit_query(tag, table, bank, row, clear=False):
    extra = (bank & 0xF) << 40 | (row & 0xFF) << 48 | int(clear) << 63
    return [beat0(Opcode.HIT_QUERY, tag, table, extra), 0]


def hit_query_rule(tag, table, rule_id, clear=False):
    extra = (rule_id & 0xFFF) << 48 | int(clear) << 63
    return [beat0(Opcode.HIT_QUERY, tag, table, extra), 0]


def route_insert(tag, table, length, vrf, address, next_hop, counter_id=0):
    extra = (length & 0xFF) << 40 | (vrf & 0xFFF) << 48 | (next_hop & ones(20)) << 64
    extra |= (counter_id & ones(COUNTER_ID_BITS)) << COUNTER_ID_LOW
    return [beat0(Opcode.ROUTE_INSERT, tag, table, extra), address & ones(128)]


def route_delete(tag, table, length, vrf, address):
    extra = (length & 0xFF) << 40 | (vrf & 0xFFF) << 48
    return [beat0(Opcode.ROUTE_DELETE, tag, table, extra), address & ones(128)]


def acl_insert(tag, table, rule_class, rule_id, action, value, mask):
    extra = (rule_class & 0xFF) << 40 | (rule_id & 0xFFF) << 48 | (action & ones(24)) << 64
    count = data_beats(table)
    return (
        [beat0(Opcode.ACL_INSERT, tag, table, extra)]
        + split_beats(value, count)
        + split_beats(mask, count)
    )


def acl_delete(tag, table, rule_id):
    return [beat0(Opcode.ACL_DELETE, tag, table, (rule_id & 0xFFF) << 48)]


def request_tuser(profile, tag=0, length=0):
    """Lookup request TUSER: profile [3:0], tag [19:4], packet length in bytes [33:20]."""
    return (profile & 0xF) | (tag & 0xFFFF) << 4 | (length & ones(PACKET_LENGTH_BITS)) << PACKET_LENGTH_SHIFT


def with_counter_id(beats, counter_id):
    """A copy of a ROUTE_INSERT or SLOT_WRITE with another counter id in beat 0."""
    field_mask = ones(COUNTER_ID_BITS) << COUNTER_ID_LOW
    head = beats[0] & ~field_mask | (counter_id & ones(COUNTER_ID_BITS)) << COUNTER_ID_LOW
    return [head] + list(beats[1:])


def to_bytes(beats):
    return b"".join(beat.to_bytes(BEAT_BYTES, "little") for beat in beats)


def from_bytes(data):
    assert len(data) % BEAT_BYTES == 0
    return [
        int.from_bytes(data[i : i + BEAT_BYTES], "little") for i in range(0, len(data), BEAT_BYTES)
    ]


@dataclass
class Command:
    """Fields of beat 0 named by the opcode table, whatever the opcode."""

    beats: list

    @property
    def head(self):
        return self.beats[0] if self.beats else 0

    @property
    def opcode(self):
        return field(self.head, 7, 0)

    @property
    def tag(self):
        return field(self.head, 31, 16)

    @property
    def table(self):
        return Table(field(self.head, 33, 32))

    @property
    def bank(self):
        return field(self.head, 43, 40)

    @property
    def row(self):
        return field(self.head, 55, 48)

    @property
    def valid(self):
        return bool(field(self.head, 63, 63))

    @property
    def clear(self):
        return bool(field(self.head, 63, 63))

    @property
    def data(self):
        return field(self.head, 87, 64)

    @property
    def counter_id(self):
        return field(self.head, COUNTER_ID_LOW + COUNTER_ID_BITS - 1, COUNTER_ID_LOW)

    @property
    def destination(self):
        return field(self.head, 50, 48)

    @property
    def rank(self):
        return field(self.head, 59, 56)

    @property
    def managed(self):
        return bool(field(self.head, 40, 40))

    @property
    def prefix_length(self):
        return field(self.head, 47, 40)

    @property
    def rule_class(self):
        return field(self.head, 47, 40)

    @property
    def vrf(self):
        return field(self.head, 59, 48)

    @property
    def rule_id(self):
        return field(self.head, 59, 48)

    def ternary(self):
        """Value and mask of the entry carried in beats 1 to 2V."""
        count = data_beats(self.table)
        width = entry_bits(self.table)
        value = join_beats(self.beats[1 : 1 + count]) & ones(width)
        mask = join_beats(self.beats[1 + count : 1 + 2 * count]) & ones(width)
        return value, mask


@dataclass(frozen=True)
class Completion:
    opcode: int
    status: int
    tag: int
    commit_seq: int
    moves: int = 0
    hit: int = 0
    detail: int = 0

    def to_int(self):
        return (
            (self.opcode & 0xFF)
            | (self.status & 0xFF) << 8
            | (self.tag & 0xFFFF) << 16
            | (self.commit_seq & ones(32)) << 32
            | (self.moves & 0xFFFF) << 64
            | (self.hit & 1) << 80
            | (self.detail & ones(32)) << 96
        )

    @classmethod
    def from_int(cls, value):
        return cls(
            opcode=field(value, 7, 0),
            status=field(value, 15, 8),
            tag=field(value, 31, 16),
            commit_seq=field(value, 63, 32),
            moves=field(value, 79, 64),
            hit=field(value, 80, 80),
            detail=field(value, 127, 96),
        )

    @staticmethod
    def reserved_bits(value):
        return field(value, 95, 81)

    def describe(self):
        try:
            status = Status(self.status).name
        except ValueError:
            status = f"0x{self.status:02x}"
        return (
            f"opcode 0x{self.opcode:02x} status {status} tag 0x{self.tag:04x} "
            f"commit {self.commit_seq} moves {self.moves} hit {self.hit} detail {self.detail}"
        )
