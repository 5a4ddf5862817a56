from dataclasses import dataclass, field

WORD_MASK = 0xFFFF_FFFF
ID_VALUE = 0x534F4C54
VERSION_VALUE = 0x00000101  # release 1.1
ROW_WIDTH = 80
NUM_TABLES = 4
NUM_IRQ = 7
IRQ_MASK = (1 << NUM_IRQ) - 1
NUM_PROFILES = 16
PROFILE_WORDS = 16
NUM_RANGES = 32
ACL_KEY_BYTES = 40

OKAY = 0
SLVERR = 2

# REGISTER ADDRESSES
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

SINGLE_REGISTERS = {
    ID: "ID",
    CONFIG: "CONFIG",
    STATUS: "STATUS",
    SEQ: "SEQ",
    IRQ_STATUS: "IRQ_STATUS",
    IRQ_ENABLE: "IRQ_ENABLE",
    IRQ_TEST: "IRQ_TEST",
    ERR_INJECT: "ERR_INJECT",
    TABLE_MODES: "TABLE_MODES",
    VERSION: "VERSION",
    SCRUB_CTRL: "SCRUB_CTRL",
    SCRUB_PASSES: "SCRUB_PASSES",
    PARITY_ERR_CNT: "PARITY_ERR_CNT",
    PARITY_ERR_SLOT: "PARITY_ERR_SLOT",
    AD_CORR_CNT: "AD_CORR_CNT",
    AD_UNCORR_CNT: "AD_UNCORR_CNT",
    CMD_ERR_CNT: "CMD_ERR_CNT",
    SHADOW_ERR_CNT: "SHADOW_ERR_CNT",
    AD_ERR_SLOT: "AD_ERR_SLOT",
    SHADOW_ERR_SLOT: "SHADOW_ERR_SLOT",
    REFRESH_DROP_CNT: "REFRESH_DROP_CNT",
    CNT_SEL: "CNT_SEL",
    CNT_CMD: "CNT_CMD",
    CNT_STATUS: "CNT_STATUS",
    CNT_BOUNDARY: "CNT_BOUNDARY",
    CNT_PKT_LO: "CNT_PKT_LO",
    CNT_PKT_HI: "CNT_PKT_HI",
    CNT_BYTE_LO: "CNT_BYTE_LO",
    CNT_BYTE_HI: "CNT_BYTE_HI",
    CNT_ERR_CNT: "CNT_ERR_CNT",
    CNT_ERR_SLOT: "CNT_ERR_SLOT",
}
TABLE_COUNTERS = {0: "LOOKUP_CNT", 4: "HIT_CNT", 8: "UPDATE_CNT"}
EVENT_COUNTERS = ["AD_CORR_CNT", "AD_UNCORR_CNT", "CMD_ERR_CNT", "SHADOW_ERR_CNT", "REFRESH_DROP_CNT",
                  "SCRUB_PASSES", "PARITY_ERR_CNT", "CNT_ERR_CNT"]

# INTERRUPT CAUSES
CAUSE_AD_CORRECTED = 0
CAUSE_AD_UNCORRECTABLE = 1
CAUSE_SHADOW_ERROR = 2
CAUSE_CMD_ERROR = 3
CAUSE_PARITY = 4
CAUSE_SHADOW_FIXED = 5
CAUSE_CNT_UNCORRECTABLE = 6

# HIT OPERATIONS
HIT_NONE = 0
HIT_QUERY = 1
HIT_MERGE = 2
HIT_CLEAR = 3

# ERR_INJECT fields and the use bits that clear them
INJECT_AD = (0, 2)
INJECT_SHADOW = (2, 2)
INJECT_PARITY = (4, 1)
INJECT_FIELDS = [INJECT_AD, INJECT_SHADOW, INJECT_PARITY]
INJECT_CNT = (5, 2)  # cleared by the counter unit's use
INJECT_CNT_COPIES = (7, 2)
INJECT_MASK = 0x1FF

# PER-ENTRY COUNTERS
CNT_ID_W = 12
CNT_SEL_MASK = 0x1_0FFF
CNT_SEL_KIND = 16
CNT_CMD_READ = 0
CNT_CMD_READ_CLEAR = 1
CNT_CMD_CLEAR_KIND = 2
CNT_PKT_W = 40
CNT_BYTE_W = 56
SEQ_W = 32

# SCRUB_CTRL
SCRUB_BANK_EN = 0
SCRUB_SHADOW_EN = 1
SCRUB_CTRL_MASK = 0x3
SCRUB_CTRL_RESET = 0x3

# PROFILE WORDS
# (field, word, low bit, width) as the register map places them
PROFILE_FIELDS = [
    ("route_en", 0, 0, 1),
    ("route_v6", 0, 1, 1),
    ("acl_en", 0, 2, 1),
    ("acl_v6", 0, 3, 1),
    ("vrf_offset", 0, 8, 5),
    ("addr_offset", 0, 16, 5),
    ("src_port_offset", 0, 24, 5),
    ("dst_port_offset", 1, 0, 5),
    ("default_next_hop", 2, 0, 20),
    ("default_action", 3, 0, 24),
]
BYTE_SEL_W = 6


def byte_sel_place(index):
    return 4 + index // 4, 8 * (index % 4)


def profile_word_masks():
    masks = [0] * PROFILE_WORDS
    for _, word, low, width in PROFILE_FIELDS:
        masks[word] |= ((1 << width) - 1) << low
    for index in range(ACL_KEY_BYTES):
        word, low = byte_sel_place(index)
        masks[word] |= ((1 << BYTE_SEL_W) - 1) << low
    return masks


PROFILE_WORD_MASKS = profile_word_masks()


def clog2(value):
    return max(0, (value - 1).bit_length())


@dataclass(frozen=True)
class Size:
    banks: int
    rows: int

    @property
    def bank_bits(self):
        return max(1, clog2(self.banks))

    @property
    def row_bits(self):
        return clog2(self.rows)

    @property
    def slot_bits(self):
        return self.bank_bits + self.row_bits

    @property
    def flat_rows(self):
        return self.banks * self.rows

    @property
    def hit_words(self):
        return self.flat_rows // 32

    @property
    def bank_map_words(self):
        return (self.banks + 3) // 4


RELEASE = Size(16, 256)
LAYOUT = Size(2, 64)


@dataclass(frozen=True)
class Slot:
    bank: int = 0
    row: int = 0


@dataclass(frozen=True)
class Winner:
    hit: int = 0
    slot: Slot = Slot()


@dataclass(frozen=True)
class HitOp:
    op: int = HIT_NONE
    clear: int = 0
    dst: Slot = Slot()
    src: Slot = Slot()


@dataclass(frozen=True)
class StatsResp:
    error: int = 0
    boundary: int = 0
    pkts: int = 0
    bytes: int = 0


@dataclass(frozen=True)
class StatsReq:
    kind: int = 0
    id: int = 0
    clear: int = 0
    clear_kind: int = 0


@dataclass
class Inputs:
    lookup: int = 0             # one bit per table
    hit: int = 0
    update: int = 0
    cmd_error: int = 0
    ad_corrected: int = 0       # [0] route, [1] ACL
    ad_uncorrectable: int = 0
    ad_err_slot: Slot = Slot()
    refresh_drop: int = 0
    shadow_err: int = 0
    shadow_err_slot: Slot = Slot()
    shadow_fixed: int = 0
    parity_err: int = 0
    parity_slot: Slot = Slot()
    bank_pass: int = 0
    route_win: Winner = Winner()
    acl_win: Winner = Winner()
    hit_op: HitOp = HitOp()
    inject_used: int = 0        # [0] AD, [1] shadow, [2] parity
    stats_resp_valid: int = 0
    stats_resp: StatsResp = StatsResp()
    stats_inject_used: int = 0
    stats_uncorrectable: int = 0  # [0] route, [1] ACL
    stats_err_index: tuple = (0, 0)


@dataclass
class Status:
    init_done: int = 0
    busy: int = 0
    managed: int = 0
    frozen: int = 0
    bank_map: list = field(default_factory=list)  # (assigned, table, rank) per bank
    valid_count: list = field(default_factory=list)
    next_seq: int = 0


@dataclass(frozen=True)
class Settled:
    """Register view of the bank map, valid counts and table modes"""
    managed: int = 0
    frozen: int = 0
    bank_map: tuple = ()
    valid_count: tuple = ()

    @classmethod
    def of(cls, status):
        return cls(status.managed, status.frozen, tuple(status.bank_map), tuple(status.valid_count))


def cause_bits(inputs):
    causes = 0
    causes |= bool(inputs.ad_corrected & 3) << CAUSE_AD_CORRECTED
    causes |= bool(inputs.ad_uncorrectable & 3) << CAUSE_AD_UNCORRECTABLE
    causes |= inputs.shadow_err << CAUSE_SHADOW_ERROR
    causes |= inputs.cmd_error << CAUSE_CMD_ERROR
    causes |= inputs.parity_err << CAUSE_PARITY
    causes |= inputs.shadow_fixed << CAUSE_SHADOW_FIXED
    causes |= bool(inputs.stats_uncorrectable & 3) << CAUSE_CNT_UNCORRECTABLE
    return causes


@dataclass(frozen=True)
class Place:
    name: str
    index: int = 0


OPEN = Place("open")  # inside the release map but past this build's size


class CsrModel:

    def __init__(self, size):
        self.size = size
        self.reset()

    def reset(self):
        self.irq_status = 0
        self.irq_enable = 0
        self.inject = 0
        self.scrub_ctrl = SCRUB_CTRL_RESET
        self.counters = {name: 0 for name in EVENT_COUNTERS}
        for name in TABLE_COUNTERS.values():
            for table in range(NUM_TABLES):
                self.counters[(name, table)] = 0
        self.ad_err_slot = None
        self.shadow_err_slot = None
        self.parity_err_slot = None
        self.ranges = [0] * NUM_RANGES
        self.profiles = [[0] * PROFILE_WORDS for _ in range(NUM_PROFILES)]
        self.hit_bits = 0
        self.cnt_sel = 0
        self.cnt_busy = 0
        self.cnt_done = 0
        self.cnt_error = 0
        self.cnt_result = StatsResp()
        self.cnt_err_slot = None  # (kind, index)
        self.request = None
        banks = self.size.banks
        self.settled = Settled(bank_map=((0, 0, 0),) * banks, valid_count=(0,) * banks)

    # ADDRESS MAP
    def place(self, addr):
        """Register at addr, None outside the map, OPEN past this build's size."""
        size = self.size
        if addr % 4:
            return None
        if addr in SINGLE_REGISTERS:
            return Place(SINGLE_REGISTERS[addr])
        if BANK_MAP <= addr < BANK_MAP + 4 * RELEASE.bank_map_words:
            index = (addr - BANK_MAP) // 4
            return Place("BANK_MAP", index) if index < size.bank_map_words else OPEN
        if VALID_COUNT <= addr < VALID_COUNT + 4 * RELEASE.banks:
            index = (addr - VALID_COUNT) // 4
            return Place("VALID_COUNT", index) if index < size.banks else OPEN
        if LOOKUP_CNT <= addr < LOOKUP_CNT + 16 * NUM_TABLES:
            table, offset = divmod(addr - LOOKUP_CNT, 16)
            return Place(TABLE_COUNTERS[offset], table) if offset in TABLE_COUNTERS else None
        if RANGE <= addr < RANGE + 4 * NUM_RANGES:
            return Place("RANGE", (addr - RANGE) // 4)
        if PROFILE <= addr < PROFILE + 4 * PROFILE_WORDS * NUM_PROFILES:
            return Place("PROFILE", (addr - PROFILE) // 4)
        if HIT <= addr < HIT + 4 * RELEASE.hit_words:
            index = (addr - HIT) // 4
            return Place("HIT", index) if index < size.hit_words else OPEN
        return None

    def write_response(self, addr, strb):
        """OKAY or SLVERR, None where either is allowed."""
        place = self.place(addr)
        if strb != 0xF or place is None:
            return SLVERR
        return None if place is OPEN else OKAY

    def read_response(self, addr):
        place = self.place(addr)
        if place is None:
            return SLVERR
        return None if place is OPEN else OKAY

    # READ
    def read(self, addr, status):
        place = self.place(addr)
        if place is None or place is OPEN:
            return 0
        name, index = place.name, place.index
        size = self.size
        if name == "ID":
            return ID_VALUE
        if name == "CONFIG":
            return size.banks | (size.rows << 8) | (ROW_WIDTH << 24)
        if name == "VERSION":
            return VERSION_VALUE
        if name == "STATUS":
            return status.init_done | (status.busy << 1)
        if name == "SEQ":
            return status.next_seq
        if name == "IRQ_STATUS":
            return self.irq_status
        if name == "IRQ_ENABLE":
            return self.irq_enable
        if name == "IRQ_TEST":
            return 0
        if name == "ERR_INJECT":
            return self.inject
        settled = self.settled
        if name == "TABLE_MODES":
            return settled.frozen << 4 | settled.managed
        if name == "SCRUB_CTRL":
            return self.scrub_ctrl
        if name == "BANK_MAP":
            word = 0
            for byte in range(4):
                bank = 4 * index + byte
                if bank < size.banks:
                    assigned, table, rank = settled.bank_map[bank]
                    word |= ((assigned << 7) | (table << 5) | rank) << (8 * byte)
            return word
        if name == "VALID_COUNT":
            return settled.valid_count[index]
        if name in TABLE_COUNTERS.values():
            return self.counters[(name, index)]
        if name in self.counters:
            return self.counters[name]
        if name == "AD_ERR_SLOT":
            return self.slot_word(self.ad_err_slot)
        if name == "SHADOW_ERR_SLOT":
            return self.slot_word(self.shadow_err_slot)
        if name == "PARITY_ERR_SLOT":
            return self.slot_word(self.parity_err_slot)
        if name == "RANGE":
            return self.ranges[index]
        if name == "PROFILE":
            profile, word = divmod(index, PROFILE_WORDS)
            return self.profiles[profile][word]
        if name == "HIT":
            return (self.hit_bits >> (32 * index)) & WORD_MASK
        if name == "CNT_SEL":
            return self.cnt_sel
        if name == "CNT_CMD":
            return 0
        if name == "CNT_STATUS":
            return self.cnt_busy | (self.cnt_done << 1) | (self.cnt_error << 2)
        result = self.cnt_result
        if name == "CNT_BOUNDARY":
            return result.boundary
        if name == "CNT_PKT_LO":
            return result.pkts & WORD_MASK
        if name == "CNT_PKT_HI":
            return result.pkts >> 32
        if name == "CNT_BYTE_LO":
            return result.bytes & WORD_MASK
        if name == "CNT_BYTE_HI":
            return result.bytes >> 32
        if name == "CNT_ERR_SLOT":
            if self.cnt_err_slot is None:
                return 0
            kind, index = self.cnt_err_slot
            return (1 << 31) | (kind << 16) | index
        raise AssertionError(f"no read rule for {name}")

    @staticmethod
    def slot_word(slot):
        if slot is None:
            return 0
        return (1 << 31) | (slot.bank << 8) | slot.row

    # WRITE
    def write(self, addr, data):
        """A full-word write that was answered OKAY."""
        place = self.place(addr)
        if place is None or place is OPEN:
            return
        name, index = place.name, place.index
        if name == "IRQ_STATUS":
            self.irq_status &= ~data & IRQ_MASK
        elif name == "IRQ_ENABLE":
            self.irq_enable = data & IRQ_MASK
        elif name == "IRQ_TEST":
            self.irq_status |= data & IRQ_MASK
        elif name == "ERR_INJECT":
            self.inject = data & INJECT_MASK
        elif name == "SCRUB_CTRL":
            self.scrub_ctrl = data & SCRUB_CTRL_MASK
        elif name in TABLE_COUNTERS.values():
            self.counters[(name, index)] = 0
        elif name in self.counters:
            self.counters[name] = 0
        elif name == "RANGE":
            self.ranges[index] = data
        elif name == "PROFILE":
            profile, word = divmod(index, PROFILE_WORDS)
            self.profiles[profile][word] = data & PROFILE_WORD_MASKS[word]
        elif name == "HIT":
            self.hit_bits &= ~(data << (32 * index))
        elif name == "CNT_SEL":
            self.cnt_sel = data & CNT_SEL_MASK
        elif name == "CNT_CMD":
            self.command(data)

    def command(self, data):
        # Taken against the busy flag before this edge
        if self.cnt_busy or not data & 0x7:
            return
        highest = (data & 0x7).bit_length() - 1
        self.request = StatsReq(kind=self.cnt_sel >> CNT_SEL_KIND & 1, id=self.cnt_sel & 0xFFF,
                                clear=int(highest == CNT_CMD_READ_CLEAR),
                                clear_kind=int(highest == CNT_CMD_CLEAR_KIND))

    # ONE CLOCK
    def flat(self, slot):
        return slot.bank * self.size.rows + slot.row

    def hit_bit(self, slot):
        return (self.hit_bits >> self.flat(slot)) & 1

    def set_hit(self, slot, value):
        bit = 1 << self.flat(slot)
        self.hit_bits = (self.hit_bits | bit) if value else (self.hit_bits & ~bit)

    def step(self, inputs, write=None, status=None):
        """Advance one edge. write is (addr, data) when a write takes effect at it, status the
        status inputs sampled at it. Returns the queried bit as it was before this edge, None
        without a query."""
        queried = None

        # Settled copies load while no command executes
        if status is not None and not status.busy:
            self.settled = Settled.of(status)

        # Writer hit operation on the bits before this cycle's sets
        op = inputs.hit_op
        if op.op == HIT_QUERY:
            queried = self.hit_bit(op.dst)
            if op.clear:
                self.set_hit(op.dst, 0)
        elif op.op == HIT_MERGE:
            merged = self.hit_bit(op.dst) | self.hit_bit(op.src)
            self.set_hit(op.src, 0)
            self.set_hit(op.dst, merged)
        elif op.op == HIT_CLEAR:
            self.set_hit(op.dst, 0)

        # Injection fields used, then the register write, which wins
        for bit, (low, width) in enumerate(INJECT_FIELDS):
            if inputs.inject_used >> bit & 1:
                self.inject &= ~(((1 << width) - 1) << low)
        if inputs.stats_inject_used:
            low, width = INJECT_CNT
            self.inject &= ~(((1 << width) - 1) << low)
        self.request = None
        if write is not None:
            self.write(*write)

        # Counter command status, a command taken before a response
        if self.request is not None:
            self.cnt_busy, self.cnt_done, self.cnt_error = 1, 0, 0
        elif inputs.stats_resp_valid:
            self.cnt_busy, self.cnt_done, self.cnt_error = 0, 1, inputs.stats_resp.error
        if inputs.stats_resp_valid:
            self.cnt_result = inputs.stats_resp

        # Events after the clearing write
        for table in range(NUM_TABLES):
            self.count(("LOOKUP_CNT", table), inputs.lookup >> table & 1)
            self.count(("HIT_CNT", table), inputs.hit >> table & 1)
            self.count(("UPDATE_CNT", table), inputs.update >> table & 1)
        corrected = bin(inputs.ad_corrected & 3).count("1")
        uncorrectable = bin(inputs.ad_uncorrectable & 3).count("1")
        self.count("AD_CORR_CNT", corrected)
        self.count("AD_UNCORR_CNT", uncorrectable)
        self.count("CMD_ERR_CNT", inputs.cmd_error)
        self.count("SHADOW_ERR_CNT", inputs.shadow_err)
        self.count("REFRESH_DROP_CNT", inputs.refresh_drop)
        self.count("SCRUB_PASSES", inputs.bank_pass)
        self.count("PARITY_ERR_CNT", inputs.parity_err)
        self.count("CNT_ERR_CNT", bin(inputs.stats_uncorrectable & 3).count("1"))
        if corrected or uncorrectable:
            self.ad_err_slot = inputs.ad_err_slot
        if inputs.shadow_err:
            self.shadow_err_slot = inputs.shadow_err_slot
        if inputs.parity_err:
            self.parity_err_slot = inputs.parity_slot
        if inputs.stats_uncorrectable & 3:
            kind = 0 if inputs.stats_uncorrectable & 1 else 1
            self.cnt_err_slot = (kind, inputs.stats_err_index[kind])

        self.irq_status |= cause_bits(inputs)

        # Lookup hit sets last
        for win in (inputs.route_win, inputs.acl_win):
            if win.hit:
                self.set_hit(win.slot, 1)
        return queried

    def count(self, name, amount):
        self.counters[name] = (self.counters[name] + amount) & WORD_MASK

    # OUTPUTS
    @property
    def irq(self):
        return int(bool(self.irq_status & self.irq_enable))

    @property
    def scrub_bank_en(self):
        return self.scrub_ctrl >> SCRUB_BANK_EN & 1

    @property
    def scrub_shadow_en(self):
        return self.scrub_ctrl >> SCRUB_SHADOW_EN & 1

    def inject_field(self, field_place):
        low, width = field_place
        return (self.inject >> low) & ((1 << width) - 1)

    @property
    def stats_inject(self):
        """(flips, copies, kind, id) of the counter injection output"""
        flips = min(self.inject_field(INJECT_CNT), 2)
        return (flips, self.inject_field(INJECT_CNT_COPIES), self.cnt_sel >> CNT_SEL_KIND & 1,
                self.cnt_sel & 0xFFF)

    def profile_fields(self, profile):
        words = self.profiles[profile]
        fields = {}
        for name, word, low, width in PROFILE_FIELDS:
            fields[name] = (words[word] >> low) & ((1 << width) - 1)
        selects = []
        for index in range(ACL_KEY_BYTES):
            word, low = byte_sel_place(index)
            selects.append((words[word] >> low) & ((1 << BYTE_SEL_W) - 1))
        fields["acl_byte_sel"] = selects
        return fields

    def range_bounds(self, index):
        word = self.ranges[index]
        return word & 0xFFFF, word >> 16
