from collections import deque
from dataclasses import dataclass

from cocotb.triggers import RisingEdge

from solmodel import REFRESH_SEEN
from solmodel.spec import ones
from tcam_env import BANK_WRITE_FIXED_BITS

QUEUE_PLACES = 4
REQUEST_DELAY = 10  # from a lookup's acceptance edge to the edge of its requests
REFRESH_WRITE_LAG = 4  # cycles a take may lead the bank write of its refresh
CASES = (
    "merged",
    "merged_behind_last",
    "queued_pair",
    "route_kept_acl_dropped",
    "single_drop",
    "double_drop",
    "window_old",
    "window_repaired",
    "rewritten_while_waiting",
)


@dataclass
class Request:
    slot: tuple
    seq: int
    route: bool


class RefreshMonitor:
    """The refresh queue of the interface, fed by the model's answers and checked at every writer take.

    The model decides which lookups make requests and where each one goes.
    The testbench sees only the edge and the slot of each take on the
    handshake between the associated-data unit and the writer. A take of an
    entry with a good shadow copy opens the model's either-window for it, and
    inside the window the result's error flag tells whether a lookup met the
    old word and requested again. A corrected word looks the same before and
    after its refresh, so a corrected winner inside a window cannot be followed.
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
        env.model.follow_refresh = True
        self.reset()

    def reset(self):
        self.queue = deque()
        self.requests = {}
        self.takes = deque()
        self.writes = deque()
        self.rewrite = None  # (cycle, slot) of a command write expected to meet a waiting refresh
        self.last_take = {}
        self.done = self.env.cycle - 1
        self.last_pushed = {True: None, False: None}
        self.taken = 0
        self.shadow_reports = 0

    # INPUTS

    def lookup(self, record, answer):
        for winner, route in ((answer.route, True), (answer.acl, False)):
            if winner is not None and winner.repaired and winner.entry.refresh_edge is not None:
                if record.cycle < winner.entry.refresh_edge + REFRESH_SEEN:
                    self.cases["window_repaired"] += 1
            if winner is None or not winner.entry.fault or winner.repaired:
                continue
            if winner.managed:
                slot = getattr(winner.entry, "slot", None)
                if slot is None:
                    self.env.error(f"lookup {record.seq} won a faulty managed entry whose slot is not known")
                    continue
            else:
                slot = winner.slot
            if winner.maybe_corrected:
                self.env.error(f"lookup {record.seq} won a corrected entry at {slot} inside its refresh window, "
                               "which the refresh queue monitor cannot follow")
            elif winner.managed and not winner.entry.shadow_bad:
                self.env.error(f"lookup {record.seq} won a faulty managed entry at {slot} whose shadow copy "
                               "is good, which the refresh queue monitor does not follow")
            elif winner.entry.refresh_edge is not None:
                self.cases["window_old"] += 1
                lead = record.cycle - winner.entry.refresh_edge
                self.latest_old = lead if self.latest_old is None else max(self.latest_old, lead)
            edge = record.cycle + REQUEST_DELAY
            self.requests.setdefault(edge, []).append(Request(slot, record.seq, route))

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
            entry = self.env.model.entries[slot[0]].get(slot[1]) if slot[0] < len(self.env.model.entries) else None
            # A refresh from a good shadow copy writes the entry as it is, so it may meet a command
            busy = not self.env.commands_idle() and (entry is None or entry.shadow_bad)
            self.takes.append((cycle, slot, busy))
            self.env.model.refresh_taken(*slot, cycle)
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

    def _edge(self, edge):
        take = None
        if self.takes and self.takes[0][0] == edge:
            _, take, busy = self.takes.popleft()
            if busy:
                self.env.error(f"edge {edge}: a refresh was taken while a command ran, which is not modelled")
            self._check_take(edge, take)
            self.last_take[take] = edge
        while self.writes and self.writes[0][0] <= edge:
            _, written = self.writes.popleft()
            self._rewrite(edge, written, take)

        # Requests meet the queue as it was before the edge, the taken one included
        requests = self.requests.pop(edge, [])
        dropped = []
        for request in requests:
            if any(waiting.slot == request.slot for waiting in self.queue):
                self.cases["merged"] += 1
                if self.last_pushed[request.route] != request.slot:
                    self.cases["merged_behind_last"] += 1
            elif len(self.queue) < QUEUE_PLACES:
                self.queue.append(request)
                self.last_pushed[request.route] = request.slot
            else:
                dropped.append(request)
        model = self.env.model
        model.counters.refresh_drop = (model.counters.refresh_drop + len(dropped)) & ones(32)
        if len(dropped) == 2:
            self.cases["double_drop"] += 1
        elif len(dropped) == 1:
            self.cases["single_drop"] += 1
        if len(requests) == 2:
            kept = [request for request in requests if all(request is not other for other in dropped)]
            if len(kept) == 1 and kept[0].route and self.queue and self.queue[-1] is kept[0]:
                self.cases["route_kept_acl_dropped"] += 1
            if len(self.queue) >= 2 and self.queue[-2] is requests[0] and self.queue[-1] is requests[1]:
                self.cases["queued_pair"] += 1

        if take is not None and self.queue:
            head = self.queue.popleft()
            self.taken += 1
            if model.refresh_executed(*head.slot):
                self.shadow_reports += 1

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
        if take != written and any(waiting.slot == written for waiting in self.queue):
            self.cases["rewritten_while_waiting"] += 1
        self.rewrite = None

    def _check_take(self, edge, slot):
        if not self.queue:
            self._mismatch(f"edge {edge}: the writer took a refresh of bank {slot[0]} row {slot[1]} "
                           "with the refresh queue empty")
        elif self.queue[0].slot != slot:
            waiting = ", ".join(f"{request.slot}" for request in self.queue)
            self._mismatch(f"edge {edge}: the writer took a refresh of {slot}, the head of the queue is "
                           f"{self.queue[0].slot} (lookup {self.queue[0].seq}; queue {waiting})")

    def _mismatch(self, message):
        self.mismatches += 1
        self.env.error(message)

    # END OF A STREAM

    def drained(self):
        return (not self.queue and not self.requests and not self.takes and not self.writes
                and self.done >= self.env.cycle - 1)

    async def drain(self, bound=4000, settle=64):
        """Wait until the queue is empty, then check that the writer takes nothing more for a while."""
        env = self.env
        await env.wait_until(self.drained, bound, "the drain of the refresh queue")
        for _ in range(settle):
            await RisingEdge(env.dut.clk)
        env.raise_errors()

    def report(self):
        text = ", ".join(f"{name} {count}" for name, count in self.cases.items())
        self.env.log.info("refresh queue: %d takes, %d reported an uncorrectable shadow copy; %s",
                          self.taken, self.shadow_reports, text)
        if self.latest_old is not None:
            self.env.log.info("refresh window: the old word was seen up to %d cycles after a take", self.latest_old)

    def require(self, names):
        """Fail when the stimulus did not reach a queue case it was meant to reach."""
        for name in names:
            if not self.cases[name]:
                self.env.error(f"the refresh stimulus never reached the queue case {name}")
