from collections import deque

from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

from stats_model import CNT_ID_W, NUM_KINDS, SEQ_MASK, Request, StatsModel

CLOCK_NS = 2.5
PKT_LEN_MAX = (1 << 14) - 1
# Cycles from a lookup's acceptance to stage 11
ACCEPT_TO_STATS = 11
# Longest time from a counter command to its done flag
REQUEST_CYCLES_MAX = 40


class BenchError(AssertionError):
    pass


def pack_update(lookup):
    if lookup is None:
        return 0
    value = 1
    value = (value << 32) | lookup["seq"]
    value = (value << NUM_KINDS) | lookup["win"]
    for kind in reversed(range(NUM_KINDS)):
        value = (value << CNT_ID_W) | lookup["id"][kind]
    return (value << 14) | lookup["len"]


def pack_request(request):
    value = request.kind
    value = (value << CNT_ID_W) | request.id
    value = (value << 1) | int(request.op == "clear")
    return (value << 1) | int(request.op == "clear_kind")


def pack_inject(inject):
    if inject is None:
        return 0
    value = inject["flips"]
    value = (value << 2) | inject["copies"]
    value = (value << 1) | inject["kind"]
    return (value << CNT_ID_W) | inject["id"]


def unpack_response(value):
    nbytes = value & ((1 << 56) - 1)
    pkts = (value >> 56) & ((1 << 40) - 1)
    boundary = (value >> 96) & SEQ_MASK
    error = (value >> 128) & 1
    return (error, boundary, pkts, nbytes)


class StatsBench:
    def __init__(self, dut, rng):
        self.dut = dut
        self.rng = rng
        self.model = None
        self.cycle = 0
        self.accept_rate = 0.9
        self.cpl_rate = 0.0
        self.lookup_source = None  # function returning (win, ids, len)
        self.upstream = deque()
        self.accepted_next = 0
        self.last_cpl = None
        self.queued = deque()  # requests to issue
        self.outstanding = None  # (request, issue cycle)
        self.inject = None
        self.stats = {"responses": 0, "errors": 0, "uncorrectable": 0, "inject_used": 0,
                      "waited": 0, "same_cycle": 0, "resets": 0}
        self.wait_max = 0
        self.release = False  # leave reset at the next falling edge
        self.schedule = {}  # cycle -> (win, ids, len) of a lookup at stage 11

    async def start(self):
        Clock(self.dut.clk, CLOCK_NS, unit="ns").start()
        self.drive_idle()
        self.dut.rst_n.value = 0
        for _ in range(3):
            await FallingEdge(self.dut.clk)
        num_ids = int(self.dut.tb_num_ids.value)
        pkt_w = int(self.dut.tb_pkt_w.value)
        byte_w = int(self.dut.tb_byte_w.value)
        seq_start = int(self.dut.tb_seq_start.value)
        self.num_ids = num_ids
        self.model = StatsModel(num_ids, pkt_w, byte_w, seq_start)
        self.restart_upstream()
        self.release = True

    def restart_upstream(self):
        self.upstream = deque([None] * ACCEPT_TO_STATS)
        self.accepted_next = self.model.seq_start
        self.last_cpl = None
        self.outstanding = None
        self.inject = None

    def drive_idle(self):
        self.dut.result_stats_upd_q11.value = 0
        self.dut.cmd_stats_cpl_valid.value = 0
        self.dut.cmd_stats_cpl_seq.value = 0
        self.dut.csr_stats_req_valid.value = 0
        self.dut.csr_stats_req.value = 0
        self.dut.csr_stats_inject.value = 0

    async def reset(self, cycles=2):
        """Reset in the middle of traffic; everything in flight is dropped."""
        await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 0
        self.drive_idle()
        for _ in range(cycles - 1):
            await FallingEdge(self.dut.clk)
        self.model.reset()
        self.restart_upstream()
        self.queued.clear()
        self.release = True
        self.stats["resets"] += 1

    def busy(self):
        return self.outstanding is not None

    def request(self, kind, counter_id, op):
        self.queued.append(Request(kind, counter_id, op, cycle=None))

    def arm(self, flips, copies, kind, counter_id):
        self.inject = {"flips": flips, "copies": copies, "kind": kind, "id": counter_id}

    def next_lookup(self):
        """Accept a new lookup (or not) and return the one reaching stage 11."""
        lookup = None
        if self.lookup_source is not None and self.rng.random() < self.accept_rate:
            win, ids, length = self.lookup_source()
            lookup = {"seq": self.accepted_next, "win": win, "id": ids, "len": length}
            self.accepted_next = (self.accepted_next + 1) & SEQ_MASK
        self.upstream.append(lookup)
        lookup = self.upstream.popleft()
        planned = self.schedule.pop(self.cycle, None)
        if planned is not None:
            assert lookup is None, "bench: a planned lookup meets a random one"
            win, ids, length = planned
            lookup = {"seq": self.accepted_next, "win": win, "id": ids, "len": length}
            self.accepted_next = (self.accepted_next + 1) & SEQ_MASK
        return lookup

    def next_completion(self):
        """A completion's commit sequence lies between lookups already past
        stage 11 and the next one to be accepted, and never goes back."""
        if self.rng.random() >= self.cpl_rate:
            return None
        seq = (self.accepted_next - self.rng.randrange(0, 16)) & SEQ_MASK
        if self.last_cpl is not None and ((seq - self.last_cpl) & SEQ_MASK) >= (1 << 31):
            seq = self.last_cpl
        self.last_cpl = seq
        return seq

    async def step(self):
        await FallingEdge(self.dut.clk)
        dut = self.dut
        if self.release:
            dut.rst_n.value = 1
            self.release = False
        lookup = self.next_lookup()
        cpl_seq = self.next_completion()
        request = None
        if self.queued and not self.busy():
            request = self.queued.popleft()
            self.outstanding = (request, self.cycle)
        inject = self.inject

        expected, entered = self.model.step(lookup, cpl_seq, request, inject)
        if entered is not None:
            waited = self.model.cycle - 1 - entered.cycle - 1
            self.wait_max = max(self.wait_max, waited)
            self.stats["waited"] += int(waited > 0)

        dut.result_stats_upd_q11.value = pack_update(lookup)
        dut.cmd_stats_cpl_valid.value = int(cpl_seq is not None)
        dut.cmd_stats_cpl_seq.value = cpl_seq if cpl_seq is not None else 0
        dut.csr_stats_req_valid.value = int(request is not None)
        dut.csr_stats_req.value = pack_request(request) if request is not None else 0
        dut.csr_stats_inject.value = pack_inject(inject)
        await ReadOnly()
        self.check(expected)
        self.cycle += 1

    def check(self, expected):
        dut = self.dut
        where = f"cycle {self.cycle}"
        valid = int(dut.stats_csr_resp_valid.value)
        if valid != (expected.response is not None):
            raise BenchError(f"{where}: response valid {valid}, expected {expected.response}")
        if valid:
            seen = unpack_response(int(dut.stats_csr_resp.value))
            request, issued = self.outstanding
            if seen != expected.response:
                raise BenchError(
                    f"{where}: {request.op} of kind {request.kind} id {request.id:#x}: response "
                    f"(error, boundary, pkts, bytes) {seen}, expected {expected.response}")
            if self.cycle - issued > REQUEST_CYCLES_MAX:
                raise BenchError(f"{where}: request of cycle {issued} took {self.cycle - issued} cycles")
            self.outstanding = None
            self.stats["responses"] += 1
            self.stats["errors"] += seen[0]
        pulses = int(dut.stats_csr_uncorrectable.value)
        indexes = int(dut.stats_csr_err_index.value)
        for kind in range(NUM_KINDS):
            pulse = (pulses >> kind) & 1
            want = expected.uncorrectable[kind]
            if pulse != (want is not None):
                raise BenchError(f"{where}: kind {kind} uncorrectable {pulse}, expected index {want}")
            if pulse:
                index = (indexes >> (CNT_ID_W * kind)) & ((1 << CNT_ID_W) - 1)
                if index != want:
                    raise BenchError(f"{where}: kind {kind} error index {index}, expected {want}")
                self.stats["uncorrectable"] += 1
        used = int(dut.stats_csr_inject_used.value)
        if used != int(expected.inject_used):
            raise BenchError(f"{where}: inject used {used}, expected {int(expected.inject_used)}")
        if used:
            # The register unit clears the armed count at this edge
            self.inject = dict(self.inject, flips=0)
            self.stats["inject_used"] += 1

    def report(self):
        self.dut._log.info(f"bench: {self.stats}, longest hold {self.wait_max} cycles")
        for name, count in sorted(self.model.events.items()):
            self.dut._log.info(f"  {name}: {count}")

    def require(self, *names):
        """Each named case of the model occurred at least once."""
        missing = [name for name in names if self.model.events[name] == 0]
        if missing:
            raise BenchError(f"cases not reached: {missing}")

    async def run(self, cycles):
        for _ in range(cycles):
            await self.step()

    async def drain(self, limit=200):
        for _ in range(limit):
            if not self.queued and not self.busy():
                return
            await self.step()
        raise BenchError(f"requests still open after {limit} cycles")
