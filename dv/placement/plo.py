from typing import NamedTuple

from .ops import (
    INVALIDATE,
    KEY_MISSING,
    MALFORMED,
    MOVE,
    OK,
    REWRITE,
    TABLE_FULL,
    WRITE,
    Outcome,
    SlotArray,
    SlotOp,
)


class Rule(NamedTuple):
    rule_id: int
    klass: int
    value: int
    mask: int
    action: int

    def __str__(self):
        return f"r{self.rule_id}c{self.klass}"


class AclTable:
    def __init__(self, slots, classes):
        assert classes % 2 == 0
        self.size = slots
        self.classes = classes
        self.half = classes // 2
        self.array = SlotArray(slots)
        # Runs are [start, end), upper classes packed from slot 0, lower ones up to the last slot.
        self.start = [0] * self.half + [slots] * self.half
        self.end = list(self.start)
        self.where = {}

    @property
    def pool_first(self):
        return self.end[self.half - 1]

    @property
    def pool_end(self):
        return self.start[self.half]

    def state(self):
        return (tuple(self.array.slots), tuple(self.start), tuple(self.end))

    @classmethod
    def from_state(cls, classes, slots, start, end):
        table = cls(len(slots), classes)
        table.array.slots = list(slots)
        table.start = list(start)
        table.end = list(end)
        table.where = {entry.rule_id: slot for slot, entry in enumerate(slots) if entry is not None}
        return table

    def _move(self, source, destination):
        self.array.issue(SlotOp(MOVE, destination, src=source))
        self.where[self.array.slots[destination].rule_id] = destination

    # COMMANDS

    def insert(self, rule):
        if rule.rule_id in self.where:
            slot = self.where[rule.rule_id]
            if self.array.slots[slot].klass != rule.klass:
                return Outcome(MALFORMED, [])
            self.array.issue(SlotOp(WRITE, slot, entry=rule, commit=True))
            return Outcome(REWRITE, self.array.take_ops())
        if self.pool_first == self.pool_end:
            return Outcome(TABLE_FULL, [])

        klass = rule.klass
        if klass < self.half:
            # Each class between klass and the pool hands its first entry to its far end.
            for other in range(self.half - 1, klass, -1):
                if self.end[other] > self.start[other]:
                    self._move(self.start[other], self.end[other])
                self.start[other] += 1
                self.end[other] += 1
            slot = self.end[klass]
            self.end[klass] += 1
        else:
            for other in range(self.half, klass):
                if self.end[other] > self.start[other]:
                    self._move(self.end[other] - 1, self.start[other] - 1)
                self.start[other] -= 1
                self.end[other] -= 1
            self.start[klass] -= 1
            slot = self.start[klass]
        self.array.issue(SlotOp(WRITE, slot, entry=rule, commit=True))
        self.where[rule.rule_id] = slot
        return Outcome(OK, self.array.take_ops())

    def delete(self, rule_id):
        if rule_id not in self.where:
            return Outcome(KEY_MISSING, [])
        slot = self.where.pop(rule_id)
        klass = self.array.slots[slot].klass
        self.array.issue(SlotOp(INVALIDATE, slot, commit=True))

        if klass < self.half:
            hole = self.end[klass] - 1
            if hole != slot:
                self._move(hole, slot)
            self.end[klass] -= 1
            for other in range(klass + 1, self.half):
                if self.end[other] > self.start[other]:
                    self._move(self.end[other] - 1, hole)
                    hole = self.end[other] - 1
                self.start[other] -= 1
                self.end[other] -= 1
        else:
            hole = self.start[klass]
            if hole != slot:
                self._move(hole, slot)
            self.start[klass] += 1
            for other in range(klass - 1, self.half - 1, -1):
                if self.end[other] > self.start[other]:
                    self._move(self.start[other], hole)
                    hole = self.start[other]
                self.start[other] += 1
                self.end[other] += 1
        if self.array.slots[hole] is not None:
            self.array.issue(SlotOp(INVALIDATE, hole))
        return Outcome(OK, self.array.take_ops())
