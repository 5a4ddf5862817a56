import logging
import random
import sys
import warnings
from collections import deque
from dataclasses import dataclass, field
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, Event, FallingEdge, ReadOnly, RisingEdge, Timer
from cocotbext.axi import (
    AxiLiteBus,
    AxiLiteMaster,
    AxiStreamBus,
    AxiStreamFrame,
    AxiStreamSink,
    AxiStreamSource,
)

# The model and generator packages sit beside this folder. Test modules
# import this file before them so that both are on the path.
DV = Path(__file__).resolve().parent.parent
for package_dir in ("model", "gen"):
    if str(DV / package_dir) not in sys.path:
        sys.path.insert(0, str(DV / package_dir))

from solmodel import (  # noqa: E402
    LOOKUP_LATENCY,
    Completion,
    CounterAction,
    CounterKind,
    ModelError,
    Opcode,
    Status,
    Table,
    TcamModel,
    to_bytes,
)
from solmodel.banks import UP, Placement, Splice, splice  # noqa: E402
from solmodel.commands import Command  # noqa: E402
from solmodel.counters import CounterResult  # noqa: E402
from solmodel.routes import ChainForest, decode_route  # noqa: E402
from solmodel.spec import ACL_TABLES, DEST_NONE, NUM_CLASSES, ROUTE_TABLES, ROWS_PER_ENTRY, ROW_BITS, ones  # noqa: E402
from solgen import RawTables, run_seed, standard_profiles, standard_ranges, stimulus_seed  # noqa: E402
from solmodel.model import ERR_INJECT_MASK, OKAY  # noqa: E402
from solmodel.spec import (  # noqa: E402
    BUILDS,
    COUNTER_DONE_BOUND,
    COUNTER_ID_BITS,
    PACKET_LENGTH_SHIFT,
    Reg,
    seq_add,
    seq_before,
    seq_diff,
)

import tcam_coverage as coverage  # noqa: E402
from acl_monitor import AclMonitor  # noqa: E402
from route_checks import RouteChecks  # noqa: E402

CLOCK_NS = 2.5
FOREVER = 1 << 62
INIT_BOUND = 4096
RELEASE_OFFSET_NS = 0.3

READY_VALID_OUTPUTS = (
    "s_axis_req_tready",
    "s_axis_cmd_tready",
    "m_axis_res_tvalid",
    "m_axis_cpl_tvalid",
    "s_axil_awready",
    "s_axil_wready",
    "s_axil_arready",
    "s_axil_bvalid",
    "s_axil_rvalid",
)

# Writes the model can place while lookups and commands run
TRAFFIC_SAFE_WRITES = {Reg.PROFILE, Reg.RANGE, Reg.IRQ_ENABLE, Reg.HIT, Reg.SCRUB_CTRL, Reg.CNT_SEL, Reg.CNT_CMD}

# Writes that only the next command uses, so lookups may be in flight
COMMAND_SAFE_WRITES = {Reg.ERR_INJECT}

# Registers that lookups and the commands of the scrub tests leave alone, so
# they can be checked while traffic runs
SCRUB_REGISTERS = {
    Reg.SCRUB_CTRL,
    Reg.SCRUB_PASSES,
    Reg.PARITY_ERR_CNT,
    Reg.PARITY_ERR_SLOT,
    Reg.SHADOW_ERR_CNT,
    Reg.SHADOW_ERR_SLOT,
}


# A search happens five cycles after acceptance, so a bank write at the end of
# cycle T is first seen by the lookup accepted in cycle T - 4.
SEARCH_STAGE = 5
MAX_GROUP = 4

# The model keeps lookups apart for counter boundaries down to this many
# lookups below those whose results had left at the CNT_CMD write. A lookup
# counts before its result leaves, so a lower boundary is an error.
COUNTER_MARGIN = 64
COUNTER_STATUS_VALUES = {0x1, 0x2, 0x6}  # busy, done, done with error


class TestbenchError(AssertionError):
    pass


def random_pause(rng, busy):
    """Pause pattern for a stream port, busy being the fraction of paused cycles."""
    while True:
        yield rng.random() < busy


@dataclass
class LookupRecord:
    index: int  # lookups accepted since reset before this one
    seq: int
    cycle: int
    header: int
    tuser: int
    result: int = None
    result_cycle: int = None
    result_tuser: int = None
    missing: bool = False
    answer: object = None

    @property
    def known(self):
        return self.result is not None or self.missing


@dataclass
class CommandRecord:
    beats: list
    accept_cycle: int = None
    results_before: int = 0
    accepted_when_valid: int = None
    raw: int = None
    cpl_cycle: int = None
    seen: Completion = None
    predicted: Completion = None
    dropped: bool = False
    done: Event = field(default_factory=Event)


@dataclass
class RegisterWrite:
    addr: int
    data: int
    strb: int
    w_cycle: int
    expected_resp: int = None
    version: object = None
    b_cycle: int = None
    resp: int = None


@dataclass
class CounterOp:
    """One CNT_CMD, from its W transfer to the check of its response against the model."""

    kind: int
    counter_id: int
    action: int
    w_cycle: int
    results_before: int  # lookups whose results had left at the W transfer
    commit_floor: int  # commit of the last completion that left before the W transfer
    done_cycle: int = None
    status: int = None  # CNT_STATUS as read when done
    seen: CounterResult = None
    expected: CounterResult = None
    resolved: Event = field(default_factory=Event)
    dropped: bool = False


@dataclass
class RegisterRead:
    addr: int
    ar_cycle: int
    r_cycle: int = None
    data: int = None
    resp: int = None


def register_name(model, addr):
    name, _ = model.register_at(addr)
    if name is None:
        return "UNMAPPED"
    if name == "?":
        return "PAST_BUILD"
    return Reg(name).name


# Bits of the writer's bank-write bus besides the slot number
BANK_WRITE_FIXED_BITS = 1 + 2 + 4 + 2 * 4 * ROW_BITS + 1


def build_config(dut):
    """The array size of the simulated build, from the slot width of the writer's bank-write bus."""
    slot_bits = len(dut.writer_bank_write) - BANK_WRITE_FIXED_BITS
    for config in BUILDS:
        if config.bank_index_bits + config.row_index_bits == slot_bits:
            return config
    raise ValueError(f"no build has a {slot_bits}-bit slot number")


class TcamEnv:
    """Drivers, monitors and scoreboard around sol_tcam_top."""

    def __init__(self, dut, seed=1, config=None, seq_start=0):
        self.dut = dut
        self.log = logging.getLogger("cocotb.tb")
        self.config = config or build_config(dut)
        self.seed = stimulus_seed(seed)
        self.rng = random.Random(self.seed)
        self.log.info("stimulus seed %d (test seed %d, run seed %d)", self.seed, seed, run_seed())
        self.model = TcamModel(self.config, seq_start=seq_start)
        self.cycle = 0
        self.errors = []
        self.error_event = Event()
        self.post_reset = -1
        self.e3_cycle = None
        self.scrub_covered = set()

        # Power-on reset: a falling edge on rst_n, so that flops which start
        # from random values see their asynchronous reset
        dut.rst_n.value = 1
        cocotb.start_soon(self._power_on_reset())
        for port in ("s_axis_req", "s_axis_cmd", "m_axis_cpl", "s_axil"):
            logging.getLogger(f"cocotb.{dut._name}.{port}").setLevel(logging.WARNING)
        warnings.filterwarnings("ignore", category=DeprecationWarning, module=r"cocotbext\..*")
        self.req_source = AxiStreamSource(
            AxiStreamBus.from_prefix(dut, "s_axis_req"), dut.clk, dut.rst_n, reset_active_level=False
        )
        self.cmd_source = AxiStreamSource(
            AxiStreamBus.from_prefix(dut, "s_axis_cmd"), dut.clk, dut.rst_n, reset_active_level=False
        )
        self.cpl_sink = AxiStreamSink(
            AxiStreamBus.from_prefix(dut, "m_axis_cpl"), dut.clk, dut.rst_n, reset_active_level=False
        )
        self.axil = AxiLiteMaster(
            AxiLiteBus.from_prefix(dut, "s_axil"), dut.clk, dut.rst_n, reset_active_level=False
        )

        self.routes = None
        self.acl_monitor = None
        self.refresh = None
        self._clear_state()
        self.traffic_task = None
        cocotb.start_soon(self._sampler())

    # STATE

    def _clear_state(self):
        self.lookups = []
        self.inflight = deque()
        self.results_known = 0
        self.sent_commands = deque()
        self.cmd_beats = []
        self.cmd_inflight = deque()
        self.cmd_done = deque()
        self.last_commit = self.seq_start
        self.cpl_valid_count = None
        self.aw_queue = deque()
        self.w_queue = deque()
        self.b_queue = deque()
        self.ar_queue = deque()
        self.reads = []
        self.writes = []
        self.counter_ops = deque()
        self.counter_checked = 0
        self.last_cpl_commit = None
        self.cpl_commit_before = None  # last completion commit before the current cycle
        if self.routes is not None:
            self.routes.reset()
        if self.refresh is not None:
            self.refresh.reset()

    @property
    def req_count(self):
        return len(self.lookups)

    # SEQUENCE NUMBERS
    # Lists and the model's order use the index of a lookup since reset. The
    # block's numbers start at seq_start and wrap at 2^32.

    @property
    def seq_start(self):
        return self.model.seq_start

    def seq_of(self, index):
        return seq_add(self.seq_start, index)

    def index_of(self, seq):
        return seq_diff(seq, self.seq_start)

    @property
    def scored(self):
        """Index of the next lookup the model evaluates."""
        return self.index_of(self.model.next_seq)

    def error(self, message):
        text = f"cycle {self.cycle}: {message}"
        self.errors.append(text)
        if len(self.errors) <= 30:
            self.log.error(text)
        self.error_event.set()

    def raise_errors(self):
        if self.errors:
            shown = "\n".join(self.errors[:10])
            raise TestbenchError(f"{len(self.errors)} check(s) failed, first ones:\n{shown}")

    # SAMPLING

    @staticmethod
    def level(signal):
        try:
            return int(signal.value)
        except ValueError:
            return None

    def _control(self, name):
        value = self.level(getattr(self.dut, name))
        if value is None:
            self.error(f"{name} is not 0 or 1")
        return value

    async def _sampler(self):
        falling = FallingEdge(self.dut.clk)
        read_only = ReadOnly()
        while True:
            await falling
            await read_only
            try:
                self._sample()
            except ModelError as exc:
                self.error(f"model driven out of order: {exc}")
            self.cycle += 1

    def _sample(self):
        dut = self.dut
        if self.level(dut.rst_n) != 1:
            self.post_reset = -1
            # Before the first rising edge a design that starts from random
            # values has not yet applied its reset
            if self.cycle > 0:
                self._check_outputs_low("during reset")
            return
        self.post_reset += 1
        if self.post_reset == 3:
            self.e3_cycle = self.cycle
        if self.post_reset < 3:
            self._check_outputs_low("before E3")
            return

        req_ready = self._control("s_axis_req_tready")
        if req_ready != 1:
            self.error(f"s_axis_req_tready low {self.post_reset - 3} cycles after E3")
        if self._control("s_axis_req_tvalid") and req_ready:
            record = LookupRecord(
                index=self.req_count,
                seq=self.seq_of(self.req_count),
                cycle=self.cycle,
                header=int(dut.s_axis_req_tdata.value),
                tuser=int(dut.s_axis_req_tuser.value),
            )
            self.lookups.append(record)
            self.inflight.append(record)

        self._sample_result()
        self._sample_commands()
        self._sample_registers()
        while not self.cpl_sink.empty():
            self.cpl_sink.recv_nowait()
        self._counter_horizon()
        self._score()
        if self.refresh is not None:
            self.refresh.sample(self.cycle)

    def _check_outputs_low(self, when):
        for name in READY_VALID_OUTPUTS:
            if self.level(getattr(self.dut, name)) != 0:
                self.error(f"{name} not low {when}")

    def _sample_result(self):
        valid = self._control("m_axis_res_tvalid")
        if valid:
            data = self.level(self.dut.m_axis_res_tdata)
            if data is None:
                self.error("m_axis_res_tdata has X or Z bits while valid")
                data = -1
            if not self.inflight:
                self.error(f"result 0x{data:016x} with no request in flight")
            else:
                record = self.inflight.popleft()
                record.result_tuser = self.level(self.dut.m_axis_res_tuser)
                if record.result_tuser is None:
                    self.error("m_axis_res_tuser has X or Z bits while valid")
                if self.cycle != record.cycle + LOOKUP_LATENCY:
                    self.error(
                        f"result of lookup {record.seq} (accepted in cycle {record.cycle}) "
                        f"came after {self.cycle - record.cycle} cycles"
                    )
                record.result = data
                record.result_cycle = self.cycle
                self.results_known += 1
        while self.inflight and self.inflight[0].cycle + LOOKUP_LATENCY < self.cycle:
            record = self.inflight.popleft()
            record.missing = True
            self.results_known += 1
            self.error(f"no result for lookup {record.seq} accepted in cycle {record.cycle}")

    def _sample_commands(self):
        dut = self.dut
        self.cpl_commit_before = self.last_cpl_commit
        if self._control("s_axis_cmd_tvalid") and self._control("s_axis_cmd_tready"):
            self.cmd_beats.append(int(dut.s_axis_cmd_tdata.value))
            if self._control("s_axis_cmd_tlast"):
                if not self.sent_commands:
                    self.error("a command was accepted that the testbench did not send")
                    record = CommandRecord(beats=list(self.cmd_beats))
                else:
                    record = self.sent_commands.popleft()
                    if record.beats != self.cmd_beats:
                        self.error("command beats seen on the port differ from those sent")
                record.accept_cycle = self.cycle
                record.results_before = self.results_known
                self.cmd_inflight.append(record)
                self.cmd_beats = []
                if self.routes is not None:
                    self.routes.accepted(record)

        cpl_valid = self._control("m_axis_cpl_tvalid")
        if cpl_valid and self.cpl_valid_count is None:
            self.cpl_valid_count = self.req_count
        if cpl_valid and self._control("m_axis_cpl_tready"):
            data = self.level(dut.m_axis_cpl_tdata)
            if data is None:
                self.error("m_axis_cpl_tdata has X or Z bits while valid")
                data = 0
            if not self.cmd_inflight:
                self.error(f"completion 0x{data:032x} with no command outstanding")
            else:
                record = self.cmd_inflight.popleft()
                record.raw = data
                record.cpl_cycle = self.cycle
                self.last_cpl_commit = Completion.from_int(data).commit_seq
                record.accepted_when_valid = self.cpl_valid_count
                self.cmd_done.append(record)
                if self.routes is not None:
                    self.routes.completed(record)
            self.cpl_valid_count = None
        if self.routes is not None:
            self.routes.sample(self.cycle)

    def _sample_registers(self):
        dut = self.dut
        if self._control("s_axil_awvalid") and self._control("s_axil_awready"):
            self.aw_queue.append((int(dut.s_axil_awaddr.value), self.cycle))
        if self._control("s_axil_wvalid") and self._control("s_axil_wready"):
            self.w_queue.append((int(dut.s_axil_wdata.value), int(dut.s_axil_wstrb.value), self.cycle))
        while self.aw_queue and self.w_queue:
            addr, aw_cycle = self.aw_queue.popleft()
            data, strb, w_cycle = self.w_queue.popleft()
            self.b_queue.append(self._apply_write(addr, data, strb, max(aw_cycle, w_cycle)))
        if self._control("s_axil_bvalid") and self._control("s_axil_bready"):
            resp = int(dut.s_axil_bresp.value)
            if not self.b_queue:
                self.error("write response with no write outstanding")
            else:
                write = self.b_queue.popleft()
                write.b_cycle = self.cycle
                write.resp = resp
                if write.version is not None:
                    write.version.b_cycle = self.cycle
                if write.expected_resp is not None and resp != write.expected_resp:
                    self.error(
                        f"write 0x{write.data:08x} to 0x{write.addr:04x} strobe 0x{write.strb:x}: "
                        f"response {resp}, expected {write.expected_resp}"
                    )
        if self._control("s_axil_arvalid") and self._control("s_axil_arready"):
            self.ar_queue.append(RegisterRead(int(dut.s_axil_araddr.value), self.cycle))
        if self._control("s_axil_rvalid") and self._control("s_axil_rready"):
            if not self.ar_queue:
                self.error("read data with no read outstanding")
            else:
                read = self.ar_queue.popleft()
                read.r_cycle = self.cycle
                read.data = self.level(dut.s_axil_rdata)
                read.resp = int(dut.s_axil_rresp.value)
                if read.data is None:
                    self.error(f"read of 0x{read.addr:04x} returned X or Z bits")
                    read.data = 0
                self.reads.append(read)

    def _apply_write(self, addr, data, strb, w_cycle):
        write = RegisterWrite(addr, data, strb, w_cycle)
        self.writes.append(write)
        name = register_name(self.model, addr)
        if name is None:
            self.error(f"write to 0x{addr:04x}, whose behaviour this build does not state")
            return write
        kind = "write" if strb == 0xF else "partial"
        coverage.register(name, kind)
        reg, _ = self.model.register_at(addr)
        if reg == Reg.ERR_INJECT and not (data | self.model.err_inject) & ERR_INJECT_MASK:
            # Only the counter fields, which no command uses
            safe = True
        elif reg in COMMAND_SAFE_WRITES:
            safe = self.commands_idle()
        else:
            safe = reg in TRAFFIC_SAFE_WRITES or self.idle()
        if strb == 0xF and reg is not None and not safe:
            self.error(f"write to {name} while lookups or commands are in flight is not modelled")
        versions = len(self.model.config_log)
        clears = len(self.model.hit_clears)
        if reg == Reg.CNT_CMD and strb == 0xF:
            self._counter_write(data, w_cycle)
        write.expected_resp = self.model.write_register(addr, data, strb, w_cycle, FOREVER)
        if len(self.model.config_log) > versions:
            write.version = self.model.config_log[-1]
        elif len(self.model.hit_clears) > clears:
            write.version = self.model.hit_clears[-1]
        return write

    # SCOREBOARD

    def commands_idle(self):
        return not self.sent_commands and not self.cmd_inflight and not self.cmd_done and not self.cmd_beats

    def idle(self):
        return (not self.inflight and self.commands_idle() and self.scored == self.req_count
                and not self.counter_ops)

    def _lookup_safe(self, record):
        if self.cmd_done:
            commit = Completion.from_int(self.cmd_done[0].raw).commit_seq
            return seq_before(record.seq, commit) or seq_before(record.seq, self.model.next_seq)
        if self.cmd_inflight:
            result_cycle = record.cycle + LOOKUP_LATENCY
            return self.cmd_inflight[0].accept_cycle > result_cycle
        return True

    def _score(self):
        progress = True
        while progress:
            progress = False
            if self.cmd_done and self._try_command(self.cmd_done[0]):
                self.cmd_done.popleft()
                progress = True
                continue
            if self.counter_ops and self._try_counter(self.counter_ops[0]):
                self.counter_ops.popleft()
                progress = True
                continue
            index = self.scored
            if index < self.req_count and self.lookups[index].known and self._lookup_safe(self.lookups[index]):
                self._check_lookup(self.lookups[index])
                progress = True

    def _check_lookup(self, record):
        answers = self.model.answers(record.cycle, record.header, record.tuser)
        chosen = answers[0]
        if not record.missing:
            matching = [a for a in answers if a.result == record.result]
            if matching:
                chosen = matching[0]
                if record.result_tuser is not None:
                    self._check_result_tuser(record, chosen)
            else:
                expected = ", ".join(f"0x{a.result:016x}" for a in answers)
                self.error(
                    f"lookup {record.seq} (cycle {record.cycle}, tuser 0x{record.tuser:09x}, "
                    f"header 0x{record.header:064x}): result 0x{record.result:016x}, "
                    f"expected {expected}"
                )
        self.model.accept_lookup(record.seq, record.cycle, chosen, record.tuser, record.result_tuser)
        record.answer = chosen
        self._cover_counting(record, chosen)
        if self.refresh is not None:
            self.refresh.lookup(record, chosen)
        for winner in chosen.winners:
            coverage.winner(Table(winner.table).name, winner.rank > 0)
            if winner.table in ROUTE_TABLES and winner.managed:
                coverage.route_winner(Table(winner.table).name)
        if chosen.route is not None and chosen.acl is not None:
            coverage.two_tables(True)
        rules = {a.acl.entry.rule_id for a in answers if a.acl is not None and a.acl.managed}
        if len(rules) > 1:
            coverage.acl_tie(True)

    def _check_result_tuser(self, record, answer):
        if self.model.tuser_allowed(answer, record.result_tuser):
            return
        route_ids, acl_ids = self.model.counted_ids(answer)
        route_id = record.result_tuser & ((1 << COUNTER_ID_BITS) - 1)
        acl_id = record.result_tuser >> COUNTER_ID_BITS
        self.error(
            f"lookup {record.seq} (result 0x{record.result:016x}): result TUSER route id {route_id} ACL id "
            f"{acl_id}, expected route {sorted(route_ids) or [0]} and ACL {sorted(acl_ids) or [0]}"
        )

    def _cover_counting(self, record, answer):
        if record.result_tuser is None:
            return
        route_ids, acl_ids = self.model.counted_ids(answer)
        length = record.tuser >> PACKET_LENGTH_SHIFT
        counted = {CounterKind.ROUTE: record.result_tuser & ones(COUNTER_ID_BITS),
                   CounterKind.ACL: record.result_tuser >> COUNTER_ID_BITS}
        for kind, ids in ((CounterKind.ROUTE, route_ids), (CounterKind.ACL, acl_ids)):
            if ids:
                coverage.counted(kind.name, length, counted[kind] >= self.config.num_counters)
        if len(acl_ids) > 1:
            coverage.counted_tie(True)

    # COUNTER COMMANDS

    def _counter_write(self, data, w_cycle):
        """A CNT_CMD W transfer: follow the command it starts, unless the block ignores it."""
        action = next((bit for bit in (CounterAction.CLEAR_KIND, CounterAction.READ_CLEAR, CounterAction.READ)
                       if data & bit), None)
        busy = bool(self.model.cnt_status & 1)
        if action is None or busy:
            return
        select = self.model.cnt_sel
        op = CounterOp(
            kind=select >> 16 & 1,
            counter_id=select & ((1 << COUNTER_ID_BITS) - 1),
            action=action,
            w_cycle=w_cycle,
            results_before=self.results_known,
            commit_floor=self.cpl_commit_before,
        )
        self.counter_ops.append(op)

    def _try_counter(self, op):
        """Check a counter response once every lookup below its boundary has been scored."""
        if op.seen is None:
            return False
        boundary_index = self.index_of(op.seen.boundary)
        if boundary_index > self.scored:
            return False
        try:
            op.expected = self.model.counter_command(op.kind, op.counter_id, op.action, op.seen.boundary,
                                                     op.seen.error)
        except ModelError as exc:
            self.error(f"counter command {self.describe_counter(op)}: {exc}")
            op.resolved.set()
            return True
        if op.seen != op.expected:
            self.error(f"counter command {self.describe_counter(op)}: {op.seen.describe()}, "
                       f"expected {op.expected.describe()}")
        self._cover_counter(op)
        op.resolved.set()
        return True

    @staticmethod
    def describe_counter(op):
        return (f"{CounterAction(op.action).name} of {CounterKind(op.kind).name} id {op.counter_id} "
                f"(W transfer in cycle {op.w_cycle})")

    def _cover_counter(self, op):
        coverage.counter_op(CounterAction(op.action).name, CounterKind(op.kind).name)
        if op.seen.error:
            coverage.counter_error_response(CounterAction(op.action).name)
        index = self.index_of(op.seen.boundary)
        if 0 < index < self.req_count and self.lookups[index].cycle == self.lookups[index - 1].cycle + 1:
            # Lookups ran every cycle across the boundary, and the counted ones below it were in flight
            previous = self.lookups[index - 1].answer
            if previous is not None and op.action != CounterAction.CLEAR_KIND:
                route_ids, acl_ids = self.model.counted_ids(previous)
                ids = route_ids if op.kind == CounterKind.ROUTE else acl_ids
                if op.counter_id in ids:
                    coverage.counter_boundary_hot(CounterAction(op.action).name)
        self.counter_checked += 1

    def _counter_horizon(self):
        lowest = self.results_known
        for op in self.counter_ops:
            lowest = min(lowest, op.results_before)
        self.model.stats.advance(max(0, lowest - COUNTER_MARGIN))

    async def collect_counter(self, op, bound=4000):
        """Poll CNT_STATUS until done, read the response registers and wait for the model's check."""
        while True:
            status, resp = await self.read(Reg.CNT_STATUS)
            read = self.reads[-1]
            if resp != OKAY or status not in COUNTER_STATUS_VALUES:
                self.error(f"CNT_STATUS read 0x{status:08x} response {resp} after {self.describe_counter(op)}")
            late = read.ar_cycle > op.w_cycle + COUNTER_DONE_BOUND
            if status & 0x2:
                break
            if late:
                self.error(f"CNT_STATUS 0x{status:08x} read from cycle {read.ar_cycle}, over "
                           f"{COUNTER_DONE_BOUND} cycles after the W transfer of {self.describe_counter(op)}")
                if read.ar_cycle > op.w_cycle + bound:
                    raise TestbenchError(f"counter command {self.describe_counter(op)} never done")
        op.done_cycle = read.r_cycle
        op.status = status
        self.model.cnt_status &= ~1
        words = {}
        for reg in (Reg.CNT_BOUNDARY, Reg.CNT_PKT_LO, Reg.CNT_PKT_HI, Reg.CNT_BYTE_LO, Reg.CNT_BYTE_HI):
            words[reg], resp = await self.read(reg)
            if resp != OKAY:
                self.error(f"read of {reg.name} gave response {resp}")
        if words[Reg.CNT_PKT_HI] >> 8 or words[Reg.CNT_BYTE_HI] >> 24:
            self.error(f"counter response has bits set past the counts: PKT_HI 0x{words[Reg.CNT_PKT_HI]:08x} "
                       f"BYTE_HI 0x{words[Reg.CNT_BYTE_HI]:08x}")
        op.seen = CounterResult(
            error=bool(status & 0x4),
            boundary=words[Reg.CNT_BOUNDARY],
            packets=words[Reg.CNT_PKT_LO] | (words[Reg.CNT_PKT_HI] & 0xFF) << 32,
            bytes=words[Reg.CNT_BYTE_LO] | (words[Reg.CNT_BYTE_HI] & 0xFFFFFF) << 32,
        )
        self._check_boundary(op)
        await self.wait_until(lambda: op.resolved.is_set(), bound, f"check of {self.describe_counter(op)}")
        if op.dropped:
            raise TestbenchError(f"counter command {self.describe_counter(op)} was dropped by a reset")
        self.raise_errors()
        return op

    def _check_boundary(self, op):
        boundary = op.seen.boundary
        what = f"counter command {self.describe_counter(op)}: boundary {boundary}"
        if op.commit_floor is not None and seq_before(boundary, op.commit_floor):
            self.error(f"{what} is below commit {op.commit_floor} of a completion that left before its W transfer")
        accepted = len(self.lookups)
        while accepted and self.lookups[accepted - 1].cycle > op.done_cycle:
            accepted -= 1
        if seq_before(self.seq_of(accepted), boundary):
            self.error(f"{what} is past the {accepted} lookups accepted when done was read")
            op.seen.boundary = self.seq_of(accepted)
        if self.index_of(boundary) < op.results_before - COUNTER_MARGIN:
            self.error(f"{what} is below lookups whose results had left {COUNTER_MARGIN} lookups before its W "
                       f"transfer (up to number {self.seq_of(op.results_before - 1)})")
            op.seen.boundary = self.seq_of(max(0, op.results_before - COUNTER_MARGIN))

    async def counter_command(self, kind, counter_id, action, select=True):
        """Select a counter, start a counter command and check its response; returns the CounterOp."""
        if select:
            await self.write(Reg.CNT_SEL, counter_id & ((1 << COUNTER_ID_BITS) - 1) | int(kind) << 16)
        ops = len(self.counter_ops)
        started = {id(op) for op in self.counter_ops}
        await self.write(Reg.CNT_CMD, int(action))
        new = [op for op in self.counter_ops if id(op) not in started]
        if not new:
            raise TestbenchError(f"CNT_CMD write of {int(action)} started no command (busy or ignored), "
                                 f"{ops} command(s) pending")
        return await self.collect_counter(new[0])

    async def read_counter(self, kind, counter_id, clear=False):
        action = CounterAction.READ_CLEAR if clear else CounterAction.READ
        op = await self.counter_command(kind, counter_id, action)
        return op.seen

    async def clear_counters(self, kind):
        op = await self.counter_command(kind, 0, CounterAction.CLEAR_KIND)
        return op.seen

    def _try_command(self, record):
        seen = Completion.from_int(record.raw)
        commit = seen.commit_seq
        index = self.index_of(commit)
        if index >= self.scored and self.results_known < min(index, self.req_count):
            return False

        if seq_before(commit, self.last_commit):
            self.error(f"commit {commit} of command tag 0x{seen.tag:04x} is below the previous {self.last_commit}")
        if record.accepted_when_valid is not None and seq_before(self.seq_of(record.accepted_when_valid), commit):
            self.error(
                f"commit {commit} of command tag 0x{seen.tag:04x} is beyond the "
                f"{record.accepted_when_valid} requests accepted when it completed (next number "
                f"{self.seq_of(record.accepted_when_valid)})"
            )
        if seq_before(commit, self.seq_of(record.results_before)):
            self.error(
                f"commit {commit} of command tag 0x{seen.tag:04x} is below lookups whose "
                f"results had left before it was accepted (up to number {self.seq_of(record.results_before - 1)})"
            )
        if Completion.reserved_bits(record.raw):
            self.error(f"completion 0x{record.raw:032x} has reserved bits [95:81] set")
        if not seq_before(commit, self.last_commit):
            self.last_commit = commit

        # Lookups below the commit see the state before the command
        target = min(max(index, self.scored), self.req_count)
        while self.scored < target:
            self._check_lookup(self.lookups[self.scored])
        placement = getattr(record, "placement", None)
        predicted = self.model.command(record.beats, self.seq_of(target), seen=seen,
                                       cycles=(record.accept_cycle, self.cycle), placement=placement)
        predicted = Completion(**{**predicted.__dict__, "commit_seq": commit})
        record.seen = seen
        record.predicted = predicted
        if predicted.moves is None:
            # The model does not place entries, so the route monitor counts these moves on the bank writes
            if seen.moves > self.model.moves_bound:
                self.error(f"completion {seen.describe()}: over the {self.model.moves_bound} moves of the longest chain")
            predicted = Completion(**{**predicted.__dict__, "moves": seen.moves})
        if seen != predicted:
            self.error(f"completion {seen.describe()}, expected {predicted.describe()}")
        self._cover_command(record, index)
        record.done.set()
        return True

    def _cover_command(self, record, index):
        seen = record.seen
        opcode = Opcode(seen.opcode).name if seen.opcode in set(Opcode) else "UNKNOWN"
        status = Status(seen.status).name if seen.status in set(Status) else None
        if status:
            coverage.completion(opcode, status)
        if seen.status == Status.MALFORMED:
            coverage.reason(seen.detail)
        command = Command(record.beats)
        managed = self.model.managed[command.table]
        if seen.opcode in (Opcode.ACL_INSERT, Opcode.ACL_DELETE) or (
            seen.opcode == Opcode.HIT_QUERY and managed and command.table not in ROUTE_TABLES
        ):
            coverage.managed_update(opcode, status, seen.moves)
        route_form = seen.opcode == Opcode.HIT_QUERY and managed and command.table in ROUTE_TABLES
        if seen.opcode in (Opcode.ROUTE_INSERT, Opcode.ROUTE_DELETE) or route_form:
            case = getattr(record, "route_case", None) if seen.status == Status.OK else None
            route_status = Status(seen.status).name if seen.status in set(Status) else None
            coverage.route_update(opcode, route_status, case, seen.moves)
            if route_form and seen.status == Status.OK:
                coverage.route_hit_query(seen.hit)
        if seen.status == Status.SHADOW_ERROR and seen.detail >> 17 & 1:
            coverage.frozen_refusal("BANK_MOVE" if seen.opcode == Opcode.BANK_MOVE else "update")
        if seen.opcode == Opcode.BANK_MOVE and seen.status == Status.OK:
            self._cover_bank_move()
        if seen.status != Status.OK:
            return
        straddled = 0 < index < self.req_count and self.lookups[index].cycle == self.lookups[index - 1].cycle + 1
        if seen.opcode == Opcode.SLOT_WRITE:
            coverage.entry_width(command.table.name)
            if straddled:
                coverage.commit_boundary(command.table.name)
        if seen.opcode == Opcode.BANK_MOVE and straddled:
            coverage.bank_move_boundary(True)

    def _cover_bank_move(self):
        case = self.model.last_bank_move
        if case is None or case.splice is None:
            return
        if case.source is not None and case.source == case.destination:
            if case.source_held:
                coverage.bank_move("rank")
            return
        if case.destination_held:
            kinds = {None: "join", "up": "join_up", "down": "join_down"}
            coverage.bank_move(kinds[case.splice.direction])
        if case.source_held:
            coverage.bank_move("leave")
        managed = case.managed
        if case.source is not None and case.destination is not None and managed[case.source] \
                and managed[case.destination] and (case.source in ROUTE_TABLES) != (case.destination in ROUTE_TABLES):
            coverage.bank_move("cross_engine")

    # CLOCK AND RESET

    async def cycles(self, count):
        await ClockCycles(self.dut.clk, count)
        self.raise_errors()

    async def wait_until(self, condition, bound, what):
        for _ in range(bound):
            if condition():
                return
            await RisingEdge(self.dut.clk)
            if self.errors:
                self.raise_errors()
        if not condition():
            raise TestbenchError(f"cycle {self.cycle}: {what} did not happen within {bound} cycles")

    async def _power_on_reset(self):
        # The clock starts once reset is applied, so no clock edge ever sees
        # a state that the reset has not cleared
        await Timer(100, "ps")
        self.dut.rst_n.value = 0
        await Timer(100, "ps")
        Clock(self.dut.clk, CLOCK_NS, unit="ns").start()

    async def reset(self, hold=4, assert_delay_ns=None, before_release=None):
        """Assert rst_n asynchronously, drop everything in flight, release after hold cycles."""
        if assert_delay_ns is not None:
            await Timer(assert_delay_ns, "ns")
        self.dut.rst_n.value = 0
        self.post_reset = -1
        self.stop_traffic()
        self.req_source.clear()
        self.cmd_source.clear()
        for record in list(self.sent_commands) + list(self.cmd_inflight) + list(self.cmd_done):
            record.dropped = True
            record.done.set()
        for op in self.counter_ops:
            op.dropped = True
            op.resolved.set()
        self._clear_state()
        self.model.reset()
        await ClockCycles(self.dut.clk, hold)
        if before_release is not None:
            before_release()
        await Timer(RELEASE_OFFSET_NS, "ns")
        self.dut.rst_n.value = 1

    async def wait_init(self):
        """Poll STATUS.init_done; the initialization has a stated bound."""
        await self.wait_until(lambda: self.post_reset >= 3, 8, "E3")
        start = self.cycle
        while True:
            value, resp = await self.read(Reg.STATUS)
            if resp == OKAY and value & 1:
                self.model.scrub_start(self.reads[-1].r_cycle)
                return
            if self.cycle - start > INIT_BOUND + 64:
                raise TestbenchError(f"STATUS.init_done not set {self.cycle - start} cycles after E3")
            await self.cycles(16)

    async def start(self, profiles=None, ranges=None):
        await self.reset()
        await self.wait_init()
        if profiles:
            for number, profile in profiles.items():
                await self.write_profile(number, profile)
        if ranges:
            for index, port_range in enumerate(ranges):
                await self.write(Reg.RANGE + 4 * index, port_range.to_word())

    # REGISTERS

    async def write(self, addr, data, strb=0xF):
        """One AXI4-Lite write; the monitor checks the response against the model."""
        if strb == 0xF:
            result = await self.axil.write(addr, data.to_bytes(4, "little"))
        else:
            low = (strb & -strb).bit_length() - 1
            length = strb.bit_length() - low
            assert strb == ((1 << length) - 1) << low, "strobe must be contiguous"
            payload = (data >> (8 * low)).to_bytes(4, "little")[:length]
            result = await self.axil.write(addr + low, payload)
        await RisingEdge(self.dut.clk)
        if result is None:
            return None
        return int(result.resp)

    async def read(self, addr):
        result = await self.axil.read(addr, 4)
        await RisingEdge(self.dut.clk)
        if result is None:
            return None, None
        name = register_name(self.model, addr)
        if name:
            coverage.register(name, "read")
        return int.from_bytes(result.data, "little"), int(result.resp)

    async def check_read(self, addr, what="", quiet=True):
        """Read a register in a quiet state, or a scrub register at any time, and compare it with the model."""
        if quiet:
            await self.quiet()
        elif addr not in SCRUB_REGISTERS:
            raise TestbenchError(f"register 0x{addr:04x} can only be checked in a quiet state")
        value, resp = await self.read(addr)
        read = self.reads[-1]
        cycles = (read.ar_cycle, read.r_cycle)
        expect = self.model.read_register(addr, seq=self.seq_of(self.req_count), cycles=cycles)
        if not expect.accepts(value, resp):
            self.error(
                f"read of 0x{addr:04x} {what}gave 0x{value:08x} response {resp}, "
                f"expected {expect.describe()} response {expect.resp}"
            )
        else:
            self.model.observe(addr, value, cycles)
            for event in self.model.scrub_events:
                if event.done and id(event) not in self.scrub_covered:
                    self.scrub_covered.add(id(event))
                    coverage.scrub_event(event.kind)
        return value

    async def setup_standard(self, numbers=None):
        """Write the standard profiles and comparators; return a raw-table generator."""
        profiles = standard_profiles()
        numbers = sorted(profiles) if numbers is None else numbers
        for number in numbers:
            await self.write_profile(number, profiles[number])
        ranges = standard_ranges()
        for index, port_range in enumerate(ranges):
            await self.write(Reg.RANGE + 4 * index, port_range.to_word())
        chosen = {number: profiles[number] for number in numbers}
        return RawTables(self.config, self.rng, chosen), ranges

    async def check_irq(self):
        await self.quiet()
        await self.cycles(2)
        level = self.level(self.dut.irq)
        if level not in {int(allowed) for allowed in self.model.irq_levels()}:
            self.error(
                f"irq is {level}, expected {int(self.model.irq)} (status 0x{self.model.irq_status:02x}, "
                f"enable 0x{self.model.irq_enable:02x})"
            )

    async def write_profile(self, number, profile):
        for word, value in enumerate(profile.to_words()[:14]):
            await self.write(Reg.PROFILE + 64 * number + 4 * word, value)

    # COMMANDS

    def send_command(self, beats):
        record = CommandRecord(beats=list(beats))
        self.sent_commands.append(record)
        self.cmd_source.send_nowait(AxiStreamFrame(to_bytes(beats)))
        return record

    async def command(self, beats, bound=20000):
        record = self.send_command(beats)
        await self.wait_command(record, bound)
        return record

    async def wait_command(self, record, bound=20000):
        await self.wait_until(record.done.is_set, bound, f"completion of command {record.beats[0]:#x}")
        self.raise_errors()
        if record.dropped:
            raise TestbenchError(f"command {record.beats[0]:#x} was dropped by a reset")
        return record

    # LOOKUPS

    def lookup(self, header, tuser):
        self.req_source.send_nowait(AxiStreamFrame(header.to_bytes(32, "little"), tuser=tuser))

    def start_traffic(self, next_request, depth=4):
        """Keep the request queue filled so that a request is offered every cycle."""

        async def feed():
            while True:
                while self.req_source.count() < depth:
                    request = next_request()
                    if request is None:
                        return
                    self.lookup(*request)
                await RisingEdge(self.dut.clk)

        self.traffic_task = cocotb.start_soon(feed())

    def stop_traffic(self):
        if self.traffic_task is not None:
            self.traffic_task.cancel()
            self.traffic_task = None

    async def quiet(self, bound=30000):
        """Wait until every request and command has been answered and checked."""
        await self.wait_until(
            lambda: self.traffic_task is None or self.traffic_task.done(), bound, "end of traffic"
        )
        await self.wait_until(
            lambda: self.req_source.idle() and self.cmd_source.idle() and self.idle(),
            bound,
            "quiet state",
        )

    def watch_routes(self):
        """Follow every bank write and check the managed route tables after each one."""
        if self.routes is None:
            self.routes = RouteMonitor(self)
            self.acl_monitor = AclMonitor(self.routes)
        return self.routes

    async def finish(self, path="coverage.xml"):
        self.stop_traffic()
        await self.quiet()
        await self.cycles(4)
        if self.routes is not None:
            self.routes.flush()
        if self.acl_monitor is not None:
            self.acl_monitor.check_model()
            self.acl_monitor.summary()
            self.routes.checks.summary(self.log)
        self.summary()
        coverage.export(self.log, path)
        self.raise_errors()

    def commit_write_cycle(self, record):
        """Cycle of the bank write that the completion's commit number names, with a request every cycle."""
        index = self.index_of(Completion.from_int(record.raw).commit_seq)
        if not 0 < index < self.req_count or self.lookups[index - 1].cycle != self.lookups[index].cycle - 1:
            return None
        return self.lookups[index].cycle + SEARCH_STAGE - 1

    def request_gaps(self, first_index=0):
        """Cycles without a request between the first and the last accepted one."""
        cycles = [record.cycle for record in self.lookups[first_index:]]
        return sum(later - earlier - 1 for earlier, later in zip(cycles, cycles[1:]))

    def summary(self):
        hits = [0] * 4
        for record in self.lookups:
            for winner in record.answer.winners if record.answer else []:
                hits[winner.table] += 1
        statuses = {}
        for _, _, completion in self.model.history:
            name = Status(completion.status).name
            statuses[name] = statuses.get(name, 0) + 1
        self.log.info(
            "%d lookups since reset, hits by table %s, completions %s, %d counter commands checked",
            self.req_count,
            dict(zip([t.name for t in Table], hits)),
            statuses,
            self.counter_checked,
        )


@dataclass
class TableWindow:
    """What one command may do to one managed route table."""

    keys: set
    positions: dict
    expected_gain: object = None
    expected_loss: object = None
    gained: set = field(default_factory=set)
    lost: set = field(default_factory=set)
    commit_cycle: int = None


@dataclass
class MoveWindow:
    """A BANK_MOVE being followed: its possible splices and the slide writes seen so far."""

    record: object
    command: object
    source: object
    choices: list
    pools: dict
    lapses: dict
    choice: Splice = None
    neighbour: int = None
    expected: list = field(default_factory=list)
    step: int = 0
    broken: bool = False


class RouteMonitor:
    """Shadow copy of the banks, rebuilt from the writer's bank-write bus.

    Every write is checked against the managed route tables: a route never
    lies after a route that covers it, at most one route is valid twice, and
    the set of routes is the one before the running command until its commit
    and the one after it from then on. Each write is taken against the bank
    map of the commands that finished before it, which the monitor follows
    from their completions. A BANK_MOVE switches the map at its first slide
    write, or at its completion when nothing slides, and every slide must be
    the copy of the next entry in slide order followed by the invalidate of
    its source. The occupied positions of the managed ACL tables are followed
    too, so that the pool of every managed table is known when a bank joins.
    """

    def __init__(self, env):
        self.env = env
        self.config = env.config
        self.bus = env.dut.writer_bank_write
        cfg = self.config
        self.row_bits = cfg.row_index_bits
        self.bank_bits = max(1, (cfg.num_banks - 1).bit_length())
        self.listeners = []
        self.checks = RouteChecks(self)
        self.reset()

    def reset(self):
        cfg = self.config
        self.map = [None] * cfg.num_banks  # (table, rank) of assigned banks
        self.managed = [False] * 4
        self.rows = {}
        self.positions = {table: {} for table in Table}
        self.counts = {table: {} for table in Table}
        self.pool = {table: None for table in Table}
        self.pool_exact = {table: False for table in Table}
        self.move = None
        self.free_at_open = {}
        self.frozen = set()
        self.pending = deque()
        self.commands = []
        self.completions = 0
        self.window = -1
        self.windows = {}
        self.current = None
        self.closed = -1
        for listener in self.listeners:
            listener.reset()
        self.checks.reset()

    # INPUTS

    def accepted(self, record):
        self.commands.append(record)

    def completed(self, record):
        self.completions += 1

    def sample(self, cycle):
        width = 1 + self.bank_bits + self.row_bits + 2 + MAX_GROUP + 2 * MAX_GROUP * ROW_BITS + 1
        value = self.env.level(self.bus)
        if value is None:
            # Data fields may be unknown while no write is offered
            text = str(self.bus.value)
            if text[0] == "1":
                self.env.error("writer_bank_write has X or Z bits while enabled")
            elif text[0] != "0":
                self.env.error("writer_bank_write.en is not 0 or 1")
        elif value >> (width - 1) & 1:
            self.pending.append((cycle, value))
        self.process()

    def _decode_write(self, value):
        y = [(value >> (1 + ROW_BITS * j)) & ones(ROW_BITS) for j in range(MAX_GROUP)]
        base = 1 + MAX_GROUP * ROW_BITS
        x = [(value >> (base + ROW_BITS * j)) & ones(ROW_BITS) for j in range(MAX_GROUP)]
        base += MAX_GROUP * ROW_BITS
        valid = [(value >> (base + j)) & 1 for j in range(MAX_GROUP)]
        base += MAX_GROUP
        width_log2 = (value >> base) & 3
        base += 2
        row = (value >> base) & ones(self.row_bits)
        bank = (value >> (base + self.row_bits)) & ones(self.bank_bits)
        return bank, row, width_log2, valid, x, y

    # ORDERING

    def process(self):
        while True:
            following = self.window + 1
            if self.pending and (following >= len(self.commands)
                                 or self.pending[0][0] <= self.commands[following].accept_cycle):
                cycle, value = self.pending.popleft()
                self._write(cycle, value)
            elif following < len(self.commands) and self.completions >= following:
                self._close(self.window)
                self._open(following)
            else:
                return

    def flush(self):
        """Close the last command once its completion has been seen."""
        self.process()
        if self.window >= 0 and self.completions > self.window and self.closed < self.window:
            self._close(self.window)

    # BANK MAP

    def _apply_completion(self, record):
        seen = Completion.from_int(record.raw)
        command = Command(record.beats)
        if seen.opcode == Opcode.BANK_MOVE and self.move is not None:
            self._finish_move(seen)
            return
        if seen.status != Status.OK:
            return
        if seen.opcode == Opcode.TABLE_MODE:
            self.managed[command.table] = command.managed

    def _switch(self, command, rank):
        """The bank map after a BANK_MOVE that took this rank."""
        bank = command.bank
        old = self.map[bank]
        touched = set()
        if old is not None:
            table, old_rank = old
            touched.add(table)
            for other, entry in enumerate(self.map):
                if entry is not None and entry[0] == table and entry[1] > old_rank:
                    self.map[other] = (table, entry[1] - 1)
            self.map[bank] = None
        if command.destination != DEST_NONE:
            table = Table(command.destination)
            touched.add(table)
            owned = [entry for entry in self.map if entry is not None and entry[0] == table]
            rank = min(rank, len(owned))
            for other, entry in enumerate(self.map):
                if entry is not None and entry[0] == table and entry[1] >= rank:
                    self.map[other] = (table, entry[1] + 1)
            self.map[bank] = (table, rank)
        for table in touched:
            self._rebuild(table)

    def table_entries(self, table):
        return self.config.entries_per_bank(table) * sum(
            1 for entry in self.map if entry is not None and entry[0] == table)

    def _position(self, bank, row):
        table, rank = self.map[bank]
        return rank * self.config.entries_per_bank(table) + row // ROWS_PER_ENTRY[table]

    def slot_of(self, table, position):
        per_bank = self.config.entries_per_bank(table)
        rank, index = divmod(position, per_bank)
        for bank, entry in enumerate(self.map):
            if entry == (table, rank):
                return bank, index * ROWS_PER_ENTRY[table]
        return None

    def _rebuild(self, table):
        self.positions[table] = {}
        self.counts[table] = {}
        if not self.managed[table]:
            return
        for bank, entry in enumerate(self.map):
            if entry is None or entry[0] != table:
                continue
            for row in range(0, self.config.bank_rows, ROWS_PER_ENTRY[table]):
                key = self._entry_at(table, bank, row)
                if key is not None:
                    position = self._position(bank, row)
                    self.positions[table][position] = key
                    self.counts[table][key] = self.counts[table].get(key, 0) + 1

    def _entry_at(self, table, bank, row):
        """The route of a route table's entry, or the rows of an ACL entry, None when invalid."""
        if table in ROUTE_TABLES:
            return self._route_at(table, bank, row)
        rows = tuple(self.rows.get((bank, row + offset), (0, 0, 0)) for offset in range(ROWS_PER_ENTRY[table]))
        return rows if rows[0][0] else None

    def _route_at(self, table, bank, row):
        width = ROWS_PER_ENTRY[table]
        value = mask = 0
        for offset in range(width):
            valid, x, y = self.rows.get((bank, row + offset), (0, 0, 0))
            if offset == 0 and not valid:
                return None
            value = (value << ROW_BITS) | x
            mask = (mask << ROW_BITS) | x | y
        key = decode_route(table, value, mask)
        if key is None or value & ~mask:
            self.env.error(f"{table.name} bank {bank} row {row} holds a valid entry that is no route")
            return None
        return key

    # WRITES

    def _write(self, cycle, value):
        bank, row, width_log2, valid, x, y = self._decode_write(value)
        if bank >= self.config.num_banks:
            self.env.error(f"bank write to bank {bank}, outside the array")
            return
        if self.move is not None:
            self._slide(cycle, bank, row, width_log2, valid, x, y)
        for offset in range(1 << width_log2):
            self.rows[(bank, row + offset)] = (valid[offset], x[offset], y[offset])
        entry = self.map[bank]
        if entry is None or not self.managed[entry[0]]:
            return
        table = entry[0]
        if 1 << width_log2 != ROWS_PER_ENTRY[table] or row % ROWS_PER_ENTRY[table]:
            self.env.error(f"{table.name} write to bank {bank} row {row} of {1 << width_log2} rows")
            return
        position = self._position(bank, row)
        if table in ACL_TABLES:
            self.positions[table].pop(position, None)
            rows = self._entry_at(table, bank, row)
            if rows is not None:
                self.checks.wrote(table, position, rows, rows in self.positions[table].values())
                self.positions[table][position] = rows
            for listener in self.listeners:
                listener.acl_write(table, position, cycle)
            return
        old = self.positions[table].pop(position, None)
        if old is not None:
            self._count(table, old, -1)
        key = self._route_at(table, bank, row)
        if key is None:
            self._after_write(table, cycle)
            return
        self.checks.wrote(table, position, key, self.counts[table].get(key, 0) > 0)
        self.positions[table][position] = key
        self._count(table, key, +1)
        self._check_order(table, position, key, cycle)
        self._after_write(table, cycle)

    def _count(self, table, key, step):
        counts = self.counts[table]
        before = counts.get(key, 0)
        after = before + step
        if after:
            counts[key] = after
        else:
            counts.pop(key, None)
        window = self.current.get(table) if self.current else None
        if window is None:
            return
        if before == 0 and after == 1:
            if key in window.keys:
                window.lost.discard(key)
            else:
                window.gained.add(key)
        elif before == 1 and after == 0:
            if key in window.keys:
                window.lost.add(key)
            else:
                window.gained.discard(key)

    def _check_order(self, table, position, key, cycle):
        bits = 32 if table == Table.R4 else 128
        for other_position, other in self.positions[table].items():
            if other.vrf != key.vrf or other == key:
                continue
            if key.covers(other, bits) and other_position > position:
                self.env.error(f"{table.name}: {key.describe(table)} written at position {position} precedes "
                               f"{other.describe(table)} at {other_position}, which it covers")
            elif other.covers(key, bits) and other_position < position:
                self.env.error(f"{table.name}: {key.describe(table)} written at position {position} follows "
                               f"{other.describe(table)} at {other_position}, which covers it")

    def _after_write(self, table, cycle):
        counts = self.counts[table]
        doubled = [key for key, count in counts.items() if count > 1]
        if len(doubled) > 1 or any(counts[key] > 2 for key in doubled):
            self.env.error(f"{table.name}: routes valid more than once after a write in cycle {cycle}: "
                           + ", ".join(key.describe(table) for key in doubled))
        window = self.current.get(table) if self.current else None
        if window is None:
            return
        before = not window.gained and not window.lost
        after = window.gained == window.expected_gain and window.lost == window.expected_loss
        if after and window.commit_cycle is None and not before:
            window.commit_cycle = cycle
        elif before and window.commit_cycle is not None:
            self.env.error(f"{table.name}: the routes went back to the state before the commit in cycle {cycle}")
        elif not before and not after:
            gained = ", ".join(key.describe(table) for key in window.gained)
            lost = ", ".join(key.describe(table) for key in window.lost)
            self.env.error(f"{table.name}: write in cycle {cycle} leaves routes gained [{gained}] and lost [{lost}] "
                           f"against the command's before and after states")

    # COMMAND WINDOWS

    def _open(self, index):
        self.window = index
        record = self.commands[index]
        command = Command(record.beats)
        self.move = None
        self.free_at_open = {table: self.table_entries(table) - len(self.positions[table]) for table in ACL_TABLES}
        if command.opcode == Opcode.BANK_MOVE:
            self._open_move(record, command)
        self.checks.open(index, record, command)
        self.current = {}
        for table in ROUTE_TABLES:
            if not self.managed[table]:
                continue
            window = TableWindow(keys=set(self.counts[table]), positions=dict(self.positions[table]),
                                 expected_gain=set(), expected_loss=set())
            if command.opcode in (Opcode.ROUTE_INSERT, Opcode.ROUTE_DELETE) and command.table == table:
                well_formed = len(command.beats) == 2 and not TcamModel._prefix_reasons(command)
                key = TcamModel.route_key_of(command) if well_formed else None
                if key is not None and command.opcode == Opcode.ROUTE_INSERT and key not in window.keys:
                    window.expected_gain = {key}
                if key is not None and command.opcode == Opcode.ROUTE_DELETE and key in window.keys:
                    window.expected_loss = {key}
                if key is not None:
                    record.route_case = self._case(table, command.opcode, key, window)
            self.current[table] = window
        for listener in self.listeners:
            listener.opened(record)

    def _case(self, table, opcode, key, window):
        """How an update meets the pool, from the placement before it."""
        bits = 32 if table == Table.R4 else 128
        first, end = self.pool[table] or (0, self.table_entries(table))
        placed = {other: position for position, other in window.positions.items()}
        if opcode == Opcode.ROUTE_DELETE:
            if key not in placed:
                return None
            return "delete_above" if placed[key] < first else "delete_below"
        if key in placed:
            return "rewrite"
        if any(other.covers(key, bits) and position < first for other, position in placed.items()):
            return "case_one"
        if any(key.covers(other, bits) and position >= end for other, position in placed.items()):
            return "case_two"
        return "unforced"

    def _close(self, index):
        if index < 0 or index <= self.closed:
            return
        self.closed = index
        record = self.commands[index]
        free_before = self.free_at_open
        self._apply_completion(record)
        seen = Completion.from_int(record.raw)
        command = Command(record.beats)
        for table in ACL_TABLES:
            if self.managed[table]:
                self._acl_pool(table, command, seen, free_before[table])
        for listener in self.listeners:
            listener.closed(record)
        self.checks.close_acl(record, seen, command)
        for table, window in (self.current or {}).items():
            if not self.managed[table]:
                continue
            mine = command.table == table and command.opcode in (Opcode.ROUTE_INSERT, Opcode.ROUTE_DELETE)
            froze = mine and seen.status == Status.SHADOW_ERROR and seen.detail >> 16 & 1
            if froze:
                self.frozen.add(table)
            counts = self.counts[table]
            doubled = [key for key, count in counts.items() if count > 1]
            if doubled and not (table in self.frozen and self._adjacent_copies(table, doubled)):
                self.env.error(f"{table.name}: after command tag 0x{seen.tag:04x} routes are valid twice: "
                               + ", ".join(key.describe(table) for key in doubled))
            changed = not (not window.gained and not window.lost)
            # A delete has committed before the move that froze its table, an insert never commits
            committed = seen.status == Status.OK or (froze and command.opcode == Opcode.ROUTE_DELETE)
            updated = mine and committed and (window.expected_gain or window.expected_loss)
            if updated and window.commit_cycle is None:
                self.env.error(f"{table.name}: command tag 0x{seen.tag:04x} completed OK without its commit write")
            if not updated and changed:
                self.env.error(f"{table.name}: command tag 0x{seen.tag:04x} ({seen.describe()}) changed the routes")
            if not updated and mine and not froze and self.positions[table] != window.positions:
                self.env.error(f"{table.name}: command tag 0x{seen.tag:04x} ({seen.describe()}) moved routes")
            hop_failed = seen.opcode == Opcode.ROUTE_DELETE and seen.status == Status.OK and seen.detail
            if mine and (seen.status == Status.SHADOW_ERROR or hop_failed):
                self._check_error_slot(table, seen)
            if mine:
                record.commit_write = window.commit_cycle
                self._check_pool(table, record, seen)
                self.checks.close(table, record, seen, command, froze)

    # POOLS

    def pool_candidates(self, table):
        """Every (pool_first, pool_end) the writes so far allow for a managed table."""
        entries = self.table_entries(table)
        free = sorted(set(range(entries)) - set(self.positions[table]))
        if free:
            return [(free[0], free[-1] + 1)]
        if self.pool[table] is None:
            return [(position, position) for position in range(entries + 1)]
        first, end = self.pool[table]
        if self.pool_exact[table] and first == end:
            return [(first, first)]
        # A full table hides the pool: it closed at one of the last pool's ends
        return [(first, first), (end, end)]

    def _track_pool(self, table, seen):
        entries = self.table_entries(table)
        free = sorted(set(range(entries)) - set(self.positions[table]))
        if not free:
            return
        if free[-1] - free[0] + 1 != len(free):
            self.env.error(f"{table.name}: after command tag 0x{seen.tag:04x} the free positions are not one run "
                           f"({len(free)} free from {free[0]} to {free[-1]})")
            return
        self.pool[table] = (free[0], free[-1] + 1)
        self.pool_exact[table] = True

    def _acl_pool(self, table, command, seen, free_before):
        """An insert into the last free entry of an ACL table closes the pool on its class's side."""
        free_after = self.table_entries(table) - len(self.positions[table])
        if free_after or free_before != 1 or self.pool[table] is None:
            self._track_pool(table, seen)
            return
        first, end = self.pool[table]
        if command.opcode == Opcode.ACL_INSERT and command.table == table and seen.status == Status.OK:
            upper = command.rule_class < NUM_CLASSES // 2
            self.pool[table] = (end, end) if upper else (first, first)
            self.pool_exact[table] = True

    def _lapses(self):
        """Distance-bound lapses of every managed route table whose pool is known."""
        found = {}
        for table in ROUTE_TABLES:
            candidates = self.pool_candidates(table) if self.managed[table] else []
            if len(candidates) != 1 or not self.positions[table]:
                continue
            first, end = candidates[0]
            position = {key: pos for pos, key in self.positions[table].items()}
            found[table] = ChainForest(table, position).distance_lapses(position, first, end)[0]
        return found

    # BANK MOVES

    def _open_move(self, record, command):
        cfg = self.config
        placement = Placement()
        for table in Table:
            if not self.managed[table]:
                continue
            placement.pools[table] = self.pool_candidates(table)
            for bank, entry in enumerate(self.map):
                if entry is not None and entry[0] == table:
                    placement.valid[bank] = sum(
                        1 for row in range(cfg.bank_rows) if self.rows.get((bank, row), (0, 0, 0))[0])
        record.placement = placement
        if len(record.beats) != 1 or command.bank >= cfg.num_banks or command.destination > DEST_NONE:
            return
        source = self.map[command.bank][0] if self.map[command.bank] is not None else None
        self.move = MoveWindow(record=record, command=command, source=source,
                               choices=self._choices(command, placement), pools=dict(placement.pools),
                               lapses=self._lapses())

    def _choices(self, command, placement):
        destination = command.destination
        if destination == DEST_NONE:
            return [Splice(rank=0)]
        table = Table(destination)
        owned = [bank for bank, entry in enumerate(self.map)
                 if entry is not None and entry[0] == table and bank != command.bank]
        if not self.managed[table]:
            return [Splice(rank=min(command.rank, len(owned)))]
        per_bank = self.config.entries_per_bank(table)
        pools = placement.pools[table]
        if self.map[command.bank] is not None and self.map[command.bank][0] == table:
            pools = [(first, end - per_bank) for first, end in pools]
        choices = []
        for first, end in pools:
            choice = splice(per_bank, first, end, command.rank)
            if choice not in choices:
                choices.append(choice)
        return choices

    def _bank_at(self, table, rank):
        for bank, entry in enumerate(self.map):
            if entry == (table, rank):
                return bank
        return None

    def _take_choice(self, move, choice):
        """Switch the map and list the slide writes the choice implies."""
        command = move.command
        move.choice = choice
        self._switch(command, choice.rank)
        if not choice.count:
            return
        table = Table(command.destination)
        width = ROWS_PER_ENTRY[table]
        move.neighbour = self._bank_at(table, choice.rank + 1 if choice.direction == UP else choice.rank - 1)
        for index in choice.indices(self.config.entries_per_bank(table)):
            move.expected.append(("copy", index * width))
            move.expected.append(("retire", index * width))

    def _slide(self, cycle, bank, row, width_log2, valid, x, y):
        """Check one bank write of a BANK_MOVE against the slide order."""
        move = self.move
        command = move.command
        if move.broken:
            return
        same = all(self.rows.get((bank, row + offset), (0, 0, 0)) == (valid[offset], x[offset], y[offset])
                   for offset in range(1 << width_log2))
        if move.choice is None:
            table = Table(command.destination) if command.destination < DEST_NONE else None
            per_bank = self.config.entries_per_bank(table) if table is not None else 0
            index = row // ROWS_PER_ENTRY[table] if table is not None else -1
            first = [choice for choice in move.choices if choice.count and bank == command.bank
                     and index == (0 if choice.direction == UP else per_bank - 1)]
            if not first:
                if not same:
                    move.broken = True
                    self.env.error(f"BANK_MOVE tag 0x{command.tag:04x}: bank {bank} row {row} written in cycle {cycle}, "
                                   f"which is no first slide of {move.choices}")
                return
            self._take_choice(move, first[0])
        table = Table(command.destination)
        width = ROWS_PER_ENTRY[table]
        if move.step >= len(move.expected):
            if not same:
                move.broken = True
                self.env.error(f"BANK_MOVE tag 0x{command.tag:04x}: bank {bank} row {row} written in cycle {cycle} "
                               f"after its {move.choice.count} slides")
            return
        kind, slide_row = move.expected[move.step]
        if kind == "copy":
            source = [self.rows.get((move.neighbour, slide_row + offset), (0, 0, 0)) for offset in range(width)]
            written = [(valid[offset], x[offset], y[offset]) for offset in range(width)]
            good = (bank, row, 1 << width_log2) == (command.bank, slide_row, width) and written == source
            what = f"copy of bank {move.neighbour} row {slide_row} to bank {command.bank}"
        else:
            good = (bank, row) == (move.neighbour, slide_row) and not any(valid[:width])
            what = f"invalidate of bank {move.neighbour} row {slide_row}"
        if not good:
            if same:
                return
            move.broken = True
            self.env.error(f"BANK_MOVE tag 0x{command.tag:04x}: write {move.step} in cycle {cycle} to bank {bank} "
                           f"row {row} (valid {valid}), expected the {what}")
            return
        move.step += 1

    def _finish_move(self, seen):
        move = self.move
        command = move.command
        froze = seen.status == Status.SHADOW_ERROR and seen.detail >> 16 & 1
        if seen.status != Status.OK and not froze:
            if move.choice is not None:
                self.env.error(f"BANK_MOVE tag 0x{seen.tag:04x} wrote slides but completed {seen.describe()}")
            return
        if move.choice is None:
            fits = [choice for choice in move.choices
                    if (choice.count == seen.moves if not froze else choice.count > seen.moves)]
            if not fits:
                self.env.error(f"BANK_MOVE tag 0x{seen.tag:04x} completed {seen.describe()}; the placement "
                               f"allows {move.choices}")
                fits = move.choices
            self._take_choice(move, fits[0])
        if move.choice is not None and not froze and move.choice.count != seen.moves:
            same = [c for c in move.choices if c.direction == move.choice.direction and c.rank == move.choice.rank
                    and c.count == seen.moves]
            if same:
                move.choice = same[0]
                move.expected = move.expected[:2 * same[0].count]
        slides = move.step // 2
        if not froze and (move.step != len(move.expected) or seen.moves != move.choice.count):
            self.env.error(f"BANK_MOVE tag 0x{seen.tag:04x}: {slides} slides written, {seen.moves} reported, "
                           f"{move.choice.count} expected ({move.choice})")
        if froze and (move.step != 2 * seen.moves):
            self.env.error(f"BANK_MOVE tag 0x{seen.tag:04x}: {move.step} slide writes before the failure, "
                           f"{seen.moves} moves reported")
        self._move_pools(move, seen)

    def _move_pools(self, move, seen):
        """The pools after the switch: pool_end moves by one bank, pool_first stays."""
        command = move.command
        old = move.source
        steps = {}
        if old is not None and self.managed[old]:
            steps[old] = -1
        if command.destination < DEST_NONE and self.managed[command.destination]:
            table = Table(command.destination)
            steps[table] = steps.get(table, 0) + 1
        for table, step in steps.items():
            per_bank = self.config.entries_per_bank(table)
            before = move.pools.get(table, [])
            expected = [(first, end + step * per_bank) for first, end in before]
            seen_pools = self.pool_candidates(table)
            if len(seen_pools) == 1 and seen_pools[0] not in expected:
                self.env.error(f"{table.name}: pool {seen_pools[0]} after BANK_MOVE tag 0x{seen.tag:04x}, "
                               f"expected one of {expected}")
            if len(seen_pools) == 1:
                self.pool[table] = seen_pools[0]
                self.pool_exact[table] = True
            elif len(expected) == 1:
                self.pool[table] = expected[0]
                self.pool_exact[table] = True
        after = self._lapses()
        for table, count in after.items():
            if count > move.lapses.get(table, count):
                self.env.error(f"{table.name}: BANK_MOVE tag 0x{seen.tag:04x} raised the distance-bound lapses "
                               f"from {move.lapses[table]} to {count}")

    def _adjacent_copies(self, table, doubled):
        """One route held twice with no other route between its copies, as a frozen table may hold."""
        if len(doubled) != 1:
            return False
        places = sorted(position for position, key in self.positions[table].items() if key == doubled[0])
        return len(places) == 2 and not any(places[0] < position < places[1] for position in self.positions[table])

    def _check_error_slot(self, table, seen):
        bank, row = seen.detail >> 8 & 0xFF, seen.detail & 0xFF
        entry = self.map[bank] if bank < self.config.num_banks else None
        if entry is None or entry[0] != table or self._position(bank, row) not in self.positions[table]:
            self.env.error(f"{table.name}: {seen.describe()} names bank {bank} row {row}, which holds no route "
                           "of the table")

    def _check_pool(self, table, record, seen):
        """The free positions form one run; count the distance-bound lapses for the report."""
        entries = self.table_entries(table)
        taken = self.positions[table]
        free = sorted(set(range(entries)) - set(taken))
        if free and free[-1] - free[0] + 1 != len(free):
            self.env.error(f"{table.name}: after command tag 0x{seen.tag:04x} the free positions are not one run "
                           f"({len(free)} free from {free[0]} to {free[-1]})")
            return
        if free:
            bounds = [(free[0], free[-1] + 1)]
            self.pool[table] = bounds[0]
            self.pool_exact[table] = True
        elif self.pool[table] is not None:
            # A full table hides the pool: it closed at one of the last pool's ends
            first, end = self.pool[table]
            bounds = [(first, first), (end, end)]
        else:
            bounds = [(0, 0), (entries, entries)]
        if seen.status != Status.OK or seen.opcode not in (Opcode.ROUTE_INSERT, Opcode.ROUTE_DELETE):
            return
        position = {key: pos for pos, key in taken.items()}
        forest = ChainForest(table, position)
        lapses = min(forest.distance_lapses(position, first, end) for first, end in bounds)
        record.lapses = lapses
