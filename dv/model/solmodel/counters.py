from collections import deque
from dataclasses import dataclass, field

from .spec import BYTE_BITS, PACKET_BITS, CounterAction, CounterKind, ones


@dataclass
class CounterWord:
    packets: int = 0
    bytes: int = 0
    recent: deque = field(default_factory=deque)  # (lookup index, bytes) of lookups at or past the horizon

    def fold(self, horizon):
        while self.recent and self.recent[0][0] < horizon:
            _, length = self.recent.popleft()
            self.packets = (self.packets + 1) & ones(PACKET_BITS)
            self.bytes = (self.bytes + length) & ones(BYTE_BITS)

    def below(self, boundary):
        packets, total = self.packets, self.bytes
        for index, length in self.recent:
            if index >= boundary:
                break
            packets += 1
            total += length
        return packets & ones(PACKET_BITS), total & ones(BYTE_BITS)

    def clear(self, boundary):
        self.packets = self.bytes = 0
        while self.recent and self.recent[0][0] < boundary:
            self.recent.popleft()


@dataclass
class CounterResult:
    """What a counter command returned, or what the model expects of it."""

    error: bool = False
    boundary: int = 0
    packets: int = 0
    bytes: int = 0

    def describe(self):
        flag = " error" if self.error else ""
        return f"boundary {self.boundary} packets {self.packets} bytes {self.bytes}{flag}"


class CounterStore:
    """Both kinds of per-entry counters, kept as sums below a horizon and single lookups past it.

    Lookups are added in sequence order as the scoreboard takes them, but a
    host command's boundary is learnt later, so every lookup at or past the
    horizon stays separate until no command can still fall below it.
    Indices are lookups since reset.
    """

    def __init__(self, num_counters):
        self.num_counters = num_counters
        self.reset()

    def reset(self):
        self.words = {kind: {} for kind in CounterKind}
        self.horizon = 0

    def index(self, counter_id):
        return counter_id % self.num_counters

    def add(self, kind, counter_id, lookup_index, length):
        word = self.words[kind].setdefault(self.index(counter_id), CounterWord())
        word.recent.append((lookup_index, length))
        word.fold(self.horizon)

    def advance(self, horizon):
        """No later boundary falls below this lookup index; words fold when next counted."""
        self.horizon = max(self.horizon, horizon)

    def covers(self, boundary):
        return boundary >= self.horizon

    def value(self, kind, counter_id, boundary):
        word = self.words[kind].get(self.index(counter_id))
        return word.below(boundary) if word is not None else (0, 0)

    def apply(self, kind, counter_id, action, boundary):
        """Counts a command at this boundary returns, after which it zeroes what it clears."""
        if action == CounterAction.CLEAR_KIND:
            for word in self.words[kind].values():
                word.clear(boundary)
            return 0, 0
        packets, total = self.value(kind, counter_id, boundary)
        if action == CounterAction.READ_CLEAR:
            word = self.words[kind].get(self.index(counter_id))
            if word is not None:
                word.clear(boundary)
        return packets, total
