from dataclasses import dataclass

from solmodel import ROWS_PER_ENTRY, Table, bank_move, hit_query, slot_write
from solmodel.keys import SEL_HEADER_LAST, SEL_PROFILE, SEL_ZERO
from solmodel.spec import ROW_BITS, ones

from .headers import HeaderBuilder
from .profiles import STANDARD_PAIRS

VRF_BITS = 12
DEST_NONE = 4


@dataclass
class SlotEntry:
    table: int
    value: int
    mask: int
    data: int


def prefix_mask(table, length):
    """Care mask of a route prefix laid out as the table's key slice."""
    width = ROWS_PER_ENTRY[table] * ROW_BITS
    address_bits = 32 if table == Table.R4 else 128
    vrf = ones(VRF_BITS) << (width - VRF_BITS)
    address = (ones(length) << (address_bits - length)) << (width - VRF_BITS - address_bits)
    return vrf | address


def prefix_value(table, vrf, address, length):
    width = ROWS_PER_ENTRY[table] * ROW_BITS
    address_bits = 32 if table == Table.R4 else 128
    value = (vrf & ones(VRF_BITS)) << (width - VRF_BITS)
    value |= (address & ones(address_bits)) << (width - VRF_BITS - address_bits)
    return value & prefix_mask(table, length)


class RawTables:
    """Host view of the raw tables: bank owners, ranks and the entries written.

    The view assumes every command it proposes succeeds as planned. The model,
    not this view, decides what the block must answer.
    """

    def __init__(self, config, rng, profiles=None, vrfs=(1, 2, 0xFFF)):
        self.config = config
        self.rng = rng
        self.headers = HeaderBuilder(rng)
        self.profiles = profiles or {}
        self.vrfs = list(vrfs)
        self.owner = [None] * config.num_banks
        self.slots = {}
        self.tag = 0

    # BANKS AND SLOTS

    def next_tag(self):
        self.tag = (self.tag + 1) & 0xFFFF
        return self.tag

    def banks_of(self, table):
        return [b for b, owner in enumerate(self.owner) if owner == table]

    def bank_is_empty(self, bank):
        return not any(b == bank for b, _ in self.slots)

    def free_rows(self, table):
        rows = ROWS_PER_ENTRY[table]
        return [
            (bank, row)
            for bank in self.banks_of(table)
            for row in range(0, self.config.bank_rows, rows)
            if (bank, row) not in self.slots
        ]

    def entries_of(self, table):
        return [(slot, entry) for slot, entry in self.slots.items() if entry.table == table]

    # COMMANDS

    def move(self, bank, destination, rank=0):
        if self.bank_is_empty(bank):
            self.owner[bank] = None if destination == DEST_NONE else Table(destination)
        return bank_move(self.next_tag(), bank, destination, rank)

    def legal_slot(self, table, bank, row):
        return (
            bank < self.config.num_banks
            and self.owner[bank] == table
            and row < self.config.bank_rows
            and row % ROWS_PER_ENTRY[table] == 0
        )

    def write(self, table, bank, row, value, mask, data):
        if self.legal_slot(table, bank, row):
            self.slots[(bank, row)] = SlotEntry(table, value, mask, data)
        return slot_write(self.next_tag(), table, bank, row, value, mask, data)

    def invalidate(self, table, bank, row):
        if self.legal_slot(table, bank, row):
            self.slots.pop((bank, row), None)
        return slot_write(self.next_tag(), table, bank, row, 0, 0, 0, valid=False)

    def query(self, table, bank, row, clear):
        return hit_query(self.next_tag(), table, bank, row, clear)

    # ENTRIES

    def route_entry(self, table):
        address_bits = 32 if table == Table.R4 else 128
        length = self.rng.choice([0, address_bits, self.rng.randint(0, address_bits)])
        vrf = self.rng.choice(self.vrfs)
        address = self.rng.getrandbits(address_bits)
        if self.rng.random() < 0.5:
            # Short prefixes near 10/8 make nested matches likely
            address = (0x0A << (address_bits - 8)) | (address >> 8 if self.rng.random() < 0.5 else 0)
        return prefix_value(table, vrf, address, length), prefix_mask(table, length)

    def acl_entry(self, table, selectors=None):
        width = ROWS_PER_ENTRY[table] * ROW_BITS
        key_bytes = width // 8
        value = 0
        mask = 0
        for k in range(key_bytes):
            selector = selectors[k] if selectors else k
            shift = width - 8 - 8 * k
            if selector <= SEL_HEADER_LAST:
                if self.rng.random() < 0.35:
                    care = self.rng.choice([0xFF, 0xFF, 0xF0, 0x80])
                    byte = self.rng.getrandbits(8) & care
                else:
                    care = byte = 0
            elif selector < SEL_PROFILE:
                if self.rng.random() < 0.3:
                    care = byte = 1 << self.rng.randrange(8)
                else:
                    care = byte = 0
            elif selector >= SEL_ZERO and self.rng.random() < 0.3:
                care, byte = 0xFF, 0
            else:
                care = byte = 0
            value |= byte << shift
            mask |= care << shift
        return value, mask

    def random_entry(self, table, selectors=None):
        if table in (Table.R4, Table.R6):
            if self.rng.random() < 0.85:
                return self.route_entry(table)
            width = ROWS_PER_ENTRY[table] * ROW_BITS
            mask = self.rng.getrandbits(width) & self.rng.getrandbits(width)
            return self.rng.getrandbits(width) & mask, mask
        return self.acl_entry(table, selectors)

    # RANDOM STREAMS

    def acl_selectors(self, table):
        for number, pair in STANDARD_PAIRS.items():
            if pair[1] == table.name and number in self.profiles:
                return self.profiles[number].acl_byte_sel
        return None

    def random_command(self, tables=(Table.R4, Table.R6, Table.A4, Table.A6)):
        """One SLOT_WRITE, BANK_MOVE or HIT_QUERY, mostly legal."""
        rng = self.rng
        choice = rng.random()
        owned = [t for t in tables if self.banks_of(t)]
        if choice < 0.12 or not owned:
            empty = [b for b in range(self.config.num_banks) if self.bank_is_empty(b)]
            bank = rng.choice(empty) if empty and rng.random() < 0.9 else rng.randrange(self.config.num_banks)
            destination = rng.choice(list(tables) + [DEST_NONE])
            return self.move(bank, destination, rng.randrange(16))
        table = rng.choice(owned)
        entries = self.entries_of(table)
        if choice < 0.25 and entries:
            (bank, row), _ = rng.choice(entries)
            return self.query(table, bank, row, rng.random() < 0.5)
        if choice < 0.40 and entries:
            (bank, row), _ = rng.choice(entries)
            return self.invalidate(table, bank, row)
        if choice < 0.45:
            bank = rng.randrange(self.config.num_banks)
            row = rng.randrange(0, self.config.bank_rows)
            value, mask = self.random_entry(table, self.acl_selectors(table))
            return self.write(table, bank, row, value, mask, rng.getrandbits(24))
        free = self.free_rows(table)
        if rng.random() < 0.2 and entries:
            bank, row = rng.choice(entries)[0]
        elif free:
            # Early rows of early banks keep table order interesting
            bank, row = min(rng.sample(free, min(3, len(free))))
        else:
            bank, row = rng.choice(entries)[0]
        value, mask = self.random_entry(table, self.acl_selectors(table))
        return self.write(table, bank, row, value, mask, rng.getrandbits(24))

    def lookup(self, ranges, hit_ratio=0.8):
        """Header and TUSER of one request on a standard profile."""
        rng = self.rng
        number = rng.choice(sorted(self.profiles))
        profile = self.profiles[number]
        tuser = number | rng.getrandbits(16) << 4
        route, acl = profile.route_table, profile.acl_table
        header = self.headers.random_header()
        targets = [t for t in (route, acl) if t is not None and self.entries_of(t)]
        if targets and rng.random() < hit_ratio:
            for table in rng.sample(targets, len(targets)):
                _, entry = rng.choice(self.entries_of(table))
                if table in (Table.R4, Table.R6):
                    header = self.headers.route_header(profile, table, entry.value, entry.mask, header)
                else:
                    header = self.headers.acl_header(profile, ranges, table, entry.value, entry.mask, header)
        return header, tuser
