import random
from collections import Counter

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import RisingEdge
from cocotbext.axi import AxiStreamBus, AxiStreamFrame, AxiStreamSink, AxiStreamSource

import cmd_model as cm
from bankmap.bankmap_model import (DEST_NONE, BankMapModel, num_banks_from_map_width,
                                   pack_map)

CLOCK_NS = 2.5
CYCLE_LIMIT = 200_000
CPL_DEPTH = 2
SEQ_MASK = (1 << 32) - 1


def random_pause(rng, rate):
    while True:
        yield int(rng.random() < rate)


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
        self.shadow_error = False

    def __repr__(self):
        return f"{self.name} (tag {self.expect.tag:#x})"


class CmdBench:
    # The writer and the bank map are Python responders, and every cycle is
    # checked at the edge, on the values the design samples there.

    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.num_banks = num_banks_from_map_width(len(dut.bankmap_cmd_map))
        count_w = len(dut.writer_cmd_valid_count) // self.num_banks
        self.bank_rows = 1 << (count_w - 1)
        self.count_w = count_w
        self.layout = cm.PortLayout(self.num_banks, self.bank_rows)
        assert self.layout.op_width() == len(dut.cmd_writer_op), "slot_op_t layout differs"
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

        self.cycle = 0
        self.tag = 0
        self.sent = []
        self.pops = 0
        self.sink_frames = 0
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
        self.beat_index = 0
        self.search_seq = 0
        self.init_at = None
        self.busy_due = False
        self.init_seen = False
        self.last_taken = False
        self.last_commit = None
        self.map = BankMapModel(self.num_banks)
        self.valid_rows = [set() for _ in range(self.num_banks)]
        self.model = cm.CmdModel(self.num_banks, self.bank_rows)
        self.resp_at = None
        self.resp_cmd = None
        self.resp_stamp = 0
        self.move_stamp = 0
        self.done_at = None
        self.move_cmd = None
        self.move_req = None

    # DRIVE
    def drive_state(self):
        dut = self.dut
        dut.writer_cmd_search_seq.value = self.search_seq
        dut.bankmap_cmd_map.value = pack_map(self.map.entries(), self.num_banks)
        counts = 0
        for bank, rows in enumerate(self.valid_rows):
            counts |= len(rows) << (bank * self.count_w)
        dut.writer_cmd_valid_count.value = counts

    def drive_idle(self):
        dut = self.dut
        dut.writer_cmd_init_done.value = 0
        dut.writer_cmd_op_ready.value = 0
        dut.writer_cmd_resp_valid.value = 0
        dut.writer_cmd_resp.value = 0
        dut.bankmap_cmd_move_ready.value = 0
        dut.bankmap_cmd_move_done.value = 0
        dut.bankmap_cmd_move_stamp.value = 0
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

    def send(self, beats, name, shadow_error=False):
        # A write that meets a shadow error changes nothing.
        saved_rows = [set(rows) for rows in self.model.valid_rows]
        expect = self.model.execute(beats)
        command = Command(beats, expect, name)
        command.shadow_error = shadow_error
        if shadow_error:
            assert expect.kind == "op"
            self.model.valid_rows = saved_rows
        self.sent.append(command)
        self.source.send_nowait(AxiStreamFrame(tdata=list(beats)))
        return command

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

        assert int(dut.cmd_csr_table_managed.value) == 0, "a table reads as managed"
        if self.busy_due:
            assert busy, "busy low after a last beat was accepted"
        self.busy_due = False

        # Acceptance rules of the command stream: a registered ready, high
        # while idle after initialization with room in the completion queue,
        # and low in the cycle after a last beat is taken
        allowed = (self.init_seen and not busy and not self.last_taken
                   and self.accepted - self.popped < CPL_DEPTH)
        assert tready == allowed, (
            f"cycle {self.cycle}: ready {tready}, busy {busy}, "
            f"queued {self.accepted - self.popped}, init {self.init_seen}")
        self.init_seen = bool(init)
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

        # Writer port
        if int(dut.cmd_writer_op_valid.value) and int(dut.writer_cmd_op_ready.value):
            self.take_op(self.layout.unpack_op(int(dut.cmd_writer_op.value)))

        # Bank map port
        if int(dut.cmd_bankmap_move_valid.value) and int(dut.bankmap_cmd_move_ready.value):
            self.take_move(int(dut.cmd_bankmap_move_bank.value),
                           int(dut.cmd_bankmap_move_dest.value),
                           int(dut.cmd_bankmap_move_rank.value))

        # Completions
        if int(dut.m_axis_cpl_tvalid.value) and int(dut.m_axis_cpl_tready.value):
            self.check_completion(cm.unpack_completion(int(dut.m_axis_cpl_tdata.value)))
            self.popped += 1
            self.pops += 1

    def current(self):
        assert self.popped < self.accepted, "no command executing"
        return self.sent[self.accepted - 1]

    def take_op(self, op):
        command = self.current()
        expect = command.expect
        assert expect.kind == "op", f"{command}: unexpected slot operation {op}"
        assert command.op is None, f"{command}: second slot operation"
        assert self.resp_at is None, "slot operation while one is outstanding"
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
        # The writer stamps its bank write, which comes before its answer, so
        # the stamp trails the search count seen with the response.
        self.resp_stamp = self.search_seq
        self.resp_cmd = command
        self.resp_at = self.cycle + self.rng.randint(*self.resp_delay)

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
        self.move_cmd = command
        self.move_req = (bank, dest, rank)
        self.move_stamp = self.search_seq
        self.done_at = self.cycle + self.rng.randint(*self.move_delay)

    def check_completion(self, cpl):
        assert self.popped < self.accepted, f"completion {cpl} with no command"
        command = self.sent[self.popped]
        expect = command.expect
        name = repr(command)
        assert cpl["opcode"] == expect.opcode, f"{name}: opcode {cpl['opcode']:#x}"
        assert cpl["tag"] == expect.tag, f"{name}: tag {cpl['tag']:#x}"
        assert cpl["moves"] == 0 and cpl["reserved"] == 0, f"{name}: {cpl}"
        status, detail, hit = expect.status, expect.detail, 0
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
            assert command.move_stamp is not None, f"{name}: completed before the move"
            assert cpl["commit_seq"] == command.move_stamp, f"{name}: commit {cpl['commit_seq']}"
        else:
            assert command.op is None and command.move_stamp is None, f"{name}: acted"
            low, high = command.accept_seq, self.search_seq
            assert low <= cpl["commit_seq"] <= high, (
                f"{name}: commit {cpl['commit_seq']} outside {low}..{high}")
        assert (cpl["status"], cpl["detail"], cpl["hit"]) == (status, detail, hit), (
            f"{name}: status {cpl['status']} detail {cpl['detail']} hit {cpl['hit']}, "
            f"expected {status} {detail} {hit}")
        if self.last_commit is not None:
            assert cpl["commit_seq"] >= self.last_commit, f"{name}: commit goes back"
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
        dut.writer_cmd_init_done.value = int(self.init_at is not None and self.cycle >= self.init_at)

        # Writer response, one cycle
        dut.writer_cmd_resp_valid.value = 0
        if self.resp_at is not None and self.cycle >= self.resp_at:
            command = self.resp_cmd
            op = command.op
            bank, row = self.layout.slot_fields(op["dst"])
            hit = int(self.rng.random() < self.hit_rate) if op["op"] == cm.SOP_HIT_QUERY else 0
            stamp = self.resp_stamp
            if command.shadow_error:
                command.resp = (cm.SOP_SHADOW_ERR, stamp, 0, op["dst"])
            else:
                command.resp = (cm.SOP_OK, stamp, hit, 0)
                rows = range(row, row + (1 << op["width_log2"]))
                if op["op"] == cm.SOP_WRITE:
                    self.valid_rows[bank].update(rows)
                elif op["op"] == cm.SOP_INVALIDATE:
                    self.valid_rows[bank].difference_update(rows)
            dut.writer_cmd_resp.value = self.layout.pack_resp(
                command.resp[0], stamp, command.resp[2],
                *self.layout.slot_fields(command.resp[3]))
            dut.writer_cmd_resp_valid.value = 1
            self.resp_at = None
        dut.writer_cmd_op_ready.value = int(self.rng.random() < self.op_ready_rate)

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

    def write(self, table, bank, row, valid=1, ad=None, value=None, mask=None, name=None):
        if value is None:
            value, mask = cm.clean_ternary(table, self.rng)
        ad = self.rng.getrandbits(24) if ad is None else ad
        beats = cm.slot_write(self.next_tag(), table, bank, row, valid, ad, value, mask)
        return self.send(beats, name or f"SLOT_WRITE {cm.TABLE_NAMES[table]}")

    def query(self, table, bank, row, clear, name=None):
        return self.send(cm.hit_query(self.next_tag(), table, bank, row, clear),
                         name or "HIT_QUERY")


async def new_bench(dut, seed):
    bench = CmdBench(dut, seed)
    await bench.start()
    return bench


# DIRECTED TESTS
@cocotb.test()
async def test_every_opcode(dut):
    bench = await new_bench(dut, 11)
    nb = bench.num_banks
    rng = bench.rng
    bench.send(cm.table_mode(bench.next_tag(), cm.R4, 0), "TABLE_MODE raw")
    tables = [cm.R4, cm.R6, cm.A4, cm.A6] if nb >= 4 else [cm.R4, cm.A6]
    for index, table in enumerate(tables):
        bench.move(index, table, 0)
    for index, table in enumerate(tables):
        bench.write(table, index, 0)
        bench.query(table, index, 0, clear=1)
        bench.write(table, index, 0, valid=0, name="SLOT_WRITE invalidate")
    bench.send(cm.route_command(cm.OP_ROUTE_INSERT, bench.next_tag(), cm.R4, 24, 5,
                                0x0A000100, 77), "ROUTE_INSERT")
    bench.send(cm.route_command(cm.OP_ROUTE_DELETE, bench.next_tag(), cm.R6, 64, 5,
                                0x2001_0db8 << 96), "ROUTE_DELETE")
    value, mask = cm.clean_ternary(cm.A4, rng)
    bench.send(cm.acl_insert(bench.next_tag(), cm.A4, 3, 7, 0x123456, value, mask), "ACL_INSERT")
    bench.send(cm.acl_delete(bench.next_tag(), cm.A6, 7), "ACL_DELETE")
    bench.move(0, DEST_NONE, 0)
    await bench.drain()
    assert bench.reasons == Counter({10: 4}), bench.reasons


@cocotb.test()
async def test_every_reason(dut):
    bench = await new_bench(dut, 12)
    nb, rows = bench.num_banks, bench.bank_rows
    tag = bench.next_tag
    a4_bank = 1 % nb
    bench.move(0, cm.R4, 0)
    bench.move(a4_bank, cm.A4, 0)
    v4, m4 = cm.clean_ternary(cm.A4, bench.rng)
    bench.send([cm.beat0(0x00, tag())], "opcode 0")
    bench.send([cm.beat0(0x09, tag()), 0], "opcode 9")
    bench.send([cm.beat0(0xFF, tag())] * 9, "opcode 255, nine beats")
    bench.send(cm.slot_write(tag(), cm.R4, 0, 0, 1, 0, 0, 0)[:2], "SLOT_WRITE short")
    bench.send(cm.route_command(cm.OP_ROUTE_INSERT, tag(), cm.A4, 8, 0, 0), "ROUTE on A4")
    bench.send(cm.acl_delete(tag(), cm.R6, 1), "ACL_DELETE on R6")
    bench.send(cm.route_command(cm.OP_ROUTE_INSERT, tag(), cm.R4, 33, 0, 0), "prefix 33")
    bench.send(cm.route_command(cm.OP_ROUTE_DELETE, tag(), cm.R6, 129, 0, 0), "prefix 129")
    bench.send(cm.route_command(cm.OP_ROUTE_INSERT, tag(), cm.R4, 24, 0, 0x0A0000FF),
               "address past prefix")
    bench.send(cm.route_command(cm.OP_ROUTE_DELETE, tag(), cm.R6, 0, 0, 1 << 127),
               "address past /0")
    bench.send(cm.acl_insert(tag(), cm.A4, 1, 2, 3, v4 | 1, m4 & ~1), "ACL value under dc")
    bench.send(cm.slot_write(tag(), cm.R4, 0, 0, 1, 0, 1 << 79, 0), "SLOT_WRITE value under dc")
    bench.send(cm.acl_insert(tag(), cm.A4, 64, 2, 3, v4, m4), "class 64")
    bench.send(cm.slot_write(tag(), cm.A6, 0, 2, 1, 0, 0, 0), "A6 row 2")
    bench.send(cm.hit_query(tag(), cm.R6, 0, 1, 0), "R6 odd row")
    if nb < 16:
        bench.send(cm.bank_move(tag(), nb, cm.R4, 0), "bank outside the array")
        bench.send(cm.hit_query(tag(), cm.R4, nb, 0, 0), "HIT_QUERY bank outside")
    if rows < 256:
        bench.send(cm.slot_write(tag(), cm.R4, 0, rows, 1, 0, 0, 0), "row outside the bank")
    bench.send(cm.bank_move(tag(), 0, 5, 0), "destination 5")
    bench.send(cm.bank_move(tag(), 0, 7, 0), "destination 7")
    bench.send(cm.route_command(cm.OP_ROUTE_INSERT, tag(), cm.R4, 8, 1, 0x0A000000), "raw R4")
    bench.send(cm.acl_insert(tag(), cm.A6, 1, 2, 3, 0, 0), "raw A6")
    bench.send(cm.slot_write(tag(), cm.R6, 0, 0, 1, 0, 0, 0), "R6 write to an R4 bank")
    bench.send(cm.hit_query(tag(), cm.A6, a4_bank, 0, 0), "A6 query to an A4 bank")
    spare = nb - 1 if nb > 2 else None
    if spare is not None:
        bench.send(cm.slot_write(tag(), cm.R4, spare, 0, 1, 0, 0, 0), "write to an unassigned bank")
    bench.write(cm.R4, 0, 3)
    bench.send(cm.bank_move(tag(), 0, cm.R6, 0), "move a bank with a valid row")
    bench.send(cm.bank_move(tag(), 0, DEST_NONE, 0), "move a bank with a valid row to none")
    bench.send(cm.table_mode(tag(), cm.R4, 0), "TABLE_MODE on a table with banks")
    bench.send(cm.table_mode(tag(), cm.R6, 1), "TABLE_MODE managed")
    bench.write(cm.R4, 0, 3, valid=0)
    bench.move(0, DEST_NONE, 0, name="move after the invalidate")
    await bench.drain()
    expected = set(range(1, 14)) | {15}
    assert set(bench.reasons) == expected, f"reasons seen {sorted(bench.reasons)}"


@cocotb.test()
async def test_lowest_reason_wins(dut):
    bench = await new_bench(dut, 13)
    tag = bench.next_tag
    bench.move(0, cm.R4, 0)
    bench.write(cm.R4, 0, 0)
    cases = [
        (cm.slot_write(tag(), cm.R6, 0, 1, 1, 0, 1, 0)[:3], 2),   # beats, row, dc, owner
        (cm.route_command(cm.OP_ROUTE_INSERT, tag(), cm.A6, 200, 0, 1)[:1], 2),
        (cm.route_command(cm.OP_ROUTE_INSERT, tag(), cm.A6, 200, 0, 1), 3),
        (cm.route_command(cm.OP_ROUTE_DELETE, tag(), cm.R4, 40, 0, 0xFF), 4),
        (cm.route_command(cm.OP_ROUTE_INSERT, tag(), cm.R4, 16, 0, 0xFF), 5),
        (cm.acl_insert(tag(), cm.A4, 99, 0, 0, 1, 0), 6),
        (cm.acl_insert(tag(), cm.A4, 99, 0, 0, 0, 0), 7),
        (cm.slot_write(tag(), cm.R6, 0, 1, 1, 0, 1, 0), 6),
        (cm.slot_write(tag(), cm.R6, 0, 1, 0, 0, 1, 0), 8),
        (cm.hit_query(tag(), cm.A6, 0, 2, 1), 8),
        (cm.bank_move(tag(), 0, 6, 0), 9),
        (cm.acl_delete(tag(), cm.A4, 0), 10),
        (cm.hit_query(tag(), cm.A4, 0, 0, 1), 11),
        (cm.table_mode(tag(), cm.R4, 1), 13),
        (cm.table_mode(tag(), cm.A4, 1), 15),
    ]
    for beats, reason in cases:
        command = bench.send(beats, f"reason {reason} case")
        assert command.expect.detail == reason, (command, command.expect)
    bench.send(cm.bank_move(tag(), 0, DEST_NONE, 0), "move with a valid row")
    await bench.drain()


@cocotb.test()
async def test_beat_counts(dut):
    bench = await new_bench(dut, 14)
    tag = bench.next_tag
    bench.move(0, cm.A6, 0)
    good = {
        "ROUTE_INSERT": cm.route_command(cm.OP_ROUTE_INSERT, tag(), cm.R4, 8, 0, 0x0A000000),
        "ACL_INSERT A4": cm.acl_insert(tag(), cm.A4, 0, 0, 0, 0, 0),
        "ACL_INSERT A6": cm.acl_insert(tag(), cm.A6, 0, 0, 0, 0, 0),
        "ACL_DELETE": cm.acl_delete(tag(), cm.A4, 0),
        "SLOT_WRITE R4": cm.slot_write(tag(), cm.R4, 0, 0, 1, 0, 0, 0),
        "SLOT_WRITE R6": cm.slot_write(tag(), cm.R6, 0, 0, 1, 0, 0, 0),
        "SLOT_WRITE A6": cm.slot_write(tag(), cm.A6, 0, 0, 0, 0, 0, 0),
        "BANK_MOVE": cm.bank_move(tag(), 1 % bench.num_banks, DEST_NONE, 0),
        "TABLE_MODE": cm.table_mode(tag(), cm.R6, 0),
        "HIT_QUERY": cm.hit_query(tag(), cm.A6, 0, 0, 0),
    }
    for name, beats in good.items():
        bench.send(beats[:-1] if len(beats) > 1 else beats + [0], f"{name} early or late")
        bench.send(beats + [0], f"{name} late")
        bench.send(beats, name)
    for length in (8, 9, 15, 40):
        bench.send(good["SLOT_WRITE A6"] + [0] * (length - 7), f"{length} beats")
        bench.send(good["TABLE_MODE"], "TABLE_MODE after an over-long command")
    await bench.drain()
    assert bench.reasons[2] == 2 * len(good) + 4, bench.reasons


@cocotb.test()
async def test_completion_backpressure(dut):
    bench = await new_bench(dut, 15)
    bench.sink.pause = True
    await bench.wait_cycles(bench.init_cycles + 10)
    for index in range(6):
        bench.send(cm.table_mode(bench.next_tag(), index % 4, 0), "TABLE_MODE")
    await bench.wait_cycles(100)
    assert bench.accepted == CPL_DEPTH, f"{bench.accepted} accepted with the queue full"
    assert int(dut.s_axis_cmd_tvalid.value) and int(dut.s_axis_cmd_tlast.value)
    assert not int(dut.s_axis_cmd_tready.value), "last beat taken with the queue full"
    bench.sink.pause = False
    await bench.wait_cycles(1)
    bench.sink.set_pause_generator(random_pause(bench.rng, 0.7))
    await bench.drain()
    bench.sink.clear_pause_generator()


@cocotb.test()
async def test_busy_holds_last_beat(dut):
    bench = await new_bench(dut, 16)
    bench.resp_delay = (40, 40)
    bench.move(0, cm.A6, 0)
    first = bench.write(cm.A6, 0, 0)
    second = bench.write(cm.A6, 0, 4)
    third = bench.query(cm.A6, 0, 4, 0)
    await bench.drain()
    assert second.first_beat_cycle > first.accept_cycle + 40, "beats taken while busy"
    assert second.accept_cycle > first.accept_cycle + 40, "last beat taken while busy"
    assert third.accept_cycle > second.accept_cycle + 40


@cocotb.test()
async def test_init_done_holds_commands(dut):
    bench = CmdBench(dut, 17)
    bench.init_cycles = 300
    await bench.start()
    command = bench.send(cm.table_mode(bench.next_tag(), cm.R4, 0), "TABLE_MODE")
    await bench.drain()
    assert command.accept_cycle >= bench.init_at, "command accepted before init done"


@cocotb.test()
async def test_move_ranks(dut):
    bench = await new_bench(dut, 22)
    nb = bench.num_banks
    for rank in (0, 2, 15, 1, 3, 14, 0, 7):
        for bank in range(nb):
            bench.move(bank, cm.A4, rank, name=f"BANK_MOVE rank {rank}")
        bench.move(rank % nb, cm.A6, rank, name=f"BANK_MOVE to A6 rank {rank}")
    for bank in range(nb):
        bench.move(bank, DEST_NONE, 9)
    await bench.drain()
    assert bench.statuses[cm.ST_OK] == 9 * nb + 8, bench.statuses


@cocotb.test()
async def test_hit_query_clear(dut):
    bench = await new_bench(dut, 18)
    bench.move(0, cm.R6, 0)
    bench.write(cm.R6, 0, 6)
    for clear in (0, 1, 0, 1, 1, 0):
        for hit_rate in (0.0, 1.0):
            bench.hit_rate = hit_rate
            bench.query(cm.R6, 0, 6, clear, name=f"HIT_QUERY clear {clear}")
            await bench.drain()
    assert bench.statuses[cm.ST_OK] == 14


@cocotb.test()
async def test_slot_write_encoding(dut):
    bench = await new_bench(dut, 19)
    nb, rows = bench.num_banks, bench.bank_rows
    for table in (cm.R4, cm.R6, cm.A4, cm.A6):
        bank = table % nb
        bench.move(bank, table, 0)
        width = cm.ROW_W * cm.ROWS_PER_ENTRY[table]
        step = cm.ROWS_PER_ENTRY[table]
        last = rows - step
        patterns = [((1 << width) - 1, (1 << width) - 1), (0, (1 << width) - 1), (0, 0)]
        patterns += [cm.clean_ternary(table, bench.rng, care) for care in (0.1, 0.5, 0.9)]
        for index, (value, mask) in enumerate(patterns):
            # Value bits past the entry width are ignored, even under a clear mask.
            pad = ((1 << (cm.BEAT_W * cm.value_beat_count(table))) - 1) ^ ((1 << width) - 1)
            bench.write(table, bank, (index * step) % rows, value=value | pad, mask=mask,
                        name=f"SLOT_WRITE {cm.TABLE_NAMES[table]} pattern {index}")
        bench.write(table, bank, last, name=f"SLOT_WRITE {cm.TABLE_NAMES[table]} last entry")
        bench.write(table, bank, last, valid=0, value=1, mask=0, name="invalidate ignores data")
        await bench.drain()
        for row in range(0, len(patterns) * step, step):
            bench.write(table, bank, row % rows, valid=0)
        bench.move(bank, DEST_NONE, 0)
        await bench.drain()
    assert bench.statuses[cm.ST_MALFORMED] == 0, bench.reasons


@cocotb.test()
async def test_shadow_error_response(dut):
    bench = await new_bench(dut, 20)
    bench.move(0, cm.A4, 0)
    value, mask = cm.clean_ternary(cm.A4, bench.rng)
    beats = cm.slot_write(bench.next_tag(), cm.A4, 0, 2, 1, 5, value, mask)
    bench.send(beats, "SLOT_WRITE with a shadow error", shadow_error=True)
    bench.write(cm.A4, 0, 2)
    await bench.drain()
    assert bench.statuses[cm.ST_SHADOW_ERROR] == 1


@cocotb.test()
async def test_reset_mid_command(dut):
    bench = await new_bench(dut, 21)
    bench.resp_delay = (30, 30)
    bench.move(0, cm.R4, 0)
    bench.write(cm.R4, 0, 1)
    for _ in range(2000):
        await RisingEdge(dut.clk)
        if bench.resp_at is not None:
            break
    await bench.wait_cycles(5)
    assert int(dut.cmd_csr_busy.value), "write not executing"
    bench.sent = bench.sent[:bench.popped]
    await bench.reset()
    await bench.wait_cycles(3)
    assert not int(dut.m_axis_cpl_tvalid.value), "completion after reset"
    assert not int(dut.cmd_csr_busy.value)
    bench.resp_delay = (1, 3)
    bench.move(0, cm.R4, 0)
    bench.write(cm.R4, 0, 1)
    bench.move(0, DEST_NONE, 0)
    await bench.drain()
    assert bench.reasons[12] == 1


# RANDOM TEST
def random_command(bench):
    rng = bench.rng
    model = bench.model
    nb, rows = bench.num_banks, bench.bank_rows
    tag = bench.next_tag()
    tables = [t for t in range(4) if model.bankmap.owns_banks(t)]
    table = rng.choice(tables) if tables and rng.random() < 0.85 else rng.randrange(4)
    owned = [b for b in range(nb) if model.owner(b) == table]
    bank = rng.choice(owned) if owned and rng.random() < 0.9 else rng.randrange(16 if rng.random() < 0.05 else nb)
    step = cm.ROWS_PER_ENTRY[table]
    row = rng.randrange(0, rows, step) if rng.random() < 0.95 else rng.randrange(256)
    pick = rng.random()
    if pick < 0.35:
        value, mask = cm.clean_ternary(table, rng, rng.choice([0.2, 0.6, 0.95]))
        if rng.random() < 0.05:
            value |= ~mask & (1 << rng.randrange(cm.ROW_W * step))
        valid = int(rng.random() < 0.75)
        return cm.slot_write(tag, table, bank, row, valid, rng.getrandbits(24), value, mask), "SLOT_WRITE"
    if pick < 0.55:
        empty = [b for b in range(nb) if not model.valid_rows[b]]
        bank = rng.choice(empty) if empty and rng.random() < 0.85 else rng.randrange(nb)
        dest = rng.randrange(5) if rng.random() < 0.95 else rng.randrange(8)
        return cm.bank_move(tag, bank, dest, rng.randrange(16)), "BANK_MOVE"
    if pick < 0.70:
        return cm.hit_query(tag, table, bank, row, rng.randrange(2), rng.getrandbits(128)), "HIT_QUERY"
    if pick < 0.76:
        return cm.table_mode(tag, table, int(rng.random() < 0.3)), "TABLE_MODE"
    if pick < 0.84:
        op = rng.choice(cm.ROUTE_OPS)
        length = rng.randrange(34) if table != cm.R6 else rng.randrange(130)
        address = rng.getrandbits(128 if table == cm.R6 else 32)
        if rng.random() < 0.7:
            keep = 128 if table == cm.R6 else 32
            address &= ~((1 << max(0, keep - length)) - 1)
        return cm.route_command(op, tag, table, length, rng.getrandbits(12), address,
                                rng.getrandbits(20)), "ROUTE"
    if pick < 0.90:
        if rng.random() < 0.5:
            value, mask = cm.clean_ternary(table, rng)
            return cm.acl_insert(tag, table, rng.randrange(70), rng.getrandbits(12),
                                 rng.getrandbits(24), value, mask), "ACL_INSERT"
        return cm.acl_delete(tag, table, rng.getrandbits(12)), "ACL_DELETE"
    if pick < 0.94:
        opcode = rng.choice([0, 9, 0x10, 0x85, 0xFF])
        return [cm.beat0(opcode, tag, table)] + [rng.getrandbits(128)] * rng.randrange(3), "unknown"
    beats, name = random_command(bench)
    length = rng.choice([1, 2, 3, 5, 7, 8, 12])
    beats = (beats + [rng.getrandbits(128) for _ in range(12)])[:length]
    return beats, f"{name} with {length} beats"


async def run_random(dut, seed, count):
    bench = await new_bench(dut, seed)
    bench.source.set_pause_generator(random_pause(bench.rng, 0.2))
    bench.sink.set_pause_generator(random_pause(bench.rng, 0.3))
    for table in range(min(4, bench.num_banks)):
        bench.move(table, table, 0)
    for _ in range(count):
        beats, name = random_command(bench)
        bench.send(beats, name)
        if bench.rng.random() < 0.05:
            await bench.drain()
    await bench.drain(limit=100_000)
    bench.source.clear_pause_generator()
    bench.sink.clear_pause_generator()
    dut._log.info("statuses %s, reasons %s", dict(bench.statuses), dict(bench.reasons))
    assert bench.statuses[cm.ST_OK] > count // 3, "too few commands succeeded"


@cocotb.test()
async def test_random_commands(dut):
    await run_random(dut, 500, 500)
