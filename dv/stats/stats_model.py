from collections import Counter
from dataclasses import dataclass, field

SEQ_MASK = (1 << 32) - 1
NUM_KINDS = 2
CNT_ID_W = 12

# Cycles from a counter's entry into the pipe to its write, and from a host
# request's entry to its response
WRITE_DELAY = 3
RESPONSE_DELAY = 4


def seq_ahead_or_equal(seq, target):
    """seq is at or past target modulo 2^32, by the sign of the difference."""
    return ((seq - target) & SEQ_MASK) < (1 << 31)


@dataclass
class Entry:
    """One update or refresh in flight."""
    cycle: int
    index: int
    pkts: int
    bytes: int
    failed: bool
    killed_at: int = None

    def value_for(self, cycle):
        """The sum as a newer entry of the given cycle takes it: zero when a
        clear entered between the two."""
        if self.killed_at is not None and self.killed_at < cycle:
            return (0, 0)
        return (self.pkts, self.bytes)


@dataclass
class Copy:
    pkts: int = None
    bytes: int = None
    flips: int = 0


@dataclass
class Request:
    kind: int
    id: int
    op: str  # "read", "clear" or "clear_kind"
    cycle: int
    target: int = None


@dataclass
class Expected:
    response: tuple = None  # (error, boundary, pkts, bytes)
    uncorrectable: list = field(default_factory=lambda: [None] * NUM_KINDS)
    inject_used: bool = False
    request: Request = None


class KindModel:
    def __init__(self, num_ids, pkt_w, byte_w, events):
        self.events = events  # how often each case occurred
        self.num_ids = num_ids
        self.pkt_mask = (1 << pkt_w) - 1
        self.byte_mask = (1 << byte_w) - 1
        self.copies = [[Copy() for _ in range(num_ids)] for _ in range(2)]
        self.count = [(0, 0)] * num_ids  # the counts a read must return
        self.reset()

    def reset(self):
        self.zero = [True] * self.num_ids
        self.aborted = {}
        self.inflight = []
        self.walk = 0
        self.zero_sets = []  # (cycle of the edge, index or None for every index)
        self.count = [(0, 0)] * self.num_ids

    def older(self, index, cycle):
        """The newest entry of this index still in flight before this cycle's
        own entry."""
        for entry in reversed(self.inflight):
            if entry.index == index and cycle - WRITE_DELAY < entry.cycle < cycle:
                return entry
        return None

    def write_back(self, cycle, inject):
        """The write of the entry that entered WRITE_DELAY cycles ago, and
        the flag changes at the end of this cycle."""
        used = False
        failed = None
        for entry in self.inflight:
            if entry.cycle == cycle - WRITE_DELAY:
                value = (0, 0) if entry.killed_at is not None else (entry.pkts, entry.bytes)
                flips = [0, 0]
                if inject is not None and inject.get("index") == entry.index:
                    used = True
                    for copy in range(2):
                        if (inject["copies"] >> copy) & 1:
                            flips[copy] = min(inject["flips"], 2)
                for copy in range(2):
                    self.copies[copy][entry.index] = Copy(value[0], value[1], flips[copy])
                self.zero[entry.index] = False
                if entry.failed:
                    failed = entry.index
        self.inflight = [e for e in self.inflight if e.cycle > cycle - WRITE_DELAY]
        # A clear's flags land one cycle after it entered and win over a write
        for edge, index in self.zero_sets:
            if edge == cycle:
                if index is None:
                    self.zero = [True] * self.num_ids
                else:
                    self.zero[index] = True
        self.zero_sets = [(edge, index) for edge, index in self.zero_sets if edge > cycle]
        return used, failed

    def enter(self, cycle, update, host):
        """The entry of this cycle (an update (index, len) or a refresh) and
        the host request beside it. Returns the host result (error, pkts,
        bytes) when there is one."""
        if update is not None:
            index, length = update
            increment = (1, length)
        elif host is None:
            index = self.walk
            self.walk = (self.walk + 1) % self.num_ids
            increment = (0, 0)
        else:
            index = None
        if index is not None:
            self.count_entry(cycle, index, increment, host)
        return self.host_entry(cycle, index, host)

    def count_entry(self, cycle, index, increment, host):
        """An update or refresh: its base, its sum and its error."""
        failed = False
        kind = "update" if increment[0] else "walk"
        source = self.older(index, cycle)
        if source is not None:
            base = source.value_for(cycle)
            self.events[f"{kind} after {cycle - source.cycle}"] += 1
            if source.killed_at is not None and source.killed_at < cycle:
                self.events[f"{kind} after a killed entry"] += 1
        elif self.zero[index]:
            base = (0, 0)
            self.events[f"{kind} of a zeroed counter"] += 1
        else:
            first = self.copies[0][index]
            second = self.copies[1][index]
            if first.flips < 2:
                base = (first.pkts, first.bytes)
                self.events[f"{kind} from copy 1" + (" corrected" if first.flips else "")] += 1
            elif (host is None or host[1] == index) and second.flips < 2:
                base = (second.pkts, second.bytes)
                self.events[f"{kind} from copy 2" + (" corrected" if second.flips else "")] += 1
            else:
                base = (0, 0)
                failed = True
                self.events[f"{kind} uncorrectable"] += 1
        aborted = self.aborted.get(index)
        if aborted is not None and 0 < cycle - aborted < WRITE_DELAY:
            self.events[f"{kind} after a read with clear that failed"] += 1
        if not failed:
            assert base == self.count[index], (
                f"model: base of counter {index} is {base}, expected {self.count[index]}")
        total = ((base[0] + increment[0]) & self.pkt_mask, (base[1] + increment[1]) & self.byte_mask)
        entry = Entry(cycle, index, total[0], total[1], failed)
        self.inflight.append(entry)
        self.count[index] = total
        return total

    def host_entry(self, cycle, index, host):
        """The host request beside the entry of its cycle, after it."""
        if host is None:
            return None
        op, host_index = host
        if op == "clear_kind":
            for other in self.inflight:
                if other.cycle > cycle - WRITE_DELAY and other.killed_at is None:
                    other.killed_at = cycle
                    self.events[f"clear_kind kills at {cycle - other.cycle}"] += 1
            self.zero_sets.append((cycle + 1, None))
            self.count = [(0, 0)] * self.num_ids
            return (False, 0, 0)

        error = False
        if host_index == index:
            value = self.count[index]
            self.events[f"{op} beside its update"] += 1
        else:
            source = self.older(host_index, cycle)
            if source is not None:
                value = source.value_for(cycle)
                self.events[f"{op} after {cycle - source.cycle}"] += 1
            elif self.zero[host_index]:
                value = (0, 0)
                self.events[f"{op} of a zeroed counter"] += 1
            else:
                second = self.copies[1][host_index]
                if second.flips < 2:
                    value = (second.pkts, second.bytes)
                    self.events[f"{op} from copy 2" + (" corrected" if second.flips else "")] += 1
                else:
                    value = (0, 0)
                    error = True
                    self.events[f"{op} uncorrectable"] += 1
        if not error:
            assert value == self.count[host_index], (
                f"model: read of counter {host_index} gives {value}, expected {self.count[host_index]}")
        if op == "clear" and error:
            self.aborted[host_index] = cycle
        if op == "clear" and not error:
            for other in self.inflight:
                if (other.index == host_index and other.cycle > cycle - WRITE_DELAY
                        and other.killed_at is None):
                    other.killed_at = cycle
                    self.events[f"clear kills at {cycle - other.cycle}"] += 1
            self.zero_sets.append((cycle + 1, host_index))
            self.count[host_index] = (0, 0)
        return (error, value[0], value[1])


class StatsModel:
    def __init__(self, num_ids, pkt_w, byte_w, seq_start):
        self.num_ids = num_ids
        self.seq_start = seq_start
        self.events = Counter()
        self.kinds = [KindModel(num_ids, pkt_w, byte_w, self.events) for _ in range(NUM_KINDS)]
        self.cycle = 0
        self.reset()

    def reset(self):
        for kind in self.kinds:
            kind.reset()
        self.next_seq = self.seq_start
        self.last_cpl = None
        self.pending = None
        self.responses = {}  # cycle -> (request, response)
        self.pulses = {}

    def boundary_now(self, lookup):
        if lookup is not None:
            return (lookup["seq"] + 1) & SEQ_MASK
        return self.next_seq

    def step(self, lookup, cpl_seq, request, inject):
        """One cycle. lookup is None or a dict with seq, win, id, len;
        request is None or a Request; inject is None or a dict with flips,
        copies, kind and id. Returns the Expected outputs of this cycle and
        the request that entered, if any."""
        cycle = self.cycle
        expected = Expected()

        # Writes and flags
        for kind_index, kind in enumerate(self.kinds):
            armed = None
            if inject is not None and inject["flips"] and inject["kind"] == kind_index:
                armed = dict(inject, index=inject["id"] % self.num_ids)
            used, failed = kind.write_back(cycle, armed)
            expected.inject_used |= used
            expected.uncorrectable[kind_index] = failed

        # Hold of the waiting request
        entered = None
        if self.pending is not None and self.pending.cycle < cycle:
            boundary = self.boundary_now(lookup)
            target = self.pending.target
            if target is None or seq_ahead_or_equal(boundary, target):
                entered = self.pending
                self.pending = None

        # Entries of both kinds
        for kind_index, kind in enumerate(self.kinds):
            update = None
            if lookup is not None and (lookup["win"] >> kind_index) & 1:
                update = (lookup["id"][kind_index] % self.num_ids, lookup["len"])
            host = None
            if entered is not None and entered.kind == kind_index:
                host = (entered.op, entered.id % self.num_ids)
            result = kind.enter(cycle, update, host)
            if result is not None:
                error, pkts, nbytes = result
                self.responses[cycle + RESPONSE_DELAY] = (
                    entered, (int(error), self.boundary_now(lookup), pkts, nbytes))

        if lookup is not None:
            self.next_seq = (lookup["seq"] + 1) & SEQ_MASK

        # A request waits for the last completion that has left, one of its
        # own cycle included
        if cpl_seq is not None:
            self.last_cpl = cpl_seq
        if request is not None:
            assert self.pending is None, "bench: request while one waits"
            request.target = self.last_cpl
            request.cycle = cycle
            self.pending = request

        if cycle in self.responses:
            request_done, expected.response = self.responses.pop(cycle)
            expected.request = request_done
        self.cycle += 1
        return expected, entered

    def idle(self):
        return self.pending is None and not self.responses
