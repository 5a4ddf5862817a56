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
AD_W = 24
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
            ("hit_clear", 1), ("retire_moved", 1), ("moved_to", self.slot_w),
        ]
        self.resp_fields = [
            ("status", 2), ("moved", 1), ("stamp", SEQ_W), ("hit", 1), ("err_slot", self.slot_w),
            ("owner", OWNER_W),
        ]
        self.bank_write_fields = [
            ("en", 1), ("slot", self.slot_w), ("width_log2", 2), ("valid", MAX_GROUP),
            ("x", lanes), ("y", lanes), ("parity_invert", 1),
        ]
        self.ad_write_fields = [("en", 1), ("slot", self.slot_w), ("data", AD_W), ("inject_flips", 2)]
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

    def fields(self, cfg):
        return {
            "op": self.kind, "dst": self.dst, "src": self.src, "width_log2": self.width_log2,
            "valid": sum(bit << lane for lane, bit in enumerate(self.valid)),
            "x": cfg.pack_lanes(self.x), "y": cfg.pack_lanes(self.y), "ad": self.ad,
            "owner": self.owner, "hit_clear": self.hit_clear, "retire_moved": self.retire_moved,
            "moved_to": self.moved_to,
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
    """Shadow store, valid counts and the effects of each operation.

    Injected flips land in the first word of the group written, and a word
    with one flip reads back corrected while two flips make it uncorrectable.
    An engine MOVE with an uncorrectable source sets the squash, and every
    engine operation after it is skipped until the squash is cleared."""

    def __init__(self, cfg):
        self.cfg = cfg
        self.words = [Word() for _ in range(cfg.num_banks * cfg.bank_rows)]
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
        """Words of the group and the first uncorrectable row, if any."""
        rows = self.group(base, width_log2)
        failed = next((index for index, flat in enumerate(rows) if self.words[flat].flips >= 2), None)
        return [self.words[flat] for flat in rows], failed

    def store(self, base, width_log2, words, inject, effects):
        rows = self.group(base, width_log2)
        effects.stored = (base, width_log2)
        for index, flat in enumerate(rows):
            word = Word(words[index].valid, words[index].x, words[index].y, words[index].ad, words[index].owner, 0)
            if index == 0 and inject.shadow:
                word.flips = min(inject.shadow, 2)
                effects.inject_used.add("shadow")
            self.words[flat] = word

    def bank_write(self, base, width_log2, words, inject, effects):
        effects.bank_write = {
            "slot": base, "width_log2": width_log2,
            "valid": [word.valid for word in words], "x": [word.x for word in words],
            "y": [word.y for word in words], "parity_invert": 1 if inject.parity else 0,
        }
        if inject.parity:
            effects.inject_used.add("parity")

    def ad_write(self, base, data, inject, effects):
        effects.ad_write = {"slot": base, "data": data, "inject_flips": inject.ad}
        if inject.ad:
            effects.inject_used.add("ad")

    def retire_hit(self, op, base, effects):
        if op.retire_moved:
            effects.hit_op = {"op": HIT_MERGE, "dst": op.moved_to, "src": base}
        else:
            effects.hit_op = {"op": HIT_CLEAR, "dst": base}

    def fail(self, base, failed, effects):
        slot = base + failed
        effects.status = SOP_SHADOW_ERR
        effects.err_slot = slot
        effects.shadow_err = slot

    def preview(self, op, engine=True):
        """Effects of an operation with no injection, leaving the store as it was."""
        words = list(self.words)
        squash = self.squash
        effects = self.execute(op, Inject(), engine)
        self.words = words
        self.squash = squash
        return effects

    def execute(self, op, inject, engine=True):
        cfg = self.cfg
        effects = Effects(respond=engine)
        if engine and self.squash:
            effects.status = SOP_SKIPPED
            return effects
        width = op.width_log2
        dst = cfg.base(op.dst, width)
        src = cfg.base(op.src, width)
        rows = 1 << min(width, 2)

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
            if failed is not None:
                self.fail(src, failed, effects)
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
            words, failed = self.read(dst, width)
            if failed is not None:
                self.fail(dst, failed, effects)
            else:
                words = [Word(word.valid, word.x, word.y, op.ad, word.owner) for word in words]
                self.store(dst, width, words, inject, effects)
                self.ad_write(dst, op.ad, inject, effects)

        elif op.kind == SOP_CHECK:
            words, failed = self.read(src, width)
            if failed is not None:
                self.fail(src, failed, effects)
            else:
                effects.owner = words[0].owner
                if any(word.flips == 1 for word in words):
                    effects.fixed = True
                    self.store(src, width, words, inject, effects)

        elif op.kind == SOP_HIT_QUERY:
            effects.hit_op = {"op": HIT_QUERY, "clear": op.hit_clear, "dst": dst}

        elif op.kind == SOP_REFRESH:
            words, failed = self.read(dst, width)
            if failed is not None:
                self.fail(dst, failed, effects)
            else:
                effects.fixed = any(word.flips == 1 for word in words)
                self.bank_write(dst, width, words, inject, effects)
                self.ad_write(dst, words[0].ad, inject, effects)
                self.store(dst, width, words, inject, effects)

        elif op.kind == SOP_SHADOW_FIX:
            quad = cfg.base(op.dst, 2)
            words, failed = self.read(quad, 2)
            if failed is not None:
                self.fail(quad, failed, effects)
            elif any(word.flips == 1 for word in words):
                effects.fixed = True
                self.store(quad, 2, words, inject, effects)

        else:
            raise ValueError(f"unknown operation {op.kind}")
        return effects

    def refresh_op(self, slot, bank_map):
        """The refresh of a row covers its aligned group at its table's width."""
        entry = bank_map[self.cfg.bank_of(slot)]
        width = TABLE_WIDTH_LOG2[entry["table_id"]]
        base = self.cfg.base(slot, width)
        return Op(SOP_REFRESH, dst=base, src=base, width_log2=width)
