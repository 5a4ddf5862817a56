from dataclasses import dataclass

TBL_R4 = 0
TBL_R6 = 1
TBL_A4 = 2
TBL_A6 = 3
ROUTE_TABLES = (TBL_R4, TBL_R6)
ACL_TABLES = (TBL_A4, TBL_A6)

# rows per entry
ENTRY_ROWS = {TBL_R4: 1, TBL_R6: 2, TBL_A4: 2, TBL_A6: 4}


@dataclass(frozen=True)
class MapEntry:
    assigned: bool = False
    table: int = TBL_R4
    rank: int = 0


@dataclass(frozen=True)
class Winner:
    hit: bool = False
    bank: int = 0
    row: int = 0


def first_entry(match, rows, table):
    """Base row of the first entry whose rows all match, or None."""
    size = ENTRY_ROWS[table]
    group = (1 << size) - 1
    for base in range(0, rows, size):
        if (match >> base) & group == group:
            return base
    return None


def merge(candidates):
    """Candidates are (rank, bank, row) of hit banks of one kind of table."""
    if not candidates:
        return Winner()
    candidates = sorted(candidates)
    if len(candidates) > 1:
        assert candidates[0][0] != candidates[1][0], "stimulus error: two hit banks share a rank"
    rank, bank, row = candidates[0]
    return Winner(True, bank, row)


def lookup(matches, bank_map, rows):
    """Route and ACL winners of one lookup, from its per-bank match vectors
    and the bank map in force for it."""
    route = []
    acl = []
    for bank, (match, entry) in enumerate(zip(matches, bank_map)):
        if not entry.assigned:
            continue
        base = first_entry(match, rows, entry.table)
        if base is None:
            continue
        if entry.table in ROUTE_TABLES:
            route.append((entry.rank, bank, base))
        else:
            acl.append((entry.rank, bank, base))
    return merge(route), merge(acl)
