from dataclasses import dataclass, field

LANES = 4


@dataclass
class Key:
    en: bool = False
    lanes: list = field(default_factory=lambda: [0] * LANES)


@dataclass
class Write:
    en: bool = False
    row: int = 0
    width_log2: int = 0
    valid: list = field(default_factory=lambda: [0] * LANES)
    x: list = field(default_factory=lambda: [0] * LANES)
    y: list = field(default_factory=lambda: [0] * LANES)
    parity_invert: bool = False


@dataclass
class Read:
    en: bool = False
    row: int = 0


@dataclass
class Stimulus:
    key: Key = field(default_factory=Key)
    write: Write = field(default_factory=Write)
    read: Read = field(default_factory=Read)


@dataclass
class ReadData:
    valid: bool = False
    row_valid: bool = False
    x: int | None = None
    y: int | None = None
    parity: int | None = None


@dataclass
class Outputs:
    match: int = 0
    read: ReadData = field(default_factory=ReadData)


def bit_count(value):
    return bin(value).count("1")


class BankModel:
    """Rows hold (x, y) bit pairs: 10 matches key 1, 01 matches key 0,
    00 matches either and 11 matches nothing."""

    def __init__(self, rows, row_width):
        self.rows = rows
        self.row_width = row_width
        self.all_ones = (1 << row_width) - 1
        self.valid = [False] * rows
        self.x = [None] * rows
        self.y = [None] * rows
        self.parity = [None] * rows

    def row_matches(self, row, key):
        if not self.valid[row]:
            return False
        x = self.x[row]
        y = self.y[row]
        needs_one = x & ~y & self.all_ones
        needs_zero = y & ~x & self.all_ones
        never = x & y
        if never:
            return False
        return (key & needs_one) == needs_one and (key & needs_zero) == 0

    def search(self, key):
        if not key.en:
            return 0
        vector = 0
        for row in range(self.rows):
            if self.row_matches(row, key.lanes[row % LANES]):
                vector |= 1 << row
        return vector

    def read(self, request):
        if not request.en:
            return ReadData()
        row = request.row
        return ReadData(True, self.valid[row], self.x[row], self.y[row], self.parity[row])

    def write(self, request):
        if not request.en:
            return
        group = 1 << request.width_log2
        assert request.row % group == 0, "stimulus error: unaligned write"
        for entry_row in range(group):
            row = request.row + entry_row
            x = request.x[entry_row]
            y = request.y[entry_row]
            valid = bool(request.valid[entry_row])
            ones = bit_count(x) + bit_count(y) + int(valid)
            self.x[row] = x
            self.y[row] = y
            self.valid[row] = valid
            self.parity[row] = (ones & 1) ^ int(request.parity_invert and entry_row == 0)

    def step(self, stimulus):
        """Outputs one cycle after the stimulus; the write lands after the
        search and the read of the same cycle."""
        outputs = Outputs(self.search(stimulus.key), self.read(stimulus.read))
        self.write(stimulus.write)
        return outputs


def exact_row(value, width):
    """Row bits that match exactly one key value."""
    mask = (1 << width) - 1
    return value & mask, ~value & mask
