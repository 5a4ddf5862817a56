from dataclasses import dataclass, field

from solmodel import Completion, Opcode, Status
from solmodel.commands import Command
from solmodel.model import FROZEN_FAILED
from solmodel.spec import ACL_TABLES, ROW_BITS

MOVING = (Opcode.ACL_INSERT, Opcode.ACL_DELETE, Opcode.BANK_MOVE)


def pattern_of(rows):
    """Value and mask of an entry from its X/Y rows, first row first."""
    value = mask = 0
    for _, x, y in rows:
        value = (value << ROW_BITS) | x
        mask = (mask << ROW_BITS) | x | y
    return value, mask


@dataclass
class KnownRule:
    rule_id: int
    rule_class: int
    value: int
    mask: int
    data: int

    @property
    def pattern(self):
        return self.value, self.mask


@dataclass
class TableState:
    """What the monitor last saw of one managed ACL table."""

    counts: dict = field(default_factory=dict)
    doubled: object = None
    deleted_at: set = field(default_factory=set)
    writes: int = 0
    copies: int = 0


class AclMonitor:
    """Placement checks of the managed ACL tables after every bank write.

    It listens to the route monitor, which decodes the bank-write bus and
    keeps the bank map. Rules are known from the commands that completed OK,
    so an entry is named by its value and mask. The bus carries no associated
    data, which the scoreboard checks through the lookups instead.
    """

    def __init__(self, routes):
        self.routes = routes
        self.env = routes.env
        routes.listeners.append(self)
        self.reset()

    def reset(self):
        self.rules = {table: {} for table in ACL_TABLES}
        self.state = {table: TableState() for table in ACL_TABLES}
        self.frozen = set()
        self.running = None

    # COMMAND WINDOWS

    def opened(self, record):
        command = Command(record.beats)
        self.running = command
        for table in ACL_TABLES:
            self.state[table].deleted_at = set()
        if command.opcode == Opcode.ACL_DELETE and command.table in ACL_TABLES:
            rule = self.rules[command.table].get(command.rule_id)
            if rule is not None:
                self.state[command.table].deleted_at = {
                    position for position, rows in self.routes.positions[command.table].items()
                    if pattern_of(rows) == rule.pattern}

    def closed(self, record):
        seen = Completion.from_int(record.raw)
        command = Command(record.beats)
        self.running = None
        table = command.table
        if command.opcode == Opcode.TABLE_MODE and seen.status == Status.OK and table in ACL_TABLES:
            self.rules[table] = {}
            self.frozen.discard(table)
        if table in ACL_TABLES and seen.status == Status.SHADOW_ERROR and seen.detail & FROZEN_FAILED:
            self.frozen.add(table)
        if seen.status == Status.OK and table in ACL_TABLES:
            if command.opcode == Opcode.ACL_INSERT:
                value, mask = command.ternary()
                self.rules[table][command.rule_id] = KnownRule(command.rule_id, command.rule_class, value, mask,
                                                               command.data)
            elif command.opcode == Opcode.ACL_DELETE:
                self.rules[table].pop(command.rule_id, None)
        for acl_table in ACL_TABLES:
            if self.routes.managed[acl_table] and acl_table not in self.frozen:
                self._check_closed(acl_table, seen)

    def _check_closed(self, table, seen):
        state = self.state[table]
        counts = self._counts(table)
        state.counts = counts
        state.doubled = None
        expected = {}
        for rule in self.rules[table].values():
            expected[rule.pattern] = expected.get(rule.pattern, 0) + 1
        if counts != expected:
            lost = sum(max(0, count - counts.get(pattern, 0)) for pattern, count in expected.items())
            extra = sum(max(0, count - expected.get(pattern, 0)) for pattern, count in counts.items())
            self.env.error(f"{table.name}: after command tag 0x{seen.tag:04x} ({seen.describe()}) the table holds "
                           f"{sum(counts.values())} entries for {len(self.rules[table])} rules, "
                           f"{lost} rule(s) missing and {extra} entries extra")

    # WRITES

    def _counts(self, table):
        counts = {}
        for rows in self.routes.positions[table].values():
            pattern = pattern_of(rows)
            counts[pattern] = counts.get(pattern, 0) + 1
        return counts

    def _candidates(self, table):
        """Classes of every pattern the table may hold during the running command."""
        classes = {}
        for rule in self.rules[table].values():
            classes.setdefault(rule.pattern, set()).add(rule.rule_class)
        command = self.running
        if command is not None and command.opcode == Opcode.ACL_INSERT and command.table == table:
            classes.setdefault(command.ternary(), set()).add(command.rule_class)
        return classes

    def _allowed(self, table, pattern):
        ids = {rule.rule_id for rule in self.rules[table].values() if rule.pattern == pattern}
        command = self.running
        if command is not None and command.opcode == Opcode.ACL_INSERT and command.table == table \
                and command.ternary() == pattern:
            ids.add(command.rule_id)
        return len(ids)

    def acl_write(self, table, position, cycle):
        if not self.routes.managed[table] or table in self.frozen:
            return
        state = self.state[table]
        state.writes += 1
        positions = self.routes.positions[table]
        for rows in positions.values():
            if any(valid != rows[0][0] for valid, _, _ in rows):
                self.env.error(f"{table.name}: write in cycle {cycle} leaves an entry with valid bits "
                               f"{[valid for valid, _, _ in rows]}")
                return
        counts = self._counts(table)
        if counts == state.counts:
            return
        written = pattern_of(positions[position]) if position in positions else None
        self._check_classes(table, positions, cycle)
        self._check_copies(table, state, counts, written, cycle)
        self._check_free(table, positions, cycle)
        state.counts = counts

    def _check_classes(self, table, positions, cycle):
        classes = self._candidates(table)
        best_so_far = None
        for position in sorted(positions):
            pattern = pattern_of(positions[position])
            held = classes.get(pattern)
            if held is None:
                self.env.error(f"{table.name}: write in cycle {cycle} leaves position {position} holding an entry "
                               f"that is no rule of the table (value 0x{pattern[0]:x} mask 0x{pattern[1]:x})")
                continue
            if best_so_far is not None and max(held) < best_so_far[0]:
                self.env.error(f"{table.name}: write in cycle {cycle} leaves a rule of class {max(held)} at "
                               f"position {position} behind a rule of class {best_so_far[0]} at {best_so_far[1]}")
            if best_so_far is None or min(held) > best_so_far[0]:
                best_so_far = (min(held), position)

    def _check_copies(self, table, state, counts, written, cycle):
        """One rule may be held twice, from its copy up to the next write, which retires the source."""
        excess = {pattern: count - self._allowed(table, pattern) for pattern, count in counts.items()
                  if count > max(1, self._allowed(table, pattern))}
        moving = self.running is not None and self.running.opcode in MOVING
        previous = state.doubled
        state.doubled = None
        if previous is not None and previous in excess and previous != written:
            self.env.error(f"{table.name}: a rule stayed held twice past the write in cycle {cycle}, "
                           "so its copy's source was not retired by the next write")
        if len(excess) > 1 or any(count > 1 for count in excess.values()):
            self.env.error(f"{table.name}: write in cycle {cycle} leaves {len(excess)} rule(s) held more than once")
            return
        if not excess:
            return
        pattern = next(iter(excess))
        if pattern != written or not moving:
            self.env.error(f"{table.name}: write in cycle {cycle} leaves a rule held twice that it did not copy")
            return
        if pattern != previous:
            state.copies += 1
        state.doubled = pattern

    def _check_free(self, table, positions, cycle):
        if self.running is not None and self.running.opcode == Opcode.BANK_MOVE:
            # Slides into a joining bank leave its free rows apart from the pool until the last one
            return
        free = sorted(set(range(self.routes.table_entries(table))) - set(positions))
        if self._one_run(free):
            return
        hole = [position for position in free if position in self.state[table].deleted_at]
        if len(hole) == 1 and self._one_run([position for position in free if position != hole[0]]):
            return
        self.env.error(f"{table.name}: write in cycle {cycle} leaves the free entries in more than one run "
                       f"({len(free)} free from {free[0]} to {free[-1]})")

    @staticmethod
    def _one_run(free):
        return not free or free[-1] - free[0] + 1 == len(free)

    # END OF RUN

    def check_model(self):
        """In a quiet state the rules the monitor follows are the model's."""
        model = self.env.model
        for table in ACL_TABLES:
            if not self.routes.managed[table] or table in self.frozen:
                continue
            mine = sorted((rule.rule_id, rule.rule_class, rule.pattern, rule.data)
                          for rule in self.rules[table].values())
            theirs = sorted((rule.rule_id, rule.rule_class, (rule.value, rule.mask), rule.data)
                            for rule in model.rules_of(table))
            if mine != theirs:
                self.env.error(f"{table.name}: the bank-write monitor follows {len(mine)} rules, "
                               f"the model holds {len(theirs)}, and they differ")

    def summary(self):
        for table in ACL_TABLES:
            state = self.state[table]
            if state.writes:
                self.env.log.info("ACL monitor %s: %d bank writes checked, %d rule copies, %d rules at the end",
                                  table.name, state.writes, state.copies, len(self.rules[table]))
