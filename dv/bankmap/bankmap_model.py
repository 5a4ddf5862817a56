from dataclasses import dataclass

NUM_TABLES = 4
DEST_NONE = 4


@dataclass(frozen=True)
class MapEntry:
    assigned: bool = False
    table: int = 0
    rank: int = 0


class BankMapModel:
    # Each table is kept as its list of banks in rank order, so ranks are
    # list positions and the move rules are plain list edits.

    def __init__(self, num_banks):
        self.num_banks = num_banks
        self.order = [[] for _ in range(NUM_TABLES)]

    def table_of(self, bank):
        for table, banks in enumerate(self.order):
            if bank in banks:
                return table
        return None

    def move(self, bank, dest, rank):
        table = self.table_of(bank)
        if table is not None:
            self.order[table].remove(bank)
        if dest != DEST_NONE:
            banks = self.order[dest]
            banks.insert(min(rank, len(banks)), bank)

    def entries(self):
        result = [MapEntry() for _ in range(self.num_banks)]
        for table, banks in enumerate(self.order):
            for rank, bank in enumerate(banks):
                result[bank] = MapEntry(True, table, rank)
        return result

    def owns_banks(self, table):
        return bool(self.order[table])


def bank_index_width(num_banks):
    return max(1, (num_banks - 1).bit_length())


def entry_width(num_banks):
    return 3 + bank_index_width(num_banks)


def num_banks_from_map_width(width):
    for log2 in range(0, 8):
        banks = 1 << log2
        if banks * entry_width(banks) == width:
            return banks
    raise ValueError(f"no bank count gives a map of {width} bits")


def pack_map(entries, num_banks):
    rank_w = bank_index_width(num_banks)
    word = 0
    for bank, entry in enumerate(entries):
        bits = (int(entry.assigned) << (2 + rank_w)) | (entry.table << rank_w) | entry.rank
        word |= bits << (bank * entry_width(num_banks))
    return word


def unpack_map(word, num_banks):
    rank_w = bank_index_width(num_banks)
    ew = entry_width(num_banks)
    entries = []
    for bank in range(num_banks):
        bits = (word >> (bank * ew)) & ((1 << ew) - 1)
        entries.append(MapEntry(bool(bits >> (2 + rank_w)), (bits >> rank_w) & 3,
                                bits & ((1 << rank_w) - 1)))
    return entries
