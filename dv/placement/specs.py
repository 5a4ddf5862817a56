from .checks import Spec


class RouteSpec(Spec):
    def __init__(self, width):
        self.width = width
        self.keys = range(1 << width)

    def matches(self, entry, key):
        prefix = entry.prefix
        return key >> (self.width - prefix.length) == prefix.value

    def correct(self, rules, key, answer):
        best = None
        for rule in rules:
            if self.matches(rule, key) and (best is None or rule.prefix.length > best.prefix.length):
                best = rule
        return answer == best

    def ident(self, entry):
        return entry.prefix

    def order_error(self, slots):
        seen = []
        for slot, entry in enumerate(slots):
            if entry is None:
                continue
            for earlier_slot, earlier in seen:
                if earlier.prefix != entry.prefix and earlier.prefix.covers(entry.prefix):
                    return f"{earlier.prefix} at {earlier_slot} above its descendant {entry.prefix} at {slot}"
            seen.append((slot, entry))
        return None


class AclSpec(Spec):
    def __init__(self, width):
        self.width = width
        self.keys = range(1 << width)

    def matches(self, entry, key):
        return key & entry.mask == entry.value

    def correct(self, rules, key, answer):
        hits = [rule for rule in rules if self.matches(rule, key)]
        if not hits:
            return answer is None
        best = min(rule.klass for rule in hits)
        return answer in hits and answer.klass == best

    def ident(self, entry):
        return entry.rule_id

    def order_error(self, slots):
        last = None
        for slot, entry in enumerate(slots):
            if entry is None:
                continue
            if last is not None and entry.klass < last[1].klass:
                return f"class {entry.klass} at {slot} below class {last[1].klass} at {last[0]}"
            last = (slot, entry)
        return None
