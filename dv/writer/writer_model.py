from dataclasses import dataclass, field

SOP_WRITE = 0
SOP_MOVE = 1
SOP_INVALIDATE = 2
SOP_AD_WRITE = 3
SOP_REFRESH = 4
SOP_CHECK = 5
SOP_HIT_QUERY = 6
SOP_SHADOW_FIX = 7
OP_NAMES = ["WRITE", "MOVE", "INVALIDATE", "AD_WRITE", "REFRESH", "CHECK", "HIT_QUERY", "SHADOW_FIX"]

SOP_OK = 0
SOP_SHADOW_ERR = 1
SOP_SKIPPED = 2

HIT_NONE = 0
HIT_QUERY = 1
HIT_MERGE = 2
HIT_CLEAR = 3

# Rows per entry as a shift for tables R4, R6, A4, A6
TABLE_WIDTH_LOG2 = [0, 1, 1, 2]

MAX_GROUP = 4
AD_W = 36  # counter id above the next hop or action
OWNER_W = 13
SEQ_W = 32
INJECT_BITS = 2  # injected flips use the lowest code bits


def clog2(value):
    return max(0, (value - 1).bit_length())


class Config:
    def __init__(self, num_banks, bank_rows, row_w, ad_write_delay):
        self.num_banks = num_banks
        self.bank_rows = bank_rows
        self.row_w = row_w
        self.ad_write_delay = ad_write_delay
        self.bank_w = max(1, clog2(num_banks))
        self.row_idx_w = clog2(bank_rows)
        self.num_quads = num_banks * bank_rows // MAX_GROUP
        slot = [("bank", self.bank_w), ("row", self.row_idx_w)]
        self.slot_w = self.bank_w + self.row_idx_w
        lanes = MAX_GROUP * row_w
        self.op_fields = [
            ("op", 4), ("dst", self.slot_w), ("src", self.slot_w), ("width_log2", 2),
            ("valid", MAX_GROUP), ("x", lanes), ("y", lanes), ("ad", AD_W), ("owner", OWNER_W),
            ("hit_clear", 1), ("retire_moved", 1), ("moved_to", self.slot_w), ("poison", 1),
        ]
        self.resp_fields = [
            ("status", 2), ("moved", 1), ("stamp", SEQ_W), ("hit", 1), ("err_slot", self.slot_w),
            ("owner", OWNER_W),
        ]
        self.bank_write_fields = [
            ("en", 1), ("slot", self.slot_w), ("width_log2", 2), ("valid", MAX_GROUP),
            ("x", lanes), ("y", lanes), ("parity_invert", 1),
        ]
        self.ad_write_fields = [("en", 1), ("slot", self.slot_w), ("data", AD_W), ("poison", 1),
                                ("inject_flips", 2)]
        self.hit_op_fields = [("op", 2), ("clear", 1), ("dst", self.slot_w), ("src", self.slot_w)]
        self.map_entry_fields = [("assigned", 1), ("table_id", 2), ("rank", self.bank_w)]
        self.slot_fields = slot

        # Extended Hamming code of one shadow word
        shadow_data_w = OWNER_W + AD_W + 1 + 2 * row_w
        self.shadow_code_w = shadow_data_w + clog2(shadow_data_w + clog2(shadow_data_w + 1) + 1) + 1

    # SLOTS
    def slot(self, bank, row):
        return (bank << self.row_idx_w) | row

    def bank_of(self, slot):
        return slot >> self.row_idx_w

    def row_of(self, slot):
        return slot & ((1 << self.row_idx_w) - 1)

    def flat(self, slot):
        return self.bank_of(slot) * self.bank_rows + self.row_of(slot)

    def base(self, slot, width_log2):
        width_log2 = min(width_log2, 2)
        return slot & ~((1 << width_log2) - 1)

    # LANES
    def pack_lanes(self, values):
        mask = (1 << self.row_w) - 1
        return sum((value & mask) << (lane * self.row_w) for lane, value in enumerate(values))

    def unpack_lanes(self, word):
        mask = (1 << self.row_w) - 1
        return [(word >> (lane * self.row_w)) & mask for lane in range(MAX_GROUP)]

    def pack_map(self, entries):
        entry_w = sum(width for _, width in self.map_entry_fields)
        word = 0
        for bank, entry in enumerate(entries):
            word |= pack(self.map_entry_fields, entry) << (bank * entry_w)
        return word


def pack(fields, values):
    word = 0
    for name, width in fields:
        value = values.get(name, 0)
        assert 0 <= value < (1 << width), f"{name}={value} does not fit {width} bits"
        word = (word << width) | value
    return word


def unpack(fields, word):
    values = {}
    for name, width in reversed(fields):
        values[name] = word & ((1 << width) - 1)
        word >>= width
    return values


@dataclass
class Op:
    kind: int
    dst: int = 0
    src: int = 0
    width_log2: int = 0
    valid: list = field(default_factory=lambda: [0] * MAX_GROUP)
    x: list = field(default_factory=lambda: [0] * MAX_GROUP)
    y: list = field(default_factory=lambda: [0] * MAX_GROUP)
    ad: int = 0
    owner: int = 0
    hit_clear: int = 0
    retire_moved: int = 0
    moved_to: int = 0
    poison: int = 0  # REFRESH: poison the data when the shadow read fails

    def fields(self, cfg):
        return {
            "op": self.kind, "dst": self.dst, "src": self.src, "width_log2": self.width_log2,
            "valid": sum(bit << lane for lane, bit in enumerate(self.valid)),
            "x": cfg.pack_lanes(self.x), "y": cfg.pack_lanes(self.y), "ad": self.ad,
            "owner": self.owner, "hit_clear": self.hit_clear, "retire_moved": self.retire_moved,
            "moved_to": self.moved_to, "poison": self.poison,
        }

    def describe(self, cfg):
        text = f"{OP_NAMES[self.kind]} dst={describe_slot(cfg, self.dst)} src={describe_slot(cfg, self.src)} w={self.width_log2}"
        if self.retire_moved:
            text += f" retire->{describe_slot(cfg, self.moved_to)}"
        return text


def describe_slot(cfg, slot):
    return f"({cfg.bank_of(slot)},{cfg.row_of(slot)})"


@dataclass
class Word:
    valid: int = 0
    x: int = 0
    y: int = 0
    ad: int = 0
    owner: int = 0
    flips: int = 0  # code bits inverted by injection since the word was written


@dataclass
class Inject:
    ad: int = 0
    shadow: int = 0
    parity: int = 0


@dataclass
class Effects:
    bank_write: dict = None
    ad_write: dict = None
    hit_op: dict = None
    respond: bool = False
    status: int = SOP_OK
    moved: int = 0
    err_slot: int = 0
    owner: int = 0
    shadow_err: int = None
    fixed: bool = False
    inject_used: set = field(default_factory=set)
    stored: tuple = None  # shadow group written, as base and width
    squash_set: bool = False


class WriterModel:
    """Shadow store, lost marks, valid counts and the effects of each operation.

    Injected flips land in the first word of the group written, and a word
    with one flip reads back corrected while two flips make it uncorrectable.
    An engine MOVE with an uncorrectable source sets the squash, and every
    engine operation after it is skipped until the squash is cleared.

    A read that finds uncorrectable words marks their rows lost and reports
    the lowest row that was not marked before, if any. Every shadow write
    removes the marks of the rows it writes."""

    def __init__(self, cfg):
        self.cfg = cfg
        self.words = [Word() for _ in range(cfg.num_banks * cfg.bank_rows)]
        self.lost = set()
        self.squash = False

    def upset(self, slot):
        self.words[self.cfg.flat(slot)].flips += 1

    def valid_counts(self):
        rows = self.cfg.bank_rows
        return [sum(self.words[bank * rows + row].valid for row in range(rows)) for bank in range(self.cfg.num_banks)]

    def group(self, base, width_log2):
        cfg = self.cfg
        return [cfg.flat(base) + row for row in range(1 << min(width_log2, 2))]

    def read(self, base, width_log2):
        """Words of the group and the indices of its uncorrectable rows."""
        rows = self.group(base, width_log2)
        failed = [index for index, flat in enumerate(rows) if self.words[flat].flips >= 2]
        return [self.words[flat] for flat in rows], failed

    def store(self, base, width_log2, words, inject, effects, keep=()):
        """Writes the group but the rows in keep. Injected flips land in the first word written."""
        rows = self.group(base, width_log2)
        effects.stored = (base, width_log2)
        flip = inject.shadow
        for index, flat in enumerate(rows):
            if index in keep:
                continue
            word = Word(words[index].valid, words[index].x, words[index].y, words[index].ad, words[index].owner, 0)
            if flip:
                word.flips = min(flip, 2)
                effects.inject_used.add("shadow")
                flip = 0
            self.words[flat] = word
            self.lost.discard(flat)

    def bank_write(self, base, width_log2, words, inject, effects):
        effects.bank_write = {
            "slot": base, "width_log2": width_log2,
            "valid": [word.valid for word in words], "x": [word.x for word in words],
            "y": [word.y for word in words], "parity_invert": 1 if inject.parity else 0,
        }
        if inject.parity:
            effects.inject_used.add("parity")

    def ad_write(self, base, data, inject, effects, poison=0):
        effects.ad_write = {"slot": base, "data": data, "poison": poison, "inject_flips": inject.ad}
        if inject.ad:
            effects.inject_used.add("ad")

    def retire_hit(self, op, base, effects):
        if op.retire_moved:
            effects.hit_op = {"op": HIT_MERGE, "dst": op.moved_to, "src": base}
        else:
            effects.hit_op = {"op": HIT_CLEAR, "dst": base}

    def fail(self, base, failed, effects, entry_log2):
        """The answer names the first failed row. The first entry of the group
        with a failed row not yet lost is counted at its lowest failed row, and
        its failed rows are marked."""
        cfg = self.cfg
        effects.status = SOP_SHADOW_ERR
        effects.err_slot = base + failed[0]
        first = cfg.flat(base)
        unmarked = [index for index in failed if first + index not in self.lost]
        if unmarked:
            entry = (first + unmarked[0]) >> entry_log2
            marks = [index for index in failed if (first + index) >> entry_log2 == entry]
            effects.shadow_err = base + marks[0]
            self.lost.update(first + index for index in marks)

    def preview(self, op, widths, engine=True):
        """Effects of an operation with no injection, leaving the store as it was."""
        words = list(self.words)
        lost = set(self.lost)
        squash = self.squash
        effects = self.execute(op, Inject(), widths, engine)
        self.words = words
        self.lost = lost
        self.squash = squash
        return effects

    def execute(self, op, inject, widths, engine=True):
        """widths holds the entry width of every bank's table, as a shift,
        when the operation reads the shadow store."""
        cfg = self.cfg
        effects = Effects(respond=engine)
        if engine and self.squash:
            effects.status = SOP_SKIPPED
            return effects
        width = op.width_log2
        dst = cfg.base(op.dst, width)
        src = cfg.base(op.src, width)
        rows = 1 << min(width, 2)
        entry_log2 = widths[cfg.bank_of(src)]

        if op.kind == SOP_WRITE:
            words = [Word(op.valid[i], op.x[i], op.y[i], op.ad, op.owner) for i in range(rows)]
            self.bank_write(dst, width, words, inject, effects)
            self.store(dst, width, words, inject, effects)
            self.ad_write(dst, op.ad, inject, effects)
            self.retire_hit(op, dst, effects)

        elif op.kind == SOP_INVALIDATE:
            words = [Word() for _ in range(rows)]
            self.bank_write(dst, width, words, inject, effects)
            self.store(dst, width, words, inject, effects)
            self.retire_hit(op, dst, effects)

        elif op.kind == SOP_MOVE:
            words, failed = self.read(src, width)
            if failed:
                self.fail(src, failed, effects, entry_log2)
                if engine:
                    self.squash = True
                    effects.squash_set = True
            else:
                effects.moved = 1
                self.bank_write(dst, width, words, inject, effects)
                self.ad_write(dst, words[0].ad, inject, effects)
                self.store(dst, width, words, inject, effects)
                self.retire_hit(op, dst, effects)

        elif op.kind == SOP_AD_WRITE:
            words = [Word(op.valid[i], op.x[i], op.y[i], op.ad, op.owner) for i in range(rows)]
            self.bank_write(dst, width, words, inject, effects)
            self.store(dst, width, words, inject, effects)
            self.ad_write(dst, op.ad, inject, effects)

        elif op.kind == SOP_CHECK:
            words, failed = self.read(src, width)
            if failed:
                self.fail(src, failed, effects, entry_log2)
            else:
                effects.owner = words[0].owner
                if any(word.flips == 1 for word in words):
                    effects.fixed = True
                    self.store(src, width, words, inject, effects)

        elif op.kind == SOP_HIT_QUERY:
            effects.hit_op = {"op": HIT_QUERY, "clear": op.hit_clear, "dst": dst}

        elif op.kind == SOP_REFRESH:
            words, failed = self.read(dst, width)
            if failed:
                self.fail(dst, failed, effects, entry_log2)
                if op.poison:
                    self.ad_write(dst, 0, inject, effects, poison=1)
            else:
                effects.fixed = any(word.flips == 1 for word in words)
                self.bank_write(dst, width, words, inject, effects)
                self.ad_write(dst, words[0].ad, inject, effects)
                self.store(dst, width, words, inject, effects)

        elif op.kind == SOP_SHADOW_FIX:
            quad = cfg.base(op.dst, 2)
            words, failed = self.read(quad, 2)
            if failed:
                self.fail(quad, failed, effects, entry_log2)
            if any(word.flips == 1 for word in words):
                effects.fixed = True
                self.store(quad, 2, words, inject, effects, keep=failed)

        else:
            raise ValueError(f"unknown operation {op.kind}")
        return effects

    def refresh_op(self, slot, bank_map, poison):
        """The refresh of a row covers its aligned group at its table's width."""
        entry = bank_map[self.cfg.bank_of(slot)]
        width = TABLE_WIDTH_LOG2[entry["table_id"]]
        base = self.cfg.base(slot, width)
        return Op(SOP_REFRESH, dst=base, src=base, width_log2=width, poison=poison)
