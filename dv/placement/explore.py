import random
from collections import defaultdict

from .cao import Prefix, RouteTable
from .harness import AclRun, RouteRun
from .plo import AclTable, Rule


def all_prefixes(width):
    return [Prefix(value, length) for length in range(width + 1) for value in range(1 << length)]


class Report:
    def __init__(self, keep=4):
        self.keep = keep
        self.counts = defaultdict(int)
        self.examples = defaultdict(list)
        self.commands = 0
        self.states = 0
        self.most_moves = 0

    def add(self, findings):
        for finding in findings:
            self.counts[finding.kind] += 1
            if len(self.examples[finding.kind]) < self.keep:
                self.examples[finding.kind].append(finding)

    def lines(self):
        text = [f"{self.commands} commands, {self.states} states, at most {self.most_moves} moves"]
        for kind, count in sorted(self.counts.items()):
            text.append(f"{kind}: {count}")
            for finding in self.examples[kind]:
                steps = ", ".join(" ".join(map(str, step[:2])) for step in finding.sequence)
                text.append(f"  {steps} -> {finding.detail}")
        return text


def explore_routes(width, slots, depth, prefixes=None, **options):
    """Breadth-first over every insert, rewrite and delete, merging equal array states."""
    prefixes = prefixes if prefixes is not None else all_prefixes(width)
    report = Report()
    start = RouteTable(width, slots, **options).state()
    seen = {start: ()}
    frontier = [start]

    def fresh(state, history):
        table = RouteTable.from_state(width, *state, **options)
        run = RouteRun(width, slots, table=table)
        run.sequence = list(history)
        return run

    for _ in range(depth):
        following = []
        for state in frontier:
            history = seen[state]
            present = {entry.prefix for entry in state[0] if entry is not None}
            for prefix in prefixes:
                commands = [("delete", None), ("insert", 1)] if prefix in present else [("insert", 0)]
                for name, data in commands:
                    run = fresh(state, history)
                    if name == "delete":
                        run.delete(prefix)
                    else:
                        run.insert(prefix, data)
                    report.commands += 1
                    report.most_moves = max(report.most_moves, run.moves[-1])
                    report.add(run.findings)
                    after = run.table.state()
                    if data == 1 or after in seen:
                        continue
                    seen[after] = tuple(run.sequence)
                    following.append(after)
        frontier = following
    report.states = len(seen)
    return report


def random_routes(width, slots, commands, seed, fill=0.9, **options):
    """Random inserts and deletes holding the table near the given fill."""
    rng = random.Random(seed)
    prefixes = all_prefixes(width)
    run = RouteRun(width, slots, options=options)
    report = Report()
    for _ in range(commands):
        present = sorted(run.rules, key=str)
        occupancy = len(present) / slots
        if present and (rng.random() < occupancy / (2 * fill) or len(present) == slots and rng.random() < 0.7):
            prefix = rng.choice(present)
            if rng.random() < 0.1:
                run.insert(prefix, rng.randrange(1 << 20))
            else:
                run.delete(prefix)
        else:
            # Favour long prefixes so chains grow in a mostly sparse space.
            length = min(width, int(rng.triangular(0, width + 1, width)))
            run.insert(Prefix(rng.randrange(1 << length), length), rng.randrange(1 << 20))
        report.commands += 1
        report.most_moves = max(report.most_moves, run.moves[-1])
        for finding in run.findings:
            finding.detail += f" (seed {seed}, command {report.commands})"
        report.add(run.findings)
        run.findings.clear()
        run.sequence = run.sequence[-12:]
    return report, run


# ACL EXPLORATION

ACL_PATTERNS = (
    ((0b000, 0b000), (0b100, 0b100)),
    ((0b100, 0b100), (0b010, 0b010)),
    ((0b010, 0b110), (0b000, 0b000)),
    ((0b001, 0b001), (0b110, 0b111)),
    ((0b110, 0b111), (0b001, 0b011)),
    ((0b000, 0b100), (0b011, 0b011)),
    ((0b101, 0b101), (0b000, 0b001)),
)


def acl_rule(rule_id, klass, variant=0):
    value, mask = ACL_PATTERNS[rule_id % len(ACL_PATTERNS)][variant]
    return Rule(rule_id, klass, value, mask, 10 * rule_id + variant)


def explore_acls(slots, classes, depth, rule_ids=4):
    report = Report()
    start = AclTable(slots, classes).state()
    seen = {start: ()}
    frontier = [start]
    for _ in range(depth):
        following = []
        for state in frontier:
            live = {entry.rule_id: entry for entry in state[0] if entry is not None}
            commands = []
            for rule_id in range(rule_ids):
                if rule_id in live:
                    klass = live[rule_id].klass
                    commands.append(("delete", rule_id))
                    commands.append(("insert", acl_rule(rule_id, klass, 1 - live[rule_id].action % 10)))
                    commands.append(("insert", acl_rule(rule_id, (klass + 1) % classes)))
                else:
                    commands.append(("delete", rule_id))
                    commands.extend(("insert", acl_rule(rule_id, klass)) for klass in range(classes))
            for name, argument in commands:
                run = AclRun(slots, classes, table=AclTable.from_state(classes, *state))
                run.sequence = list(seen[state])
                if name == "delete":
                    run.delete(argument)
                else:
                    run.insert(argument)
                report.commands += 1
                report.most_moves = max(report.most_moves, run.moves[-1])
                after = run.table.state()
                if after not in seen:
                    seen[after] = tuple(run.sequence)
                    following.append(after)
        frontier = following
    report.states = len(seen)
    return report


def random_acls(slots, classes, commands, seed, rule_ids=None):
    rng = random.Random(seed)
    rule_ids = rule_ids or slots + slots // 4
    run = AclRun(slots, classes)
    report = Report()
    for _ in range(commands):
        rule_id = rng.randrange(rule_ids)
        live = run.rules.get(rule_id)
        if live is not None and rng.random() < 0.5:
            run.delete(rule_id)
        elif live is not None and rng.random() < 0.8:
            run.insert(acl_rule(rule_id, live.klass, rng.randrange(2)))
        else:
            run.insert(acl_rule(rule_id, rng.randrange(classes), rng.randrange(2)))
        report.commands += 1
        report.most_moves = max(report.most_moves, run.moves[-1])
    return report, run
