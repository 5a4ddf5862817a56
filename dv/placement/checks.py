from collections import Counter

from .ops import AD_WRITE, INVALIDATE, MOVE, WRITE


class CheckFailure(AssertionError):
    pass


class Spec:
    """What a table kind gives the replay checker."""

    keys = ()

    def first_match(self, slots, key):
        for entry in slots:
            if entry is not None and self.matches(entry, key):
                return entry
        return None

    def matches(self, entry, key):
        raise NotImplementedError

    def correct(self, rules, key, answer):
        raise NotImplementedError

    def ident(self, entry):
        raise NotImplementedError

    def order_error(self, slots):
        raise NotImplementedError


def apply(slots, op):
    if op.kind == MOVE:
        if slots[op.src] is None:
            raise CheckFailure(f"{op} reads an invalid slot")
        slots[op.dst] = slots[op.src]
    elif op.kind == WRITE:
        slots[op.dst] = op.entry
    elif op.kind == AD_WRITE:
        if slots[op.dst] is None:
            raise CheckFailure(f"{op} rewrites an invalid slot")
        slots[op.dst] = slots[op.dst].with_data(op.entry)
    elif op.kind == INVALIDATE:
        slots[op.dst] = None
    else:
        raise CheckFailure(f"unknown operation {op}")


def replay(spec, start, ops, before, after):
    """Apply ops to a copy of start and check every intermediate state.

    before and after are the rule sets of the command's two states, taken from
    the caller's own bookkeeping. Returns the final slots.
    """
    slots = list(start)
    commits = [index for index, op in enumerate(ops) if op.commit]
    if ops and len(commits) != 1:
        raise CheckFailure(f"{len(commits)} commit operations in {[str(op) for op in ops]}")
    commit = commits[0] if ops else None
    both = {spec.ident(rule) for rule in before} & {spec.ident(rule) for rule in after}
    removed = {spec.ident(rule) for rule in before} - both
    added = {spec.ident(rule) for rule in after} - both

    check_state(spec, slots, before, both | removed, None, "start")
    for index, op in enumerate(ops):
        apply(slots, op)
        committed = index >= commit
        rules = after if committed else before
        live = both | (added if committed else removed)
        copied = slots[op.dst] if op.kind == MOVE else None
        check_state(spec, slots, rules, live, copied, f"after {op} (step {index})")

    final = Counter(spec.ident(entry) for entry in slots if entry is not None)
    if set(final) != {spec.ident(rule) for rule in after} or any(count != 1 for count in final.values()):
        raise CheckFailure(f"final contents {dict(final)} differ from the rule set")
    if sorted(map(str, (entry for entry in slots if entry is not None))) != sorted(map(str, after)):
        raise CheckFailure("final entries differ from the rule set")
    return slots


def check_state(spec, slots, rules, live, copied, where):
    for key in spec.keys:
        answer = spec.first_match(slots, key)
        if not spec.correct(rules, key, answer):
            raise CheckFailure(f"key {key} answers {answer} {where}")

    error = spec.order_error(slots)
    if error:
        raise CheckFailure(f"{error} {where}")

    counts = Counter(spec.ident(entry) for entry in slots if entry is not None)
    if set(counts) != live:
        raise CheckFailure(f"entries {sorted(map(str, counts))} expected {sorted(map(str, live))} {where}")
    doubled = [ident for ident, count in counts.items() if count > 1]
    allowed = [] if copied is None else [spec.ident(copied)]
    if any(count > 2 for count in counts.values()) or not set(doubled) <= set(allowed):
        raise CheckFailure(f"duplicated {doubled} {where}")
