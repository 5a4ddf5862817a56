from dataclasses import dataclass
from typing import Any, Optional

MOVE = "MOVE"
WRITE = "WRITE"
INVALIDATE = "INVALIDATE"
AD_WRITE = "AD_WRITE"

OK = "OK"
REWRITE = "REWRITE"
TABLE_FULL = "TABLE_FULL"
KEY_MISSING = "KEY_MISSING"
MALFORMED = "MALFORMED"


@dataclass(frozen=True)
class SlotOp:
    kind: str
    dst: int
    src: Optional[int] = None
    entry: Any = None  # WRITE: whole entry, AD_WRITE: new data
    commit: bool = False

    def __str__(self):
        if self.kind == MOVE:
            text = f"MOVE({self.src}, {self.dst})"
        elif self.kind == WRITE:
            text = f"WRITE({self.dst}, {self.entry})"
        elif self.kind == AD_WRITE:
            text = f"AD_WRITE({self.dst}, {self.entry})"
        else:
            text = f"INVALIDATE({self.dst})"
        return text + (" commit" if self.commit else "")


@dataclass
class Outcome:
    status: str
    ops: list
    hops: int = 0  # restore moves, already counted in ops


class SlotArray:
    """Slot contents as the banks hold them, changed only through slot operations."""

    def __init__(self, slots):
        self.slots = [None] * slots
        self.ops = []
        self.observer = None

    def issue(self, op):
        if op.kind == MOVE:
            assert self.slots[op.src] is not None, f"{op}: empty source"
            self.slots[op.dst] = self.slots[op.src]
        elif op.kind == WRITE:
            self.slots[op.dst] = op.entry
        elif op.kind == AD_WRITE:
            assert self.slots[op.dst] is not None, f"{op}: empty slot"
            self.slots[op.dst] = self.slots[op.dst].with_data(op.entry)
        else:
            self.slots[op.dst] = None
        self.ops.append(op)
        if self.observer is not None:
            self.observer(op, self.slots)

    def take_ops(self):
        ops, self.ops = self.ops, []
        return ops
