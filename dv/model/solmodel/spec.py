from dataclasses import dataclass
from enum import IntEnum

ROW_BITS = 80
ROUTE_KEY_BITS = 160
ACL_KEY_BITS = 320
HEADER_BYTES = 32
ACL_KEY_BYTES = 40
LOOKUP_LATENCY = 16
SEQ_MODULUS = 1 << 32
CMD_BEAT_BITS = 128
MAX_CMD_BEATS = 7
AD_BITS = 24
NEXT_HOP_BITS = 20
NUM_PROFILES = 16
PROFILE_WORDS = 16
NUM_RANGES = 32
NUM_IRQ_CAUSES = 7
LEGACY_IRQ_CAUSES = 6
ID_VALUE = 0x534F4C54
VERSION_VALUE = 0x00000101  # release 1.1
LEGACY_VERSION_VALUE = 0x00000100  # release 1.0, without the per-entry counters
RULE_ID_BITS = 12
NUM_CLASSES = 64
ACL_INSERT_MOVES = 31
ACL_DELETE_MOVES = 32
ACL_COMMIT_BOUND = 384
SCRUB_SWEEP_BOUND = 20000
RELEASE_TOTAL_ROWS = 16 * 256

# PER-ENTRY COUNTERS
COUNTER_ID_BITS = 12
PACKET_BITS = 40
BYTE_BITS = 56
PACKET_LENGTH_BITS = 14
PACKET_LENGTH_SHIFT = 20  # request TUSER [33:20]
COUNTER_DONE_BOUND = 40


class Table(IntEnum):
    R4 = 0
    R6 = 1
    A4 = 2
    A6 = 3


ROWS_PER_ENTRY = {Table.R4: 1, Table.R6: 2, Table.A4: 2, Table.A6: 4}
ROUTE_TABLES = (Table.R4, Table.R6)
ACL_TABLES = (Table.A4, Table.A6)
DEST_NONE = 4


class Opcode(IntEnum):
    ROUTE_INSERT = 0x01
    ROUTE_DELETE = 0x02
    ACL_INSERT = 0x03
    ACL_DELETE = 0x04
    SLOT_WRITE = 0x05
    BANK_MOVE = 0x06
    TABLE_MODE = 0x07
    HIT_QUERY = 0x08


class Status(IntEnum):
    OK = 0x00
    TABLE_FULL = 0x01
    KEY_MISSING = 0x02
    MALFORMED = 0x03
    SHADOW_ERROR = 0x04


class Reason(IntEnum):
    UNKNOWN_OPCODE = 1
    BEAT_COUNT = 2
    TABLE_KIND = 3
    PREFIX_LENGTH = 4
    ADDRESS_PAST_PREFIX = 5
    VALUE_UNDER_DONT_CARE = 6
    CLASS_RANGE = 7
    SLOT_RANGE = 8
    DESTINATION_RANGE = 9
    TABLE_MODE = 10
    BANK_OWNER = 11
    BANK_NOT_EMPTY = 12
    TABLE_OWNS_BANKS = 13
    RULE_CLASS = 14
    MANAGED_UNAVAILABLE = 15
    MANAGED_BANK_MOVE = 16  # reserved, like 15


class Cause(IntEnum):
    AD_CORRECTED = 0
    AD_UNCORRECTABLE = 1
    SHADOW_UNCORRECTABLE = 2
    COMMAND_ERROR = 3
    SCRUB_PARITY = 4
    SCRUB_SHADOW_CORRECTED = 5
    COUNTER_UNCORRECTABLE = 6


class CounterKind(IntEnum):
    ROUTE = 0
    ACL = 1


class CounterAction(IntEnum):
    READ = 1
    READ_CLEAR = 2
    CLEAR_KIND = 4


class Reg(IntEnum):
    ID = 0x0000
    CONFIG = 0x0004
    STATUS = 0x0008
    SEQ = 0x000C
    IRQ_STATUS = 0x0010
    IRQ_ENABLE = 0x0014
    IRQ_TEST = 0x0018
    ERR_INJECT = 0x001C
    TABLE_MODES = 0x0020
    VERSION = 0x0024
    SCRUB_CTRL = 0x0030
    SCRUB_PASSES = 0x0034
    PARITY_ERR_CNT = 0x0038
    PARITY_ERR_SLOT = 0x003C
    BANK_MAP = 0x0040
    VALID_COUNT = 0x0080
    LOOKUP_CNT = 0x0100
    HIT_CNT = 0x0104
    UPDATE_CNT = 0x0108
    AD_CORR_CNT = 0x0140
    AD_UNCORR_CNT = 0x0144
    CMD_ERR_CNT = 0x0148
    SHADOW_ERR_CNT = 0x014C
    AD_ERR_SLOT = 0x0150
    SHADOW_ERR_SLOT = 0x0154
    REFRESH_DROP_CNT = 0x0158
    CNT_SEL = 0x0160
    CNT_CMD = 0x0164
    CNT_STATUS = 0x0168
    CNT_BOUNDARY = 0x016C
    CNT_PKT_LO = 0x0170
    CNT_PKT_HI = 0x0174
    CNT_BYTE_LO = 0x0178
    CNT_BYTE_HI = 0x017C
    CNT_ERR_CNT = 0x0180
    CNT_ERR_SLOT = 0x0184
    RANGE = 0x0200
    PROFILE = 0x0400
    HIT = 0x1000


COUNTER_STRIDE = 16
PROFILE_STRIDE = 64


def range_addr(index):
    return Reg.RANGE + 4 * index


def profile_addr(profile, word):
    return Reg.PROFILE + PROFILE_STRIDE * profile + 4 * word


def bank_map_addr(word):
    return Reg.BANK_MAP + 4 * word


def valid_count_addr(bank):
    return Reg.VALID_COUNT + 4 * bank


def hit_addr(word):
    return Reg.HIT + 4 * word


def lookup_cnt_addr(table):
    return Reg.LOOKUP_CNT + COUNTER_STRIDE * table


def hit_cnt_addr(table):
    return Reg.HIT_CNT + COUNTER_STRIDE * table


def update_cnt_addr(table):
    return Reg.UPDATE_CNT + COUNTER_STRIDE * table


@dataclass(frozen=True)
class Config:
    num_banks: int
    bank_rows: int
    row_bits: int = ROW_BITS

    @property
    def total_rows(self):
        return self.num_banks * self.bank_rows

    @property
    def hit_words(self):
        return self.total_rows // 32

    @property
    def bank_map_words(self):
        return (self.num_banks + 3) // 4

    @property
    def config_word(self):
        return self.num_banks | (self.bank_rows << 8) | (self.row_bits << 24)

    @property
    def row_index_bits(self):
        return (self.bank_rows - 1).bit_length()

    @property
    def bank_index_bits(self):
        return max(1, (self.num_banks - 1).bit_length())

    def entries_per_bank(self, table):
        return self.bank_rows // ROWS_PER_ENTRY[Table(table)]

    @property
    def scrub_bound(self):
        """Cycles for a bank sweep, scaled from the release figure by the row count."""
        return -(-SCRUB_SWEEP_BOUND * self.total_rows // RELEASE_TOTAL_ROWS)

    @property
    def num_counters(self):
        """Counters per kind: one per row of the array, the id taken modulo this count."""
        return self.total_rows

    def counter_index(self, counter_id):
        return counter_id % self.num_counters

    def slot_id(self, bank, row):
        """Bank in [15:8] and row in [7:0], as the error registers report them."""
        return (bank << 8) | row


RELEASE = Config(num_banks=16, bank_rows=256)
LAYOUT = Config(num_banks=2, bank_rows=64)
# Simulation build of the testbench only: sixteen banks of few rows
COMPACT = Config(num_banks=16, bank_rows=32)
BUILDS = (RELEASE, COMPACT, LAYOUT)


# SEQUENCE NUMBERS
# Two numbers are ordered by the sign of their difference modulo 2^32.

def seq_add(seq, count):
    return (seq + count) % SEQ_MODULUS


def seq_diff(later, earlier):
    """Signed distance from earlier to later, in -2^31 to 2^31 - 1."""
    return (later - earlier + SEQ_MODULUS // 2) % SEQ_MODULUS - SEQ_MODULUS // 2


def seq_before(first, second):
    return seq_diff(first, second) < 0


def field(value, high, low):
    return (value >> low) & ((1 << (high - low + 1)) - 1)


def ones(width):
    return (1 << width) - 1
