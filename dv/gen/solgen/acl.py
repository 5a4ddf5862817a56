from dataclasses import dataclass

from solmodel import ROWS_PER_ENTRY, Table, acl_delete, acl_insert, hit_query_rule
from solmodel.keys import (
    SEL_DST_RANGE_HIGH,
    SEL_DST_RANGE_LOW,
    SEL_PROFILE,
    SEL_SRC_RANGE_HIGH,
    SEL_SRC_RANGE_LOW,
)
from solmodel.spec import NUM_CLASSES, ROW_BITS, RULE_ID_BITS, ones

from .headers import HeaderBuilder
from .profiles import DST_PORT_OFFSET, SRC_PORT_OFFSET, STANDARD_PAIRS

SRC_ADDR_START = 2
DST_ADDR_START = 22
DST_ADDR_BYTES = 4
PROTO_BYTE = 26
PROTOCOLS = (6, 17, 1)
PREFIX_BASES = 3
ACTION_ID_BITS = 12


@dataclass
class AclRule:
    table: int
    rule_class: int
    value: int
    mask: int
    action: int


def key_layout(selectors, key_bytes):
    """Key byte positions of the fields a rule can match, from a profile's byte selectors."""

    def run_from(start, limit):
        if start not in selectors[:key_bytes]:
            return []
        first = selectors.index(start)
        run = [first]
        while len(run) < limit and run[-1] + 1 < key_bytes and selectors[run[-1] + 1] == selectors[run[-1]] + 1:
            run.append(run[-1] + 1)
        return run

    def where(*wanted):
        return [k for k in range(key_bytes) if selectors[k] in wanted]

    return {
        "profile": where(SEL_PROFILE),
        "proto": where(PROTO_BYTE),
        "src_addr": run_from(SRC_ADDR_START, 16),
        "dst_addr": run_from(DST_ADDR_START, DST_ADDR_BYTES),
        "src_range": where(SEL_SRC_RANGE_HIGH, SEL_SRC_RANGE_LOW),
        "dst_range": where(SEL_DST_RANGE_HIGH, SEL_DST_RANGE_LOW),
        "src_port": where(SRC_PORT_OFFSET, SRC_PORT_OFFSET + 1),
        "dst_port": where(DST_PORT_OFFSET, DST_PORT_OFFSET + 1),
    }


class AclRules:
    """Host view of the managed ACL tables: live rules by id, each with an action of its own.

    Rules overlap on nested address prefixes, protocol, port ranges and exact
    ports, and take their classes from a short list, so that lookups often
    match several rules and several of one class. The view assumes that every
    command it proposes succeeds as planned; the model decides. When distinct
    is set, no two live rules of a table share a value and mask, for benches
    that tell rules apart by their rows on the bank-write bus.
    """

    def __init__(self, config, rng, profiles, ranges, classes=None, distinct=False):
        self.config = config
        self.rng = rng
        self.headers = HeaderBuilder(rng)
        self.profiles = profiles
        self.ranges = ranges
        self.live = {}
        self.banks = {Table.A4: 0, Table.A6: 0}
        self.serial = 0
        self.tag = 0
        self.distinct = distinct
        self.classes = classes or sorted({0, 1, 31, 32, 62, 63} | set(rng.sample(range(NUM_CLASSES), 6)))
        self.searching = {
            table: [n for n, pair in STANDARD_PAIRS.items() if pair[1] == table.name and n in profiles]
            for table in (Table.A4, Table.A6)
        }
        self.layout = {}
        self.bases = {}
        for table, numbers in self.searching.items():
            if not numbers:
                continue
            key_bytes = self.width(table) // 8
            layout = key_layout(profiles[numbers[0]].acl_byte_sel, key_bytes)
            self.layout[table] = layout
            self.bases[table] = {
                name: [rng.getrandbits(8 * len(layout[name])) for _ in range(PREFIX_BASES)]
                for name in ("src_addr", "dst_addr")
            }

    @staticmethod
    def width(table):
        return ROWS_PER_ENTRY[Table(table)] * ROW_BITS

    # VIEW

    def next_tag(self):
        self.tag = (self.tag + 1) & 0xFFFF
        return self.tag

    def capacity(self, table):
        return self.banks[table] * self.config.entries_per_bank(table)

    def rules_of(self, table):
        return [rule_id for rule_id, rule in self.live.items() if rule.table == table]

    def is_full(self, table):
        return len(self.rules_of(table)) >= self.capacity(table)

    def free_id(self):
        while True:
            rule_id = self.rng.getrandbits(RULE_ID_BITS)
            if rule_id not in self.live:
                return rule_id

    def next_action(self, rule_id):
        self.serial += 1
        return ((self.serial << ACTION_ID_BITS) | rule_id) & ones(24)

    # RULES

    def _put(self, value, mask, table, positions, field_value, field_mask):
        width = self.width(table)
        count = len(positions)
        for index, position in enumerate(positions):
            shift = width - 8 - 8 * position
            byte_shift = 8 * (count - 1 - index)
            value |= ((field_value >> byte_shift) & 0xFF) << shift
            mask |= ((field_mask >> byte_shift) & 0xFF) << shift
        return value, mask

    def _prefix(self, table, name):
        bits = 8 * len(self.layout[table][name])
        base = self.rng.choice(self.bases[table][name])
        length = self.rng.choice([0, bits // 4, bits // 2, bits - 8, bits, self.rng.randint(0, bits)])
        care = ones(length) << (bits - length)
        return base & care, care

    def random_rule(self, table):
        """Value and mask of a rule over the fields of the table's key."""
        rng = self.rng
        layout = self.layout[table]
        value = mask = 0

        def maybe(chance, name, field_value, field_mask):
            nonlocal value, mask
            if rng.random() < chance and layout[name]:
                value, mask = self._put(value, mask, table, layout[name], field_value, field_mask)
                return True
            return False

        maybe(0.7, "src_addr", *self._prefix(table, "src_addr"))
        maybe(0.5, "dst_addr", *self._prefix(table, "dst_addr"))
        maybe(0.3, "proto", rng.choice(PROTOCOLS), 0xFF)
        maybe(0.15, "profile", rng.choice(self.searching[table]), 0xFF)
        for side in ("src", "dst"):
            bit = 1 << rng.randrange(16)
            wanted = bit if rng.random() < 0.8 else 0
            if not maybe(0.35, f"{side}_range", wanted, bit):
                maybe(0.1, f"{side}_port", rng.getrandbits(16), 0xFFFF)
        return value, mask

    # COMMANDS

    def insert(self, table, rule_class=None, rule_id=None):
        """A new rule, or a replacement when the id is live in the table."""
        rule_id = self.free_id() if rule_id is None else rule_id
        live = self.live.get(rule_id)
        if rule_class is None:
            rule_class = live.rule_class if live else self.rng.choice(self.classes)
        value, mask = self.random_rule(table)
        if self.distinct:
            taken = {(rule.value, rule.mask) for other, rule in self.live.items()
                     if rule.table == table and other != rule_id}
            while (value, mask) in taken:
                value, mask = self.random_rule(table)
        action = self.next_action(rule_id)
        replace = live is not None and live.table == table and live.rule_class == rule_class
        if replace or (live is None and not self.is_full(table)):
            self.live[rule_id] = AclRule(table, rule_class, value, mask, action)
        return acl_insert(self.next_tag(), table, rule_class, rule_id, action, value, mask)

    def replace(self, rule_id):
        rule = self.live[rule_id]
        return self.insert(rule.table, rule.rule_class, rule_id)

    def delete(self, table, rule_id):
        rule = self.live.get(rule_id)
        if rule is not None and rule.table == table:
            del self.live[rule_id]
        return acl_delete(self.next_tag(), table, rule_id)

    def query(self, table, rule_id, clear=False):
        return hit_query_rule(self.next_tag(), table, rule_id, clear)

    def random_command(self, table, fill=0.95):
        """Inserts until the table holds fill of its capacity, then a mix around that level."""
        rng = self.rng
        live = self.rules_of(table)
        level = len(live) / max(1, self.capacity(table))
        choice = rng.random()
        if live and choice < 0.05:
            return self.query(table, rng.choice(live), rng.random() < 0.5)
        if live and choice < 0.10:
            return self.replace(rng.choice(live))
        if live and (choice < 0.18 or (level >= fill and choice < 0.6)):
            return self.delete(table, rng.choice(live))
        if level >= fill and live:
            return self.replace(rng.choice(live))
        return self.insert(table)

    # LOOKUPS

    def lookup(self, table, hit_ratio=0.85):
        """Header and TUSER of a request on a profile that searches the table, mostly aimed at a rule."""
        rng = self.rng
        number = rng.choice(self.searching[table])
        live = self.rules_of(table)
        header = self.headers.random_header()
        if live and rng.random() < hit_ratio:
            rule = self.live[rng.choice(live)]
            profile_byte = self.layout[table]["profile"]
            if profile_byte:
                shift = self.width(table) - 8 - 8 * profile_byte[0]
                if (rule.mask >> shift) & 0xFF:
                    number = (rule.value >> shift) & 0xFF
            header = self.headers.acl_header(self.profiles[number], self.ranges, table, rule.value, rule.mask)
        return header, number | rng.getrandbits(16) << 4
