from collections import deque
from dataclasses import dataclass, replace

from cocotb.triggers import RisingEdge

from solmodel import REFRESH_SEEN
from solmodel.model import word_requests
from solmodel.spec import ones
from tcam_env import BANK_WRITE_FIXED_BITS

QUEUE_PLACES = 4
REQUEST_DELAY = 10  # from a lookup's acceptance edge to the edge of its requests
REFRESH_WRITE_LAG = 4  # cycles a take may lead the bank write of its refresh
# From the first lookup that sees a repairable error to the take of its refresh, with no command
# running and at most four lost entries won beside it (Lost entries)
REPAIR_BOUND = 256
TAKE_LAG = 48  # a queue the writer leaves untouched this long with no command running is not the real one
MAX_STATES = 4096  # queues followed at once before the stimulus counts as too open to follow
CASES = (
    "merged",
    "merged_behind_last",
    "queued_pair",
    "route_kept_acl_dropped",
    "single_drop",
    "double_drop",
    "window_old",
    "window_repaired",
    "window_either",
    "poisoned_word",
    "rewritten_while_waiting",
)


@dataclass(frozen=True)
class Request:
    slot: tuple
    seq: int
    route: bool
    maybe: bool = False  # the lookup may have read a word that makes no request
    poison: bool = False  # a lookup saw the word uncorrectable, so a lost entry's refresh poisons it


@dataclass(frozen=True)
class QueueState:
    """One queue the lookups so far allow, with the drops not yet added to the model's count."""

    queue: tuple = ()
    drops: int = 0
    since: int = 0  # edge from which the writer could have taken the head

    def key(self):
        return tuple((request.slot, request.route, request.poison) for request in self.queue), self.drops


class RefreshMonitor:
    """The refresh queue of the interface, fed by the model's answers and checked at every writer take.

    The model decides which lookups make requests and where each one goes.
    The testbench sees only the edge and the slot of each take on the
    handshake between the associated-data unit and the writer. Inside the
    window of a refresh a lookup can read the old or the new word, and where
    both give one result (a poisoned word and an uncorrectable one, or a
    corrected word and a good one) it may or may not have made a request. The
    monitor then follows every queue that the requests allow and keeps those
    that the takes agree with, so the drop count can be left open until the
    takes or a read of REFRESH_DROP_CNT tell the queues apart.
    """

    def __init__(self, env):
        self.env = env
        dut = env.dut
        self.valid = dut.adram_writer_refresh_valid
        self.ready = dut.writer_adram_refresh_ready
        self.slot = dut.adram_writer_refresh_slot
        self.bank_write = dut.writer_bank_write
        self.row_bits = env.config.row_index_bits
        self.bank_bits = env.config.bank_index_bits
        self.cases = dict.fromkeys(CASES, 0)
        self.mismatches = 0
        self.latest_old = None  # largest lead of a lookup over a take whose old word it saw
        self.repair_worst = None
        self.repair_bound = None  # set by a test whose stimulus meets the conditions of REPAIR_BOUND
        self.most_states = 1
        env.model.follow_refresh = True
        self.reset()

    def reset(self):
        self.states = [QueueState(since=self.env.cycle)]
        self.requests = {}
        self.takes = deque()
        self.writes = deque()
        self.rewrite = None  # (cycle, slot) of a command write expected to meet a waiting refresh
        self.last_take = {}
        self.done = self.env.cycle - 1
        self.last_pushed = {True: None, False: None}
        self.taken = 0
        self.outcomes = {"repaired": 0, "poisoned": 0, "kept": 0, "counted": 0}
        self.first_error = {}
        self.drop_clears = self.env.model.drop_clears

    # INPUTS

    def lookup(self, record, answer):
        for winner, route in ((answer.route, True), (answer.acl, False)):
            if winner is None:
                continue
            entry = winner.entry
            if winner.word is None:
                if entry.fault and not winner.repaired:
                    self.env.error(f"lookup {record.seq} won a faulty managed entry whose slot is not known, "
                                   "which the refresh queue monitor does not follow")
                continue
            slot = winner.slot if not winner.managed else entry.slot
            asks = {word_requests(word) for word in winner.words}
            window = any(record.cycle < take + REFRESH_SEEN for take, _, _ in entry.older)
            self._cover_word(winner, asks, window, record)
            if asks == {False}:
                continue
            if self.repair_bound and asks == {True} and not entry.shadow_bad and not window:
                self.first_error.setdefault(slot, record.cycle)
            edge = record.cycle + REQUEST_DELAY
            poison = any(word[0] >= 2 for word in winner.words if word_requests(word))
            self.requests.setdefault(edge, []).append(Request(slot, record.seq, route, len(asks) == 2, poison))

    def _cover_word(self, winner, asks, window, record):
        entry = winner.entry
        if len(asks) == 2:
            self.cases["window_either"] += 1
        elif winner.word[1]:
            self.cases["poisoned_word"] += 1
        elif window and winner.word == (entry.fault, entry.poisoned):
            self.cases["window_repaired"] += 1
        elif window and asks == {True}:
            self.cases["window_old"] += 1
            lead = record.cycle - min(take for take, _, _ in entry.older)
            self.latest_old = lead if self.latest_old is None else max(self.latest_old, lead)

    def sample(self, cycle):
        valid = self.env.level(self.valid)
        ready = self.env.level(self.ready)
        if valid is None or ready is None:
            self.env.error("the refresh handshake between the associated-data unit and the writer has X or Z bits")
        elif valid and ready:
            value = self.env.level(self.slot)
            if value is None:
                self.env.error("adram_writer_refresh_slot has X or Z bits while a refresh is taken")
                value = 0
            slot = (value >> self.row_bits & ones(self.bank_bits), value & ones(self.row_bits))
            model = self.env.model
            entry = model.entry_for_slot(*slot) if slot[0] < len(model.entries) else None
            # A refresh from a good shadow copy writes the entry as it is, so it may meet a command
            busy = not self.env.commands_idle() and (entry is None or entry.shadow_bad)
            self.takes.append((cycle, slot, busy, model.err_inject, model.inject_writes))
        self._sample_write(cycle)
        self.process(cycle)

    def _sample_write(self, cycle):
        text = str(self.bank_write.value)
        if not text or text[0] != "1":
            return
        value = self.env.level(self.bank_write)
        if value is None:
            return
        base = BANK_WRITE_FIXED_BITS - 1
        row = value >> base & ones(self.row_bits)
        bank = value >> base + self.row_bits & ones(self.bank_bits)
        self.writes.append((cycle, (bank, row)))

    # QUEUE

    def process(self, now):
        env = self.env
        limit = now
        index = env.scored
        if index < env.req_count:
            # Requests of lookups not yet scored are still unknown
            limit = min(limit, env.lookups[index].cycle + REQUEST_DELAY - 1)
        for edge in range(self.done + 1, limit + 1):
            self._edge(edge)
        self.done = max(self.done, limit)
        self._settle_drops()

    def _edge(self, edge):
        take = None
        if self.takes and self.takes[0][0] == edge:
            _, take, busy, armed, inject_writes = self.takes.popleft()
            if busy:
                self.env.error(f"edge {edge}: a refresh was taken while a command ran, which is not modelled")
            self._check_take(edge, take)
            self.last_take[take] = edge
            self._check_repair(edge, take)
            self._execute(edge, take, armed, inject_writes)
        while self.writes and self.writes[0][0] <= edge:
            _, written = self.writes.popleft()
            self._rewrite(edge, written, take)

        # Requests meet the queue as it was before the edge, the taken one included
        requests = self.requests.pop(edge, [])
        single = len(self.states) == 1 and not any(request.maybe for request in requests)
        grown = []
        for state in self.states:
            grown += self._requests(state, requests, edge, count=single)
        if take is not None:
            grown = [replace(state, queue=state.queue[1:], since=edge) if state.queue else state for state in grown]
            self.taken += 1
        elif self.env.commands_idle():
            grown = self._prune_stalled(grown, edge)
        else:
            # The writer serves a command, which may hold a refresh back
            grown = [replace(state, since=edge) for state in grown]
        self.states = self._unique(grown)
        self.most_states = max(self.most_states, len(self.states))
        if len(self.states) > MAX_STATES:
            self._mismatch(f"edge {edge}: the lookups of refresh windows leave {len(self.states)} queues open, more "
                           "than the monitor follows; only the first is kept")
            self.states = self.states[:1]
        self._check_repair_pending(edge)

    def _requests(self, state, requests, edge, count):
        """Every queue that one state and the requests of an edge lead to."""
        branches = [state]
        for request in requests:
            following = []
            for branch in branches:
                if request.maybe:
                    following.append(branch)
                following.append(self._apply(branch, request, edge, count))
            branches = following
        if count and requests:
            self._cover_drops(state, branches[0], requests)
        return branches

    def _apply(self, state, request, edge, count):
        queue = state.queue
        if any(waiting.slot == request.slot for waiting in queue):
            if count:
                self.cases["merged"] += 1
                if self.last_pushed[request.route] != request.slot:
                    self.cases["merged_behind_last"] += 1
            if request.poison:
                # A merged request that saw the word uncorrectable makes the waiting one poisoning
                queue = tuple(replace(waiting, poison=True) if waiting.slot == request.slot else waiting
                              for waiting in queue)
                return replace(state, queue=queue)
            return state
        if len(queue) < QUEUE_PLACES:
            if count:
                self.last_pushed[request.route] = request.slot
            since = state.since if queue else edge
            return replace(state, queue=queue + (request,), since=since)
        return replace(state, drops=state.drops + 1)

    def _cover_drops(self, before, after, requests):
        dropped = after.drops - before.drops
        if dropped == 2:
            self.cases["double_drop"] += 1
        elif dropped == 1:
            self.cases["single_drop"] += 1
        if len(requests) < 2:
            return
        if dropped == 1 and requests[0].route and after.queue and after.queue[-1] is requests[0]:
            self.cases["route_kept_acl_dropped"] += 1
        if len(after.queue) >= 2 and after.queue[-2] is requests[0] and after.queue[-1] is requests[1]:
            self.cases["queued_pair"] += 1

    def _prune_stalled(self, states, edge):
        stalled = [state for state in states if state.queue and edge - state.since > TAKE_LAG]
        if not stalled:
            return states
        if len(stalled) < len(states):
            return [state for state in states if state not in stalled]
        head = stalled[0].queue[0]
        self._mismatch(f"edge {edge}: the refresh of {head.slot} (lookup {head.seq}) waits at the head of the "
                       f"queue {edge - stalled[0].since} cycles with no command running")
        return [QueueState(since=edge)]

    @staticmethod
    def _unique(states):
        found = {}
        for state in states:
            key = state.key()
            if key not in found or found[key].since < state.since:
                found[key] = state
        return list(found.values())

    def _settle_drops(self):
        """Add the drops every queue agrees on to the model's count, and leave the rest open."""
        model = self.env.model
        if model.drop_clears != self.drop_clears:
            self.drop_clears = model.drop_clears
            self.states = self._unique([replace(state, drops=0) for state in self.states])
        if model.drop_observed is not None:
            target = model.drop_observed - model.counters.refresh_drop
            model.drop_observed = None
            agreeing = [state for state in self.states if state.drops == target]
            if agreeing:
                self.states = agreeing
        common = min(state.drops for state in self.states)
        if common:
            model.counters.refresh_drop = (model.counters.refresh_drop + common) & ones(32)
            self.states = self._unique([replace(state, drops=state.drops - common) for state in self.states])
        model.refresh_drop_extra = tuple(sorted({state.drops for state in self.states}))

    def watch_rewrite(self, slot):
        """Count the coming command write of slot if a refresh of the slot waits in the queue at its edge."""
        self.rewrite = (self.env.cycle, slot)

    def _rewrite(self, edge, written, take):
        # A refresh writes its entry right after the take, so a write that follows a take of the
        # same slot closely is the refresh's and the command's write is still to come
        if self.rewrite is None or written != self.rewrite[1] or edge < self.rewrite[0]:
            return
        taken = self.last_take.get(written)
        if taken is not None and taken >= edge - REFRESH_WRITE_LAG:
            return
        waiting = all(any(request.slot == written for request in state.queue) for state in self.states)
        if take != written and waiting:
            self.cases["rewritten_while_waiting"] += 1
        self.rewrite = None

    def _check_take(self, edge, slot):
        agreeing = [state for state in self.states if state.queue and state.queue[0].slot == slot]
        if agreeing:
            self.states = agreeing
            return
        state = self.states[0]
        if not state.queue:
            self._mismatch(f"edge {edge}: the writer took a refresh of bank {slot[0]} row {slot[1]} "
                           "with the refresh queue empty")
        else:
            waiting = ", ".join(f"{request.slot}" for request in state.queue)
            self._mismatch(f"edge {edge}: the writer took a refresh of {slot}, the head of the queue is "
                           f"{state.queue[0].slot} (lookup {state.queue[0].seq}; queue {waiting})")
        # Go on from the queue the writer shows, so that one missing request is reported once
        entry = self.env.model.entry_for_slot(*slot)
        taken = Request(slot, -1, True, poison=entry is not None and entry.fault >= 2)
        queue = (taken,) + tuple(request for request in state.queue if request.slot != slot)
        self.states = [QueueState(queue=queue[:QUEUE_PLACES], drops=state.drops, since=edge)]

    def _execute(self, edge, slot, armed, inject_writes):
        """The model applies the take here, where the queue tells whether a lookup saw the word uncorrectable."""
        flags = {state.queue[0].poison for state in self.states if state.queue and state.queue[0].slot == slot}
        if len(flags) > 1:
            self.env.error(f"edge {edge}: the queues followed disagree on whether the refresh of {slot} poisons, "
                           "which the monitor does not follow")
        outcome, counted = self.env.model.refresh_taken(*slot, edge, poison=bool(flags and max(flags)),
                                                        armed=armed, inject_writes=inject_writes)
        if outcome is not None:
            self.outcomes[outcome] += 1
            self.outcomes["counted"] += int(counted)

    def _check_repair(self, edge, slot):
        first = self.first_error.pop(slot, None)
        if first is None:
            return
        latency = edge - first
        self.repair_worst = latency if self.repair_worst is None else max(self.repair_worst, latency)
        if latency > self.repair_bound:
            self.env.error(f"edge {edge}: the refresh of {slot} was taken {latency} cycles after the first lookup "
                           f"that saw its error (cycle {first}), over {self.repair_bound}")

    def _check_repair_pending(self, edge):
        for slot, first in list(self.first_error.items()):
            if edge - first > self.repair_bound:
                self.env.error(f"edge {edge}: no refresh of {slot} taken within {self.repair_bound} cycles of the "
                               f"first lookup that saw its error (cycle {first})")
                del self.first_error[slot]

    def _mismatch(self, message):
        self.mismatches += 1
        self.env.error(message)

    # END OF A STREAM

    def drained(self):
        return (not self.requests and not self.takes and not self.writes and self.done >= self.env.cycle - 1
                and all(not state.queue for state in self.states))

    async def drain(self, bound=4000, settle=64):
        """Wait until the queue is empty, then check that the writer takes nothing more for a while."""
        env = self.env
        await env.wait_until(self.drained, bound, "the drain of the refresh queue")
        for _ in range(settle):
            await RisingEdge(env.dut.clk)
        env.raise_errors()

    def report(self):
        text = ", ".join(f"{name} {count}" for name, count in self.cases.items())
        self.env.log.info("refresh queue: %d takes (%d repaired, %d poisoned, %d found lost and kept, %d counted a "
                          "lost entry), up to %d queues followed at once; %s", self.taken, self.outcomes["repaired"],
                          self.outcomes["poisoned"], self.outcomes["kept"], self.outcomes["counted"],
                          self.most_states, text)
        if self.latest_old is not None:
            self.env.log.info("refresh window: the old word was seen up to %d cycles after a take", self.latest_old)
        if self.repair_worst is not None:
            self.env.log.info("repairable errors: refresh taken at worst %d cycles after the first lookup that saw "
                              "the error (bound %d)", self.repair_worst, self.repair_bound)

    def require(self, names):
        """Fail when the stimulus did not reach a queue case it was meant to reach."""
        for name in names:
            if not self.cases[name]:
                self.env.error(f"the refresh stimulus never reached the queue case {name}")
