from dataclasses import dataclass, field

from .cao import Route, RouteTable, chain_length, pool_distance
from .checks import CheckFailure, replay
from .ops import KEY_MISSING, MALFORMED, MOVE, OK, REWRITE, TABLE_FULL
from .plo import AclTable
from .specs import AclSpec, RouteSpec


@dataclass
class Finding:
    kind: str  # "distance" or "moves"
    sequence: tuple
    detail: str


@dataclass
class RouteRun:
    """A route table, its rule set kept apart from placement, and the checks."""

    width: int
    slots: int
    table: RouteTable = None
    rules: dict = field(default_factory=dict)
    sequence: list = field(default_factory=list)
    findings: list = field(default_factory=list)
    moves: list = field(default_factory=list)
    options: dict = field(default_factory=dict)

    def __post_init__(self):
        if self.table is None:
            self.table = RouteTable(self.width, self.slots, **self.options)
        self.spec = RouteSpec(self.width)
        for entry in self.table.array.slots:
            if entry is not None:
                self.rules[entry.prefix] = entry

    def longest_chain(self):
        entries = self.table.entries()
        return max((chain_length(self.table, key, entries) for key in entries), default=0)

    def insert(self, prefix, data=0):
        return self._run(("insert", str(prefix), data), lambda: self.table.insert(prefix, data), prefix, data)

    def delete(self, prefix):
        return self._run(("delete", str(prefix)), lambda: self.table.delete(prefix), prefix, None)

    def _run(self, command, action, prefix, data):
        start = list(self.table.array.slots)
        before = set(self.rules.values())
        longest_before = self.longest_chain()
        self.sequence.append(command)

        outcome = action()

        after = dict(self.rules)
        if command[0] == "insert":
            if prefix in self.rules:
                expected = REWRITE
                after[prefix] = Route(prefix, data)
            elif len(self.rules) == self.slots:
                expected = TABLE_FULL
            else:
                expected = OK
                after[prefix] = Route(prefix, data)
        else:
            expected = OK if prefix in self.rules else "KEY_MISSING"
            after.pop(prefix, None)
        if outcome.status != expected:
            raise CheckFailure(f"{command} returned {outcome.status}, expected {expected}")
        if outcome.status not in (OK, REWRITE) and outcome.ops:
            raise CheckFailure(f"{command} failed with operations")

        final = replay(self.spec, start, outcome.ops, before, set(after.values()))
        if final != self.table.array.slots:
            raise CheckFailure("model array differs from the replayed operations")
        self.rules = after
        self._check_table()

        moves = sum(1 for op in outcome.ops if op.kind == MOVE)
        self.moves.append(moves)
        longest = max(longest_before, self.longest_chain())
        if self.table.restore == "one_hop":
            if moves > longest:
                raise CheckFailure(f"{command} took {moves} moves, cap {longest}")
            if command[0] == "delete" and self.table.lapse is not None:
                self._note("hop", f"no hop: {self.table.lapse}")
        if moves > longest // 2 + 1:
            self._note("moves", f"{moves} moves ({outcome.hops} restore hops), longest chain {longest}, "
                       f"bound {longest // 2 + 1}")
        self._check_distance()
        return outcome

    def _note(self, kind, detail):
        self.findings.append(Finding(kind, tuple(self.sequence), detail))

    def _check_table(self):
        table = self.table
        for slot, entry in enumerate(table.array.slots):
            inside = table.pool_first <= slot < table.pool_end
            if inside == (entry is not None):
                raise CheckFailure(f"slot {slot} breaks the pool [{table.pool_first}, {table.pool_end})")
        check_trie(table)

    def _check_distance(self):
        table = self.table
        entries = table.entries()
        for key in entries:
            distance = pool_distance(table, key, entries)
            length = chain_length(table, key, entries)
            if 2 * distance > length:
                self._note("distance", f"{key} has {distance} chain members before the pool on a chain of {length}")
                return


def check_trie(table):
    """Compare every trie field with its value recomputed from the array."""
    entries = table.entries()
    trie = table.trie
    stored = {key for key, node in trie.nodes.items() if node.is_prefix}
    if stored != set(entries):
        raise CheckFailure(f"trie holds {sorted(map(str, stored))}, array {sorted(map(str, entries))}")

    def children(key):
        below = [other for other in entries if other != key and key.covers(other)]
        return [other for other in below
                if not any(middle != other and middle in below and middle.covers(other) for middle in below)]

    def height(key):
        return 1 + max((height(child) for child in children(key)), default=0)

    for key, slot in entries.items():
        node = trie.node(key)
        if node.slot != slot:
            raise CheckFailure(f"{key} slot {node.slot}, array {slot}")
        kids = children(key)
        if node.wt != height(key):
            raise CheckFailure(f"{key} wt {node.wt}, expected {height(key)}")
        if kids:
            if node.wt_ptr not in kids or height(node.wt_ptr) != node.wt - 1:
                raise CheckFailure(f"{key} wt_ptr {node.wt_ptr} is not a heaviest prefix-child")
            highest = max(kids, key=lambda child: entries[child])
            if node.hcld_ptr != highest:
                raise CheckFailure(f"{key} hcld_ptr {node.hcld_ptr}, expected {highest}")
        elif node.wt_ptr is not None or node.hcld_ptr is not None:
            raise CheckFailure(f"{key} is a leaf with child pointers")


@dataclass
class AclRun:
    slots: int
    classes: int
    width: int = 3
    table: "AclTable" = None
    rules: dict = field(default_factory=dict)
    sequence: list = field(default_factory=list)
    moves: list = field(default_factory=list)

    def __post_init__(self):
        if self.table is None:
            self.table = AclTable(self.slots, self.classes)
        self.spec = AclSpec(self.width)
        for entry in self.table.array.slots:
            if entry is not None:
                self.rules[entry.rule_id] = entry

    def insert(self, rule):
        command = ("insert", str(rule), rule.action)
        after = dict(self.rules)
        live = self.rules.get(rule.rule_id)
        if live is not None:
            expected = REWRITE if live.klass == rule.klass else MALFORMED
            if expected == REWRITE:
                after[rule.rule_id] = rule
        elif len(self.rules) == self.slots:
            expected = TABLE_FULL
        else:
            expected = OK
            after[rule.rule_id] = rule
        return self._run(command, lambda: self.table.insert(rule), expected, after, rule.klass)

    def delete(self, rule_id):
        after = dict(self.rules)
        live = after.pop(rule_id, None)
        expected = OK if live is not None else KEY_MISSING
        klass = live.klass if live is not None else None
        return self._run(("delete", f"r{rule_id}"), lambda: self.table.delete(rule_id), expected, after, klass)

    def _run(self, command, action, expected, after, klass):
        start = list(self.table.array.slots)
        before = set(self.rules.values())
        self.sequence.append(command)
        outcome = action()
        if outcome.status != expected:
            raise CheckFailure(f"{command} returned {outcome.status}, expected {expected}")
        if outcome.status not in (OK, REWRITE) and outcome.ops:
            raise CheckFailure(f"{command} failed with operations")
        final = replay(self.spec, start, outcome.ops, before, set(after.values()))
        if final != self.table.array.slots:
            raise CheckFailure("model array differs from the replayed operations")
        self.rules = after
        self._check_runs()

        moves = sum(1 for op in outcome.ops if op.kind == MOVE)
        self.moves.append(moves)
        if outcome.status == OK:
            half = self.classes // 2
            nearer = range(klass + 1, half) if klass < half else range(half, klass)
            between = sum(1 for other in nearer if any(rule.klass == other for rule in self.rules.values()))
            limit = between + (1 if command[0] == "delete" else 0)
            if moves > limit or moves > half:
                raise CheckFailure(f"{command} took {moves} moves, limit {limit}")
        return outcome

    def _check_runs(self):
        table = self.table
        half = self.classes // 2
        if table.start[0] != 0 or table.end[self.classes - 1] != self.slots:
            raise CheckFailure("class runs do not reach the table ends")
        for klass in range(self.classes):
            if klass not in (half - 1, self.classes - 1) and table.end[klass] != table.start[klass + 1]:
                raise CheckFailure(f"gap after class {klass}")
            for slot in range(table.start[klass], table.end[klass]):
                entry = table.array.slots[slot]
                if entry is None or entry.klass != klass:
                    raise CheckFailure(f"slot {slot} in the run of class {klass} holds {entry}")
        for slot in range(table.pool_first, table.pool_end):
            if table.array.slots[slot] is not None:
                raise CheckFailure(f"pool slot {slot} is valid")
        for rule_id, slot in table.where.items():
            if table.array.slots[slot] is None or table.array.slots[slot].rule_id != rule_id:
                raise CheckFailure(f"rule {rule_id} map names slot {slot}")
        if set(table.where) != set(self.rules):
            raise CheckFailure("rule map differs from the rule set")
