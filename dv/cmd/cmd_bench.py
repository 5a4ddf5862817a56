import random
from collections import Counter, deque
from dataclasses import dataclass, field

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import RisingEdge
from cocotbext.axi import AxiStreamBus, AxiStreamFrame, AxiStreamSink, AxiStreamSource

import cmd_model as cm
from bankmap.bankmap_model import (DEST_NONE, BankMapModel, num_banks_from_map_width,
                                   pack_map)

CLOCK_NS = 2.5
CYCLE_LIMIT = 400_000
CPL_DEPTH = 2
SEQ_MASK = (1 << 32) - 1
SEQ_HALF = 1 << 31
ENGINE_MAX_OPEN = 2  # engine operations awaiting a writer response
ENGINES = ("plo", "cao")  # the ACL engine and the route engine


def seq_within(low, seq, high):
    # low <= seq <= high along the sequence, across the wrap at 2^32
    return (seq - low) & SEQ_MASK <= (high - low) & SEQ_MASK


def seq_not_before(seq, last):
    # The wrapping difference is under 2^31 when seq comes at or after last.
    return (seq - last) & SEQ_MASK < SEQ_HALF


def random_pause(rng, rate):
    while True:
        yield int(rng.random() < rate)


def engine_of(table):
    return "cao" if table in cm.ROUTE_TABLES else "plo"


class EnginePort:
    # The unit's signals toward one engine

    def __init__(self, dut, name):
        def signal(pattern):
            return getattr(dut, pattern.format(name))

        self.name = name
        self.tables = cm.ROUTE_TABLES if name == "cao" else cm.ACL_TABLES
        self.req_valid = signal("cmd_{}_req_valid")
        self.req_ready = signal("{}_cmd_req_ready")
        self.req = signal("cmd_{}_req")
        self.done = signal("{}_cmd_done")
        self.result = signal("{}_cmd_result")
        self.stamped = signal("{}_cmd_result_stamped")
        self.op_valid = signal("{}_cmd_op_valid")
        self.op_ready = signal("cmd_{}_op_ready")
        self.op = signal("{}_cmd_op")
        self.resp_valid = signal("cmd_{}_resp_valid")
        self.resp = signal("cmd_{}_resp")
        self.renumber_valid = signal("cmd_{}_renumber_valid")
        self.renumber = signal("cmd_{}_renumber")
        self.renumber_busy = signal("{}_cmd_renumber_busy")
        self.pool_first = signal("{}_cmd_pool_first")
        self.pool_end = signal("{}_cmd_pool_end")
        self.table_used = signal("{}_cmd_table_used")
        self.pos_w = len(self.pool_first) // 2

    def used_word(self, table_used):
        return sum(int(table_used[table]) << index for index, table in enumerate(self.tables))

    def pool_words(self, pool):
        first = end = 0
        for index, table in enumerate(self.tables):
            first |= pool[table][0] << (index * self.pos_w)
            end |= pool[table][1] << (index * self.pos_w)
        return first, end


@dataclass
class EngineScript:
    # What the engine responder does with one command: the slot operations
    # it sends through the unit, then the result. A stamped result carries
    # the stamp of operation commit_op, and hit_op names the operation whose
    # response gives the hit bit.
    ops: list = field(default_factory=list)
    status: int = cm.ST_OK
    detail: int = 0
    moves: int = 0
    hit: int = 0
    stamped: bool = None
    commit_op: int = None
    hit_op: int = None
    unstamped_seq: int = 0xDEADBEEF  # must be ignored
    used_after: dict = field(default_factory=dict)
    pipelined: bool = True
    done_delay: tuple = (1, 6)
    bookkeeping: tuple = (0, 8)  # route engine: cycles from its result to idle
    squash_op: int = None  # this MOVE fails at the writer, which squashes the rest

    def __post_init__(self):
        if self.stamped is None:
            self.stamped = bool(self.ops)
        if self.stamped:
            assert self.ops, "a stamped result needs a writer operation"
            if self.commit_op is None:
                self.commit_op = len(self.ops) - 1


class Command:

    def __init__(self, beats, expect, name):
        self.beats = beats
        self.expect = expect
        self.name = name
        self.accept_seq = None
        self.accept_cycle = None
        self.first_beat_cycle = None
        self.op = None
        self.resp = None
        self.move_stamp = None
        self.move_done_cycle = None
        self.shadow_error = False
        self.script = None
        self.engine_req = None
        self.engine_ops = []  # packed operations seen at the writer port
        self.engine_resps = []  # responses seen at the engine port
        self.faults = {}
        self.move_ops = []  # sequencer operations seen at the writer port
        self.move_answers = 0
        self.move_taken = False
        self.engine_moved = []
        self.squash_slot = None
        self.squash_moves = None
        self.squash_cleared = False
        self.renumber_cycle = None
        self.drop_cycle = None
        self.drop_busy_end = None  # last cycle of the engine's busy flag after the drop
        self.engine_result = None
        self.done_seq = None
        self.done_cycle = None
        self.idle_cycle = None  # route engine idle again
        self.cpl_cycle = None
        self.cpl = None

    def __repr__(self):
        return f"{self.name} (tag {self.expect.tag:#x})"


@dataclass
class WriterJob:
    command: Command
    engine: bool
    word: int
    due: int
    stamp: int
    packed_resp: int = None


class CmdBench:
    # The writer, the bank map and both engines are Python responders, and
    # every cycle is checked at the edge, on the values the design samples
    # there.

    def __init__(self, dut, seed, seq_start=0):
        self.dut = dut
        self.seq_start = seq_start  # search count after each reset
        self.rng = random.Random(seed)
        self.num_banks = num_banks_from_map_width(len(dut.bankmap_cmd_map))
        count_w = len(dut.writer_cmd_valid_count) // self.num_banks
        self.bank_rows = 1 << (count_w - 1)
        self.count_w = count_w
        self.layout = cm.PortLayout(self.num_banks, self.bank_rows)
        assert self.layout.op_width() == len(dut.cmd_writer_op), "slot_op_t layout differs"
        assert self.layout.resp_width() == len(dut.writer_cmd_resp), "slot_resp_t layout differs"
        self.ports = {name: EnginePort(dut, name) for name in ENGINES}
        for port in self.ports.values():
            assert cm.layout_width(cm.ENGINE_CMD_FIELDS) == len(port.req), \
                "engine_cmd_t layout differs"
            assert cm.layout_width(cm.ENGINE_RESULT_FIELDS) == len(port.result), \
                "engine_result_t layout differs"
        self.model = cm.CmdModel(self.num_banks, self.bank_rows)
        self.source = AxiStreamSource(AxiStreamBus.from_prefix(dut, "s_axis_cmd"), dut.clk,
                                      dut.rst_n, reset_active_level=False, byte_size=cm.BEAT_W)
        self.sink = AxiStreamSink(AxiStreamBus.from_prefix(dut, "m_axis_cpl"), dut.clk,
                                  dut.rst_n, reset_active_level=False, byte_size=cm.BEAT_W)
        self.source.log.setLevel("WARNING")
        self.sink.log.setLevel("WARNING")

        # Responder knobs
        self.lookup_rate = 0.6
        self.op_ready_rate = 0.7
        self.resp_delay = (1, 6)
        self.move_ready_rate = 0.7
        self.move_delay = (1, 4)
        self.hit_rate = 0.5
        self.init_cycles = 20
        self.engine_ready_rate = 0.6
        self.engine_issue_rate = 0.7

        self.cycle = 0
        self.tag = 0
        self.sent = []
        self.pops = 0
        self.sink_frames = 0
        self.renumber_pulses = []  # (mask of tables, command)
        self.drop_pulses = []  # (engine, table, command)
        self.renumber_busy = (1, 6)
        self.clear_counts()
        self.reset_state()

    def clear_counts(self):
        self.statuses = Counter()
        self.reasons = Counter()
        self.error_pulses = 0
        self.update_pulses = Counter()
        self.expected_updates = Counter()
        self.expected_errors = 0

    def reset_state(self):
        self.in_reset = True
        self.accepted = len(self.sent)
        self.popped = len(self.sent)
        self.epoch = len(self.sent)  # first command after the last reset
        self.beat_index = 0
        self.search_seq = self.seq_start
        self.init_at = None
        self.busy_due = False
        self.init_seen = False
        self.idle_seen = True
        self.last_taken = False
        self.last_commit = None
        self.map = BankMapModel(self.num_banks)
        self.valid_rows = [set() for _ in range(self.num_banks)]
        self.model = cm.CmdModel(self.num_banks, self.bank_rows)
        self.writer_jobs = deque()
        self.resp_driven = None
        self.move_stamp = 0
        self.done_at = None
        self.move_cmd = None
        self.move_req = None
        self.renumber_due = None
        self.busy_left = {name: 0 for name in ENGINES}
        self.squash = False
        self.squash_clear_seen = False
        self.pool = {table: (0, 0) for table in range(4)}
        self.table_used = {table: False for table in range(4)}
        self.engine = None
        self.engine_name = None
        self.cao_idle = True
        self.cao_idle_at = None
        self.engine_queue = []
        self.engine_driving = None
        self.engine_open = 0
        self.engine_done_at = None
        self.engine_done_driven = None

    # DRIVE
    def drive_state(self):
        dut = self.dut
        dut.writer_cmd_search_seq.value = self.search_seq
        dut.bankmap_cmd_map.value = pack_map(self.map.entries(), self.num_banks)
        counts = 0
        for bank, rows in enumerate(self.valid_rows):
            counts |= len(rows) << (bank * self.count_w)
        dut.writer_cmd_valid_count.value = counts
        for port in self.ports.values():
            port.table_used.value = port.used_word(self.table_used)
            first, end = port.pool_words(self.pool)
            port.pool_first.value = first
            port.pool_end.value = end
        dut.writer_cmd_squash.value = int(self.squash)

    def drive_idle(self):
        dut = self.dut
        dut.writer_cmd_init_done.value = 0
        dut.writer_cmd_op_ready.value = 0
        dut.writer_cmd_resp_valid.value = 0
        dut.writer_cmd_resp.value = 0
        dut.bankmap_cmd_move_ready.value = 0
        dut.bankmap_cmd_move_done.value = 0
        dut.bankmap_cmd_move_stamp.value = 0
        for port in self.ports.values():
            port.req_ready.value = 0
            port.done.value = 0
            port.result.value = 0
            port.stamped.value = 0
            port.op_valid.value = 0
            port.op.value = 0
            port.renumber_busy.value = 0
        dut.cao_cmd_idle.value = 1
        self.drive_state()

    async def start(self):
        cocotb.start_soon(Clock(self.dut.clk, CLOCK_NS, unit="ns").start())
        self.drive_idle()
        await self.reset()
        cocotb.start_soon(self.run())

    async def reset(self, cycles=4):
        self.dut.rst_n.value = 0
        self.in_reset = True
        self.source.clear()
        self.reset_state()
        self.drive_idle()
        for _ in range(cycles):
            await RisingEdge(self.dut.clk)
        self.dut.rst_n.value = 1
        self.init_at = self.cycle + cycles + self.init_cycles
        self.in_reset = False

    # STIMULUS
    def next_tag(self):
        self.tag = (self.tag + 1) & 0xFFFF
        return self.tag

    def send(self, beats, name, shadow_error=False, script=None, faults=None):
        # A write that meets a shadow error changes nothing.
        saved_rows = [set(rows) for rows in self.model.valid_rows]
        expect = self.model.execute(beats, faults)
        command = Command(beats, expect, name)
        command.shadow_error = shadow_error
        command.faults = faults or {}
        if faults:
            assert expect.kind == "move", f"{name}: faults planted in a {expect.kind} command"
        if shadow_error:
            assert expect.kind == "op"
            self.model.valid_rows = saved_rows
        if expect.kind == "engine":
            command.script = script if script is not None else self.random_script(expect)
            self.model.table_used.update(command.script.used_after)
            if command.script.squash_op is not None:
                self.model.frozen.add(expect.engine["table_id"])
        else:
            assert script is None, f"{name}: the model sends it to no engine"
        expect.frozen = self.model.frozen_mask()
        self.sent.append(command)
        self.source.send_nowait(AxiStreamFrame(tdata=list(beats)))
        return command

    def set_used(self, table, used):
        # The engine's table state changes only between commands here.
        assert self.popped == len(self.sent), "set_used while commands are open"
        self.table_used[table] = bool(used)
        self.model.table_used[table] = bool(used)
        self.drive_state()

    def set_pool(self, table, first, end):
        # Entries fill [0, first) and [end, N) of a managed table, so their
        # rows are valid, and the table holds entries when the pool is not
        # the whole table.
        assert self.popped == len(self.sent), "set_pool while commands are open"
        per_bank = self.model.entries_per_bank(table)
        width = cm.ROWS_PER_ENTRY[table]
        banks = self.model.bankmap.order[table]
        assert 0 <= first <= end <= len(banks) * per_bank, (first, end)
        for rank, bank in enumerate(banks):
            for index in range(per_bank):
                position = rank * per_bank + index
                span = range(index * width, (index + 1) * width)
                for rows in (self.valid_rows[bank], self.model.valid_rows[bank]):
                    if first <= position < end:
                        rows.difference_update(span)
                    else:
                        rows.update(span)
        self.pool[table] = (first, end)
        self.model.pool[table] = (first, end)
        self.set_used(table, (first, end) != (0, len(banks) * per_bank))

    def random_op(self):
        nb = self.num_banks
        width_log2 = self.rng.randrange(3)
        row = self.rng.randrange(self.bank_rows) & ~((1 << width_log2) - 1)
        dst = self.rng.randrange(nb) << self.layout.row_w | row
        slot_mask = (1 << self.layout.slot_w) - 1
        return {"op": self.rng.choice(cm.ENGINE_SOPS), "dst": dst,
                "src": self.rng.getrandbits(self.layout.slot_w) & slot_mask,
                "width_log2": width_log2, "valid": self.rng.getrandbits(cm.MAX_GROUP),
                "x": self.rng.getrandbits(cm.MAX_GROUP * cm.ROW_W),
                "y": self.rng.getrandbits(cm.MAX_GROUP * cm.ROW_W),
                "ad": self.rng.getrandbits(cm.AD_W), "owner": self.rng.getrandbits(13),
                "hit_clear": self.rng.getrandbits(1), "retire_moved": self.rng.getrandbits(1),
                "moved_to": self.rng.getrandbits(self.layout.slot_w)}

    def random_script(self, expect):
        # A plausible engine: inserts succeed only in a table with banks,
        # deletes and queries only in a table that holds rules.
        rng = self.rng
        opcode = expect.opcode
        table = expect.engine["table_id"]
        has_banks = self.model.bankmap.owns_banks(table)
        used = self.model.table_used[table]
        checks = [self.random_op() for _ in range(rng.randrange(3))]
        if opcode == cm.OP_ACL_INSERT:
            choices = [cm.ST_TABLE_FULL, cm.ST_SHADOW_ERROR, cm.ST_MALFORMED]
            choices += [cm.ST_OK] * 4 if has_banks else []
        elif opcode == cm.OP_ROUTE_INSERT:
            choices = [cm.ST_TABLE_FULL, cm.ST_SHADOW_ERROR] + ([cm.ST_OK] * 4 if has_banks else [])
        elif opcode in (cm.OP_ACL_DELETE, cm.OP_ROUTE_DELETE):
            choices = [cm.ST_KEY_MISSING, cm.ST_SHADOW_ERROR] + ([cm.ST_OK] * 3 if used else [])
        else:
            choices = [cm.ST_KEY_MISSING] + ([cm.ST_OK] * 3 if used else [])
        status = rng.choice(choices)
        if status == cm.ST_OK:
            ops = checks + [self.random_op() for _ in range(1 + rng.randrange(3))]
            script = EngineScript(ops=ops, status=status, moves=rng.randrange(33))
            if opcode == cm.OP_HIT_QUERY:
                script.moves = 0
                script.hit_op = len(ops) - 1
            elif opcode in (cm.OP_ACL_INSERT, cm.OP_ROUTE_INSERT):
                script.used_after = {table: True}
            else:
                script.used_after = {table: rng.random() < 0.7}
            return script
        detail = {cm.ST_MALFORMED: 14,
                  cm.ST_SHADOW_ERROR: rng.getrandbits(16)}.get(status, 0)
        stamped = bool(checks) and rng.random() < 0.3
        return EngineScript(ops=checks, status=status, detail=detail, stamped=stamped,
                            pipelined=rng.random() < 0.5)

    # PER-CYCLE CHECKS AND RESPONDERS
    async def run(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            self.cycle += 1
            assert self.cycle < CYCLE_LIMIT, "cycle limit reached"
            if self.in_reset:
                continue
            self.sample()
            self.respond()

    def sample(self):
        dut = self.dut
        init = int(dut.writer_cmd_init_done.value)
        tvalid = int(dut.s_axis_cmd_tvalid.value)
        tready = int(dut.s_axis_cmd_tready.value)
        tlast = int(dut.s_axis_cmd_tlast.value)
        busy = int(dut.cmd_csr_busy.value)

        self.check_modes(int(dut.cmd_csr_table_managed.value))
        self.check_frozen(int(dut.cmd_csr_table_frozen.value))
        if self.busy_due:
            assert busy, "busy low after a last beat was accepted"
        self.busy_due = False

        # Acceptance rules of the command stream: a registered ready, high
        # while idle after initialization with room in the completion queue
        # and the route engine idle, and low in the cycle after a last beat
        # is taken
        allowed = (self.init_seen and self.idle_seen and not busy and not self.last_taken
                   and self.accepted - self.popped < CPL_DEPTH)
        assert tready == allowed, (
            f"cycle {self.cycle}: ready {tready}, busy {busy}, "
            f"queued {self.accepted - self.popped}, init {self.init_seen}, "
            f"route engine idle {self.idle_seen}")
        self.init_seen = bool(init)
        self.idle_seen = bool(int(dut.cao_cmd_idle.value))
        self.last_taken = bool(tvalid and tready and tlast)

        if tvalid and tready:
            command = self.sent[self.accepted]
            if self.beat_index == 0:
                command.first_beat_cycle = self.cycle
            self.beat_index += 1
            if tlast:
                assert self.beat_index == len(command.beats)
                command.accept_seq = self.search_seq
                command.accept_cycle = self.cycle
                self.accepted += 1
                self.beat_index = 0
                self.busy_due = True

        # Register unit events
        if int(dut.cmd_csr_error.value):
            self.error_pulses += 1
        update = int(dut.cmd_csr_update.value)
        for table in range(4):
            if update >> table & 1:
                self.update_pulses[table] += 1

        # Writer and engine ports
        self.check_engine_ports()
        if int(dut.cmd_writer_op_valid.value) and int(dut.writer_cmd_op_ready.value):
            self.take_op(int(dut.cmd_writer_op.value))
        for name, port in self.ports.items():
            if int(port.req_valid.value) and int(port.req_ready.value):
                self.take_engine_request(name, int(port.req.value))
            if int(port.done.value):
                self.take_engine_done(name)

        # Bank map port and renumber requests, in the cycle after the switch
        self.check_renumber()
        if int(dut.cmd_bankmap_move_valid.value) and int(dut.bankmap_cmd_move_ready.value):
            self.take_move(int(dut.cmd_bankmap_move_bank.value),
                           int(dut.cmd_bankmap_move_dest.value),
                           int(dut.cmd_bankmap_move_rank.value))
        if int(dut.bankmap_cmd_move_done.value):
            self.move_cmd.move_done_cycle = self.cycle
            self.renumber_due = self.move_cmd

        # The squash ends with its command, with nothing left in the writer.
        if int(dut.cmd_writer_squash_clear.value):
            assert self.squash, f"cycle {self.cycle}: squash clear without a squash"
            assert not self.writer_jobs and self.resp_driven is None, (
                f"cycle {self.cycle}: squash cleared with operations in the writer")
            self.squash_clear_seen = True
            self.current().squash_cleared = True

        # Completions
        if int(dut.m_axis_cpl_tvalid.value) and int(dut.m_axis_cpl_tready.value):
            self.check_completion(cm.unpack_completion(int(dut.m_axis_cpl_tdata.value)))
            self.popped += 1
            self.pops += 1

    def check_renumber(self):
        # Each engine's request matches the move's plan, once, while nothing
        # else runs, and it raises the engine's busy flag for a few cycles.
        # The engine's bounds change at the request's edge.
        command = self.renumber_due
        self.renumber_due = None
        tables = 0
        for name, port in self.ports.items():
            valid = int(port.renumber_valid.value)
            word = int(port.renumber.value)
            if valid and word >> 4:
                self.take_drop(name, port, word)
                continue
            if command is None:
                assert not valid, f"cycle {self.cycle}: renumber request to {name} unasked"
                continue
            want = command.expect.plan.renumber.get(name)
            assert valid == (want is not None), (
                f"{command}: renumber request to {name} {valid}, expected {want}")
            if not valid:
                continue
            en, grow = word >> 2 & 3, word & 3
            assert (en, grow) == want, f"{command}: renumber {name} {(en, grow)} expected {want}"
            assert self.busy_left[name] == 0 and self.engine is None
            self.busy_left[name] = self.rng.randint(*self.renumber_busy)
            for index, table in enumerate(port.tables):
                if en >> index & 1:
                    tables |= 1 << table
                    self.pool[table] = cm.renumbered_pool(
                        self.pool[table], self.table_used[table], grow >> index & 1,
                        self.model.entries_per_bank(table), sum(
                            1 for entry in self.map.entries()
                            if entry.assigned and entry.table == table))
        if command is not None:
            assert tables == command.expect.renumbered
            command.renumber_cycle = self.cycle
            if tables:
                self.renumber_pulses.append((tables, command))

    def take_drop(self, name, port, word):
        # TABLE_MODE raw of a frozen table: one drop request to its engine,
        # while the engine is idle, with only the table's drop bit set. The
        # engine then holds no entry of the table and no bank.
        command = self.current()
        table = command.expect.drop
        assert command.expect.kind == "drop", f"{command}: drop request to {name} unasked"
        assert command.drop_cycle is None, f"{command}: second drop request"
        assert table in port.tables, f"{command}: drop of {cm.TABLE_NAMES[table]} sent to {name}"
        want = 1 << (4 + port.tables.index(table))
        assert word == want, f"{command}: renumber word {word:#04x} expected {want:#04x}"
        assert self.busy_left[name] == 0 and self.engine is None, f"{command}: engine busy"
        assert name != "cao" or self.cao_idle, f"{command}: drop before the route engine's idle"
        self.busy_left[name] = self.rng.randint(*self.renumber_busy)
        command.drop_cycle = self.cycle
        command.drop_busy_end = self.cycle + self.busy_left[name]
        self.pool[table] = (0, 0)
        self.table_used[table] = False
        self.drop_pulses.append((name, table, command))

    def check_frozen(self, frozen):
        # Like the modes, the freeze register follows the completions.
        first = max(self.popped - 1, self.epoch)
        allowed = {self.sent[index].expect.frozen for index in range(first, self.accepted)}
        if self.popped == self.epoch:
            allowed.add(0)
        assert frozen in allowed, f"cycle {self.cycle}: frozen {frozen:#06b}, allowed {allowed}"

    def check_modes(self, modes):
        # The mode register shows the state after some completed prefix of
        # the commands, from the last one taken from the queue on.
        first = max(self.popped - 1, self.epoch)
        allowed = {self.sent[index].expect.modes for index in range(first, self.accepted)}
        if self.popped == self.epoch:
            allowed.add(0)
        assert modes in allowed, f"cycle {self.cycle}: modes {modes:#06b}, allowed {allowed}"

    def check_engine_ports(self):
        # The engine of the command owns the writer port from the edge that
        # accepts its request up to and including the edge of its result.
        # The other engine sees no ready and no response.
        dut = self.dut
        writer_valid = int(dut.cmd_writer_op_valid.value)
        writer_ready = int(dut.writer_cmd_op_ready.value)
        resp_valid = int(dut.writer_cmd_resp_valid.value)
        job = self.resp_driven
        for name, port in self.ports.items():
            valid = int(port.op_valid.value)
            ready = int(port.op_ready.value)
            port_resp_valid = int(port.resp_valid.value)
            active = self.engine is not None and self.engine_name == name
            if active:
                assert writer_valid == valid, f"cycle {self.cycle}: {name} op valid not passed"
                if valid:
                    assert int(dut.cmd_writer_op.value) == self.engine_driving, (
                        f"cycle {self.cycle}: {name} operation changed on its way to the writer")
                    assert ready == writer_ready, f"cycle {self.cycle}: {name} op ready not passed"
            else:
                assert not valid
                assert not ready, f"cycle {self.cycle}: op ready to the idle engine {name}"
            if active and resp_valid and job is not None and job.engine:
                assert port_resp_valid, f"cycle {self.cycle}: writer response kept from {name}"
                word = int(port.resp.value)
                assert word == job.packed_resp == int(dut.writer_cmd_resp.value), (
                    f"cycle {self.cycle}: response changed on its way to {name}")
                self.engine_open -= 1
                assert self.engine_open >= 0
                job.command.engine_resps.append(self.layout.unpack_resp(word))
            else:
                assert not port_resp_valid, f"cycle {self.cycle}: response to {name} unasked"
            if active and valid and ready:
                assert writer_valid and writer_ready
                self.engine_driving = None
                self.engine_open += 1

    def current(self):
        assert self.popped < self.accepted, "no command executing"
        return self.sent[self.accepted - 1]

    def queue_job(self, command, engine, word):
        due = self.cycle + self.rng.randint(*self.resp_delay)
        if self.writer_jobs:
            due = max(due, self.writer_jobs[-1].due + 1)
        # The writer stamps its bank write, which comes before its answer, so
        # the stamp trails the search count seen with the response.
        self.writer_jobs.append(WriterJob(command, engine, word, due, self.search_seq))

    def take_move_op(self, command, word):
        # Checks go back to back before the switch; each slide is a MOVE,
        # answered, then the INVALIDATE that retires its source.
        plan = command.expect.plan
        expected = plan.ops(command.expect.move[0])
        index = len(command.move_ops)
        op = self.layout.unpack_op(word)
        assert index < len(expected), f"{command}: extra sequencer operation {op}"
        kind, src, dst, retire, moved_to = expected[index]
        slot = self.layout.slot_fields

        def packed(pair):
            return 0 if pair is None else pair[0] << self.layout.row_w | pair[1]

        seen = (op["op"], op["src"] if kind != cm.SOP_INVALIDATE else None, op["dst"],
                op["retire_moved"], op["moved_to"] if retire else None)
        want = (kind, packed(src) if kind != cm.SOP_INVALIDATE else None, packed(dst), retire,
                packed(moved_to) if retire else None)
        assert seen == want, (
            f"{command}: sequencer operation {index} {seen}, expected {want} "
            f"(src {slot(op['src'])}, dst {slot(op['dst'])})")
        assert op["width_log2"] == plan.width_log2, f"{command}: width {op['width_log2']}"
        switched = command.move_stamp is not None
        if kind == cm.SOP_CHECK:
            assert not command.move_taken, f"{command}: CHECK after the switch request"
        else:
            assert switched, f"{command}: slide before the switch"
            assert not self.writer_jobs, f"{command}: slide issued before the last answer"
        command.move_ops.append((op, self.cycle))
        self.queue_job(command, False, word)

    def take_op(self, word):
        command = self.current()
        expect = command.expect
        if expect.kind == "engine":
            assert self.engine is command, f"{command}: operation outside the engine's turn"
            command.engine_ops.append(word)
            self.queue_job(command, True, word)
            return
        if expect.kind == "move":
            self.take_move_op(command, word)
            return
        op = self.layout.unpack_op(word)
        assert expect.kind == "op", f"{command}: unexpected slot operation {op}"
        assert command.op is None, f"{command}: second slot operation"
        assert not self.writer_jobs, "slot operation while one is outstanding"
        want = expect.op
        bank, row = self.layout.slot_fields(op["dst"])
        assert op["op"] == want.op, f"{command}: op {op['op']} expected {want.op}"
        assert (bank, row) == (want.bank, want.row), f"{command}: slot {(bank, row)}"
        assert op["width_log2"] == want.width_log2, f"{command}: width {op['width_log2']}"
        assert op["valid"] == want.valid, f"{command}: valid {op['valid']:#x}"
        for i in range(cm.MAX_GROUP):
            x = cm.bits(op["x"], cm.ROW_W * i, cm.ROW_W)
            y = cm.bits(op["y"], cm.ROW_W * i, cm.ROW_W)
            assert x == want.x[i], f"{command}: row {i} x {x:#x} expected {want.x[i]:#x}"
            assert y == want.y[i], f"{command}: row {i} y {y:#x} expected {want.y[i]:#x}"
        assert op["ad"] == want.ad, f"{command}: ad {op['ad']:#x}"
        assert op["hit_clear"] == want.hit_clear, f"{command}: hit_clear {op['hit_clear']}"
        for name in ("src", "owner", "retire_moved", "moved_to"):
            assert op[name] == 0, f"{command}: {name} {op[name]}"
        command.op = op
        self.queue_job(command, False, word)

    def take_engine_request(self, name, word):
        command = self.current()
        assert command.expect.kind == "engine", f"{command}: unexpected engine request"
        assert self.engine is None and command.engine_req is None, f"{command}: second request"
        table = command.expect.engine["table_id"]
        assert name == engine_of(table), f"{command}: request to {name}"
        assert self.cao_idle, f"{command}: request before the route engine's bookkeeping ended"
        want = cm.pack_fields(cm.ENGINE_CMD_FIELDS, command.expect.engine)
        if word != want:
            got = cm.unpack_fields(cm.ENGINE_CMD_FIELDS, word)
            expected = cm.unpack_fields(cm.ENGINE_CMD_FIELDS, want)
            wrong = {name: (hex(got[name]), hex(expected[name]))
                     for name in got if got[name] != expected[name]}
            flipped = [bit for bit in range(cm.layout_width(cm.ENGINE_CMD_FIELDS))
                       if (word ^ want) >> bit & 1]
            raise AssertionError(f"{command}: engine request fields (seen, expected) {wrong}, "
                                 f"bits {flipped[:16]}")
        command.engine_req = cm.unpack_fields(cm.ENGINE_CMD_FIELDS, word)
        self.engine = command
        self.engine_name = name
        self.engine_queue = [self.layout.pack_op(op) for op in command.script.ops]
        self.engine_done_at = None
        if name == "cao":
            self.cao_idle = False

    def take_engine_done(self, name):
        command = self.engine
        assert command is not None and self.engine_done_driven is not None
        assert self.engine_name == name, f"{command}: result from {name}"
        assert not self.engine_queue and self.engine_driving is None and self.engine_open == 0
        command.done_seq = int(self.dut.writer_cmd_search_seq.value)
        command.done_cycle = self.cycle
        command.engine_result = self.engine_done_driven
        if name == "cao":
            self.cao_idle_at = self.cycle + self.rng.randint(*command.script.bookkeeping)
            command.idle_cycle = self.cao_idle_at
        self.engine = None
        self.engine_name = None
        self.engine_done_driven = None

    def take_move(self, bank, dest, rank):
        command = self.current()
        expect = command.expect
        assert expect.kind == "move", f"{command}: unexpected bank move"
        assert command.move_stamp is None and self.done_at is None, f"{command}: second move"
        want_bank, want_dest, want_rank = expect.move
        assert (bank, dest) == (want_bank, want_dest), f"{command}: move {bank} to {dest}"
        others = sum(1 for b, e in enumerate(self.map.entries())
                     if b != bank and e.assigned and e.table == dest)
        if dest != DEST_NONE:
            assert min(rank, others) == min(want_rank, others), f"{command}: rank {rank}"
        if expect.plan.exact_rank:
            assert rank == want_rank, f"{command}: rank {rank} expected {want_rank}"
        assert not self.writer_jobs, f"{command}: switch before the last check answer"
        command.move_taken = True
        self.move_cmd = command
        self.move_req = (bank, dest, rank)
        self.move_stamp = self.search_seq
        self.done_at = self.cycle + self.rng.randint(*self.move_delay)

    def check_completion(self, cpl):
        assert self.popped < self.accepted, f"completion {cpl} with no command"
        command = self.sent[self.popped]
        command.cpl = cpl
        command.cpl_cycle = self.cycle
        expect = command.expect
        name = repr(command)
        assert cpl["opcode"] == expect.opcode, f"{name}: opcode {cpl['opcode']:#x}"
        assert cpl["tag"] == expect.tag, f"{name}: tag {cpl['tag']:#x}"
        assert cpl["reserved"] == 0, f"{name}: {cpl}"
        status, detail, hit, moves = expect.status, expect.detail, 0, 0
        if expect.kind == "op":
            assert command.resp is not None, f"{name}: completed before the writer answered"
            resp_status, stamp, resp_hit, err_slot = command.resp
            assert cpl["commit_seq"] == stamp, f"{name}: commit {cpl['commit_seq']} stamp {stamp}"
            if resp_status == cm.SOP_SHADOW_ERR:
                err_bank, err_row = self.layout.slot_fields(err_slot)
                status, detail = cm.ST_SHADOW_ERROR, err_bank << 8 | err_row
            elif expect.opcode == cm.OP_HIT_QUERY:
                hit = resp_hit
        elif expect.kind == "move":
            plan = expect.plan
            assert len(command.move_ops) == len(plan.ops(expect.move[0])), (
                f"{name}: {len(command.move_ops)} sequencer operations")
            moves = plan.slides_done
            if plan.switched:
                assert command.move_stamp is not None, f"{name}: completed before the move"
                assert cpl["commit_seq"] == command.move_stamp, (
                    f"{name}: commit {cpl['commit_seq']}")
                if plan.renumber:
                    assert command.renumber_cycle is not None, f"{name}: no renumber"
            else:
                assert not command.move_taken, f"{name}: switched after a failed check"
                low, high = command.accept_seq, self.search_seq
                assert seq_within(low, cpl["commit_seq"], high), (
                    f"{name}: commit {cpl['commit_seq']} outside {low}..{high}")
            assert command.squash_cleared == (plan.slide_error is not None), (
                f"{name}: squash clear {command.squash_cleared}")
        elif expect.kind == "engine":
            result = command.engine_result
            assert result is not None, f"{name}: completed before the engine's result"
            # The completion's hit bit belongs to a query that succeeded.
            status, detail, moves = result["status"], result["detail"], result["moves"]
            if expect.opcode == cm.OP_HIT_QUERY and status == cm.ST_OK:
                hit = result["hit"]
            commit = result["commit_seq"] if command.script.stamped else command.done_seq
            assert cpl["commit_seq"] == commit, (
                f"{name}: commit {cpl['commit_seq']} expected {commit}")
            if command.script.squash_op is not None:
                # The failed MOVE decides the outcome, whatever the engine says.
                bank, row = self.layout.slot_fields(command.squash_slot)
                status, detail = cm.ST_SHADOW_ERROR, cm.DETAIL_FREEZES | bank << 8 | row
                moves, hit = command.squash_moves, 0
            assert command.squash_cleared == (command.script.squash_op is not None), (
                f"{name}: squash clear {command.squash_cleared}")
        else:
            assert command.op is None and command.move_stamp is None, f"{name}: acted"
            if expect.kind == "drop":
                assert command.drop_cycle is not None, f"{name}: completed without the drop"
                assert cpl["status"] != cm.ST_OK or command.cpl_cycle > command.drop_busy_end + 1, (
                    f"{name}: completed at cycle {command.cpl_cycle} before the engine's busy "
                    f"flag fell after cycle {command.drop_busy_end}")
            low, high = command.accept_seq, self.search_seq
            assert seq_within(low, cpl["commit_seq"], high), (
                f"{name}: commit {cpl['commit_seq']} outside {low}..{high}")
        assert (cpl["status"], cpl["detail"], cpl["hit"], cpl["moves"]) == (
            status, detail, hit, moves), (
            f"{name}: status {cpl['status']} detail {cpl['detail']} hit {cpl['hit']} "
            f"moves {cpl['moves']}, expected {status} {detail} {hit} {moves}")
        if self.last_commit is not None:
            assert seq_not_before(cpl["commit_seq"], self.last_commit), (
                f"{name}: commit {cpl['commit_seq']} before {self.last_commit}")
        self.last_commit = cpl["commit_seq"]
        self.statuses[status] += 1
        if status == cm.ST_MALFORMED:
            self.reasons[detail] += 1
        if status != cm.ST_OK:
            self.expected_errors += 1
        elif expect.opcode in cm.UPDATE_OPS:
            self.expected_updates[cm.bits(command.beats[0], 32, 2)] += 1

    def respond(self):
        dut = self.dut
        if self.rng.random() < self.lookup_rate:
            self.search_seq = (self.search_seq + 1) & SEQ_MASK
        if self.squash_clear_seen:
            self.squash = False
            self.squash_clear_seen = False
        for name, port in self.ports.items():
            port.renumber_busy.value = int(self.busy_left[name] > 0)
            self.busy_left[name] = max(0, self.busy_left[name] - 1)
        dut.writer_cmd_init_done.value = int(self.init_at is not None and self.cycle >= self.init_at)
        self.respond_writer()
        self.respond_engine()

        # Bank map done, one cycle, with the new map in the same cycle
        dut.bankmap_cmd_move_done.value = 0
        if self.done_at is not None and self.cycle >= self.done_at:
            self.map.move(*self.move_req)
            self.move_cmd.move_stamp = self.move_stamp
            dut.bankmap_cmd_move_stamp.value = self.move_stamp
            dut.bankmap_cmd_move_done.value = 1
            self.done_at = None
        dut.bankmap_cmd_move_ready.value = int(
            self.done_at is None and self.rng.random() < self.move_ready_rate)
        self.drive_state()

    def engine_answer(self, job):
        # A MOVE that fails sets the squash, and every later operation of the
        # command is skipped. Other shadow errors are random and squash
        # nothing.
        command = job.command
        index = len(command.engine_moved)
        op = self.layout.unpack_op(job.word)
        moved = 0
        err_slot = self.rng.getrandbits(self.layout.slot_w)
        if self.squash:
            status = cm.SOP_SKIPPED
        elif index == command.script.squash_op:
            assert op["op"] == cm.SOP_MOVE
            status, err_slot = cm.SOP_SHADOW_ERR, op["src"]
            command.squash_slot = err_slot
            command.squash_moves = sum(command.engine_moved)
            self.squash = True
        elif op["op"] == cm.SOP_MOVE:
            status, moved = cm.SOP_OK, 1
        else:
            status = cm.SOP_SHADOW_ERR if self.rng.random() < 0.1 else cm.SOP_OK
        command.engine_moved.append(moved)
        return self.layout.pack_resp(status, job.stamp, self.rng.getrandbits(1),
                                     *self.layout.slot_fields(err_slot),
                                     owner=self.rng.getrandbits(13), moved=moved)

    def move_answer(self, job):
        command = job.command
        plan = command.expect.plan
        op = self.layout.unpack_op(job.word)
        checks = len(plan.sources)
        index = command.move_answers
        command.move_answers += 1
        status, moved, err_slot = cm.SOP_OK, 0, 0
        assert not self.squash, f"{command}: operation after the failed slide"
        if index < checks:
            if index == plan.check_error:
                status, err_slot = cm.SOP_SHADOW_ERR, op["src"]
        elif op["op"] == cm.SOP_MOVE:
            if (index - checks) // 2 == plan.slide_error:
                status, err_slot = cm.SOP_SHADOW_ERR, op["src"]
                self.squash = True
            else:
                moved = 1
                bank, row = self.layout.slot_fields(op["dst"])
                self.valid_rows[bank].update(range(row, row + (1 << op["width_log2"])))
        else:
            bank, row = self.layout.slot_fields(op["dst"])
            self.valid_rows[bank].difference_update(range(row, row + (1 << op["width_log2"])))
        return self.layout.pack_resp(status, job.stamp, 0, *self.layout.slot_fields(err_slot),
                                     owner=self.rng.getrandbits(13), moved=moved)

    def respond_writer(self):
        # Responses leave in operation order, at most one a cycle.
        dut = self.dut
        dut.writer_cmd_resp_valid.value = 0
        self.resp_driven = None
        if self.writer_jobs and self.cycle >= self.writer_jobs[0].due:
            job = self.writer_jobs.popleft()
            owner = self.rng.getrandbits(13)
            if job.engine:
                job.packed_resp = self.engine_answer(job)
            elif job.command.expect.kind == "move":
                job.packed_resp = self.move_answer(job)
            else:
                command = job.command
                op = command.op
                bank, row = self.layout.slot_fields(op["dst"])
                hit = int(self.rng.random() < self.hit_rate) if op["op"] == cm.SOP_HIT_QUERY else 0
                if command.shadow_error:
                    command.resp = (cm.SOP_SHADOW_ERR, job.stamp, 0, op["dst"])
                else:
                    command.resp = (cm.SOP_OK, job.stamp, hit, 0)
                    rows = range(row, row + (1 << op["width_log2"]))
                    if op["op"] == cm.SOP_WRITE:
                        self.valid_rows[bank].update(rows)
                    elif op["op"] == cm.SOP_INVALIDATE:
                        self.valid_rows[bank].difference_update(rows)
                job.packed_resp = self.layout.pack_resp(
                    command.resp[0], job.stamp, command.resp[2],
                    *self.layout.slot_fields(command.resp[3]), owner=owner)
            dut.writer_cmd_resp.value = job.packed_resp
            dut.writer_cmd_resp_valid.value = 1
            self.resp_driven = job
        dut.writer_cmd_op_ready.value = int(self.rng.random() < self.op_ready_rate)

    def respond_engine(self):
        # Outside its result cycle a result bus carries noise, which the unit
        # must ignore. The route engine stays busy for its bookkeeping after
        # its result.
        dut = self.dut
        rng = self.rng
        if self.cao_idle_at is not None and self.cycle >= self.cao_idle_at:
            self.cao_idle = True
            self.cao_idle_at = None
        dut.cao_cmd_idle.value = int(self.cao_idle)
        for name, port in self.ports.items():
            port.done.value = 0
            port.stamped.value = rng.getrandbits(1)
            port.result.value = rng.getrandbits(cm.layout_width(cm.ENGINE_RESULT_FIELDS))
            if self.engine is None or self.engine_name != name:
                port.req_ready.value = int(rng.random() < self.engine_ready_rate)
                port.op_valid.value = 0
                port.op.value = rng.getrandbits(self.layout.op_width())
        command = self.engine
        if command is None:
            return
        port = self.ports[self.engine_name]
        port.req_ready.value = 0
        script = command.script
        if (self.engine_driving is None and self.engine_queue
                and self.engine_open < ENGINE_MAX_OPEN
                and (script.pipelined or self.engine_open == 0)
                and rng.random() < self.engine_issue_rate):
            self.engine_driving = self.engine_queue.pop(0)
        port.op_valid.value = int(self.engine_driving is not None)
        port.op.value = (self.engine_driving if self.engine_driving is not None
                         else rng.getrandbits(self.layout.op_width()))
        if self.engine_queue or self.engine_driving is not None or self.engine_open:
            return
        if self.engine_done_at is None:
            self.engine_done_at = self.cycle + rng.randint(*script.done_delay)
        if self.cycle < self.engine_done_at or self.engine_done_driven is not None:
            return
        result = {"status": script.status, "detail": script.detail, "moves": script.moves,
                  "hit": script.hit, "commit_seq": script.unstamped_seq}
        if script.stamped:
            result["commit_seq"] = command.engine_resps[script.commit_op]["stamp"]
        if script.hit_op is not None:
            result["hit"] = command.engine_resps[script.hit_op]["hit"]
        port.result.value = cm.pack_fields(cm.ENGINE_RESULT_FIELDS, result)
        port.stamped.value = int(script.stamped)
        port.done.value = 1
        self.engine_done_driven = result
        self.table_used.update(script.used_after)

    async def drain(self, limit=20_000):
        for _ in range(limit):
            await RisingEdge(self.dut.clk)
            if self.popped == len(self.sent) and self.source.idle():
                break
        else:
            raise AssertionError(f"{len(self.sent) - self.popped} commands did not complete")
        for _ in range(4):
            await RisingEdge(self.dut.clk)
        while not self.sink.empty():
            frame = self.sink.recv_nowait()
            assert len(frame.tdata) == 1, "completion of more than one beat"
            self.sink_frames += 1
        assert self.sink_frames == self.pops, (
            f"{self.sink_frames} completions at the sink, {self.pops} seen at the port")
        assert self.error_pulses == self.expected_errors, (
            f"error pulses {self.error_pulses}, completions with errors {self.expected_errors}")
        assert self.update_pulses == self.expected_updates, (
            f"update pulses {dict(self.update_pulses)}, expected {dict(self.expected_updates)}")

    async def wait_cycles(self, count):
        for _ in range(count):
            await RisingEdge(self.dut.clk)

    # COMMAND HELPERS
    def move(self, bank, dest, rank=0, name=None):
        return self.send(cm.bank_move(self.next_tag(), bank, dest, rank), name or "BANK_MOVE")

    def write(self, table, bank, row, valid=1, ad=None, value=None, mask=None, name=None,
              counter_id=None):
        if value is None:
            value, mask = cm.clean_ternary(table, self.rng)
        ad = self.rng.getrandbits(cm.AD_DATA_W) if ad is None else ad
        counter_id = self.rng.getrandbits(cm.CNT_ID_W) if counter_id is None else counter_id
        beats = cm.slot_write(self.next_tag(), table, bank, row, valid, ad, value, mask,
                              counter_id)
        return self.send(beats, name or f"SLOT_WRITE {cm.TABLE_NAMES[table]}")

    def query(self, table, bank, row, clear, name=None):
        return self.send(cm.hit_query(self.next_tag(), table, bank, row, clear),
                         name or "HIT_QUERY")

    def mode(self, table, managed, name=None):
        return self.send(cm.table_mode(self.next_tag(), table, managed),
                         name or f"TABLE_MODE {cm.TABLE_NAMES[table]} {managed}")

    def insert(self, table, rule_class, rule_id, action=None, script=None, name=None):
        value, mask = cm.clean_ternary(table, self.rng)
        action = self.rng.getrandbits(cm.AD_DATA_W) if action is None else action
        beats = cm.acl_insert(self.next_tag(), table, rule_class, rule_id, action, value, mask,
                              reserved_id=self.rng.getrandbits(cm.CNT_ID_W))
        return self.send(beats, name or f"ACL_INSERT {cm.TABLE_NAMES[table]}", script=script)

    def delete(self, table, rule_id, script=None, name=None):
        return self.send(cm.acl_delete(self.next_tag(), table, rule_id),
                         name or f"ACL_DELETE {cm.TABLE_NAMES[table]}", script=script)

    def route(self, opcode, table, prefix_len, vrf, address, next_hop=0, script=None,
              name=None, counter_id=None):
        counter_id = self.rng.getrandbits(cm.CNT_ID_W) if counter_id is None else counter_id
        beats = cm.route_command(opcode, self.next_tag(), table, prefix_len, vrf, address,
                                 next_hop, counter_id)
        kind = "ROUTE_INSERT" if opcode == cm.OP_ROUTE_INSERT else "ROUTE_DELETE"
        return self.send(beats, name or f"{kind} {cm.TABLE_NAMES[table]}", script=script)

    def route_query(self, table, prefix_len, vrf, address, clear, script=None, name=None):
        beats = cm.route_query(self.next_tag(), table, prefix_len, vrf, address, clear)
        return self.send(beats, name or f"HIT_QUERY route {cm.TABLE_NAMES[table]}",
                         script=script)

    def random_route(self, table):
        # A well-formed prefix: length, VRF and an address clear past the prefix
        width = cm.address_bits(table)
        length = self.rng.randrange(width + 1)
        address = self.rng.getrandbits(width) & ~((1 << (width - length)) - 1)
        return length, self.rng.getrandbits(12), address


async def new_bench(dut, seed, seq_start=0):
    bench = CmdBench(dut, seed, seq_start)
    await bench.start()
    return bench
