from dataclasses import dataclass, field

from .spec import Cause

BANK_SWEEP = 0
SHADOW_SWEEP = 1

# A SCRUB_CTRL write can take effect at any edge from its W transfer to this
# many cycles later, which covers its B transfer.
CTRL_SETTLE = 16

# From the check of a faulty row or word to its counted repair
REPAIR_MARGIN = 128

NEVER = 1 << 62

PARITY = "parity"
SHADOW_FIXED = "shadow_fixed"
SHADOW_BAD = "shadow_bad"


@dataclass
class ScrubEvent:
    """A fault planted by ERR_INJECT that one of the sweeps will find."""

    kind: str
    bank: int
    row: int
    early: int
    late: int
    done: bool = False
    live: bool = True
    rewritten: int = NEVER
    lost: bool = False  # a parity error on a lost entry, which its refresh cannot repair
    seen_cycle: int = None  # last read that showed the count with this event in it

    @property
    def sweep(self):
        return BANK_SWEEP if self.kind == PARITY else SHADOW_SWEEP

    @property
    def repeats(self):
        """A parity error on a lost entry stays, so every later bank sweep finds it again."""
        return self.kind == PARITY and self.lost and self.done and self.live


@dataclass
class ScrubRegisters:
    parity_count: int = 0
    parity_slot: int = 0
    shadow_count: int = 0
    shadow_slot: int = 0
    irq_status: int = 0
    marked: set = field(default_factory=set)  # slots of the entries whose bad shadow words are marked lost

    def apply(self, event, slot_id, shadow=None):
        """One find of a sweep; shadow names the entry whose uncorrectable shadow word it meets, if any."""
        captured = (1 << 31) | slot_id
        if event.kind == PARITY:
            self.parity_count = (self.parity_count + 1) & 0xFFFFFFFF
            self.parity_slot = captured
            self.irq_status |= 1 << Cause.SCRUB_PARITY
        elif event.kind == SHADOW_FIXED:
            self.irq_status |= 1 << Cause.SCRUB_SHADOW_CORRECTED
        if shadow is None or shadow in self.marked:
            return
        self.marked.add(shadow)
        self.shadow_count = (self.shadow_count + 1) & 0xFFFFFFFF
        self.shadow_slot = captured
        self.irq_status |= 1 << Cause.SHADOW_UNCORRECTABLE


class SweepClock:
    """Cycles in which each sweep may run or must have run, from the SCRUB_CTRL writes."""

    def __init__(self):
        self.start = NEVER
        self.writes = []

    def set_start(self, cycle):
        self.start = min(self.start, cycle)

    def write(self, cycle, value):
        self.writes.append((cycle, value))

    def _runs(self, sweep):
        """Enabled runs as (first cycle, end cycle, started by a write)."""
        runs = []
        enabled = True
        begin = 0
        by_write = False
        for cycle, value in self.writes:
            bit = bool(value >> sweep & 1)
            if bit == enabled:
                continue
            if enabled:
                runs.append((begin, cycle, by_write))
            else:
                begin = cycle
                by_write = True
            enabled = bit
        if enabled:
            runs.append((begin, NEVER, by_write))
        return runs

    def enabled(self, sweep, first, last, generous):
        """Cycles in [first, last) in which the sweep can run (generous) or surely runs."""
        total = 0
        for begin, end, by_write in self._runs(sweep):
            if generous:
                end = end + CTRL_SETTLE if end != NEVER else end
            else:
                begin = max(begin + (CTRL_SETTLE if by_write else 0), self.start)
            low = max(begin, first)
            high = min(end, last)
            if high > low:
                total += high - low
        return total
