import random
from dataclasses import dataclass, field

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import Event, FallingEdge, ReadOnly, with_timeout

import plo_model as pm

A4 = pm.TBL_A4
A6 = pm.TBL_A6
CLOCK_NS = 2.5
COMMAND_TIMEOUT_NS = 20_000
INIT_TIMEOUT_NS = 20_000

# An ACL update commits within 384 cycles of its last beat, and the command
# unit takes up to 12 of them before the engine has the command.
LATENCY_TARGET = 384
CMD_CYCLES = 12
ENGINE_BOUND = LATENCY_TARGET - CMD_CYCLES
PACE_OPS = 8
REPAIR_PORTS = {
    "adram": ("adram_writer_refresh_valid", "writer_adram_refresh_ready", "adram_writer_refresh_slot"),
    "scrub_refresh": ("scrub_writer_refresh_valid", "writer_scrub_refresh_ready", "scrub_writer_refresh_slot"),
    "scrub_fix": ("scrub_writer_fix_valid", "writer_scrub_fix_ready", "scrub_writer_fix_slot"),
}


@dataclass
class Record:
    command: pm.Command
    outcome: pm.Outcome
    accept_cycle: int = None
    done_cycle: int = None
    commit_op: dict = None
    commit_cycle: int = None
    ops: list = field(default_factory=list)
    repairs: int = 0
    result: dict = None


class WriterPloBench:
    """The engine and the real writer, with repair requests on every port in every cycle."""

    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.layout = pm.Layout(len(dut.bankmap_map), len(dut.plo_writer_op))
        lanes = pm.MAX_GROUP * pm.ROW_W
        self.bank_write_fields = [("en", 1), ("slot", self.layout.slot_w), ("width_log2", 2),
                                  ("valid", pm.MAX_GROUP), ("x", lanes), ("y", lanes),
                                  ("parity_invert", 1)]
        self.banks = [pm.BankEntry() for _ in range(self.layout.num_banks)]
        self.geometry = {}
        self.model = pm.RuleModel()
        self.update_geometry()
        self.image = {}  # slot -> valid, x, y of the row
        self.cycle = 0
        self.record = None
        self.request_state = None
        self.done_event = Event()
        self.repairs_on = True
        self.repair_slot = {port: 0 for port in REPAIR_PORTS}
        self.repair_taken = set()
        self.errors = []
        self.worst = {}
        self.free_ids = list(range(pm.NUM_RULES))
        self.rng.shuffle(self.free_ids)

    def update_geometry(self):
        for table in pm.ACL_TABLES:
            self.geometry[table] = pm.TableGeometry(self.layout, self.banks, table)
            self.model.capacity[table] = self.geometry[table].capacity

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start())
        dut.rst_n.value = 0
        dut.cmd_plo_req_valid.value = 0
        dut.cmd_plo_req.value = 0
        dut.bankmap_map.value = self.layout.pack_map(self.banks)
        dut.cmd_plo_renumber_valid.value = 0
        dut.cmd_plo_renumber.value = 0
        dut.keybld_writer_search_valid_q5.value = 0
        dut.csr_writer_hit_bit.value = 0
        for valid, _, slot in REPAIR_PORTS.values():
            getattr(dut, valid).value = 0
            getattr(dut, slot).value = 0
        for _ in range(3):
            await FallingEdge(dut.clk)
        dut.rst_n.value = 1

        async def wait_init():
            while not int(dut.writer_init_done.value):
                await FallingEdge(dut.clk)

        await with_timeout(wait_init(), INIT_TIMEOUT_NS, "ns")
        cocotb.start_soon(self.run())

    async def assign_banks(self, assignment):
        """assignment: bank -> (table, rank); only tables with no rule change.

        The map switches, then one renumber per bank joined or left.
        """
        dut = self.dut
        old = {table: list(self.geometry[table].banks) for table in pm.ACL_TABLES}
        self.banks = [pm.BankEntry() for _ in range(self.layout.num_banks)]
        for bank, (table, rank) in assignment.items():
            self.banks[bank] = pm.BankEntry(True, table, rank)
        self.update_geometry()
        change = {}
        for table in pm.ACL_TABLES:
            change[table] = len(self.geometry[table].banks) - len(old[table])
            if self.geometry[table].banks != old[table]:
                assert self.model.live_count(table) == 0, "bank change in a table with rules"
        await FallingEdge(dut.clk)
        dut.bankmap_map.value = self.layout.pack_map(self.banks)
        while any(change.values()):
            enable = sum(1 << (table - A4) for table in pm.ACL_TABLES if change[table])
            grow = sum(1 << (table - A4) for table in pm.ACL_TABLES if change[table] > 0)
            await FallingEdge(dut.clk)
            dut.cmd_plo_renumber.value = (enable << 2) | grow
            dut.cmd_plo_renumber_valid.value = 1
            await FallingEdge(dut.clk)
            dut.cmd_plo_renumber_valid.value = 0
            while int(dut.plo_cmd_renumber_busy.value):
                await FallingEdge(dut.clk)
            for table in pm.ACL_TABLES:
                change[table] -= (change[table] > 0) - (change[table] < 0)
        await FallingEdge(dut.clk)

    # STIMULUS
    def insert(self, table, acl_class):
        # Random values under a wide mask, so that every rule has its own rows
        width = pm.key_width(table)
        mask = self.rng.getrandbits(width) | self.rng.getrandbits(width)
        value = self.rng.getrandbits(width) & mask
        return pm.Command(pm.OP_ACL_INSERT, table, self.free_ids.pop(), acl_class, value, mask,
                          self.rng.getrandbits(pm.AD_W))

    def delete(self, table, rule_id):
        return pm.Command(pm.OP_ACL_DELETE, table, rule_id)

    def pack_command(self, command):
        x_rows, y_rows = pm.encode_rows(command.table, command.value, command.mask)
        if command.opcode != pm.OP_ACL_INSERT:
            x_rows = y_rows = [0] * pm.MAX_GROUP
        values = dict(opcode=command.opcode, table_id=command.table, acl_class=command.acl_class,
                      rule_id=command.rule_id, ad=command.ad, hit_clear=command.hit_clear,
                      x=self.layout.pack_rows(x_rows), y=self.layout.pack_rows(y_rows))
        return self.layout.pack(self.layout.cmd_fields, values)

    def random_slot(self, width_log2):
        bank = self.rng.randrange(self.layout.num_banks)
        row = self.rng.randrange(self.layout.bank_rows)
        return self.layout.slot(bank, row & ~((1 << width_log2) - 1))

    async def execute(self, command):
        record = Record(command, self.model.expect(command))
        self.record = record
        self.request_state = "new"
        await with_timeout(self.done_event.wait(), COMMAND_TIMEOUT_NS, "ns")
        self.done_event.clear()
        if self.errors:
            raise AssertionError(self.errors[0])
        self.finish(record)
        self.record = None
        return record

    # ONE CYCLE
    # Inputs are driven after the falling edge and everything is sampled
    # before the rising edge that ends the same cycle.
    async def run(self):
        dut = self.dut
        rng = self.rng
        while True:
            await FallingEdge(dut.clk)
            self.cycle += 1
            if self.request_state == "accepted":
                dut.cmd_plo_req_valid.value = 0
                self.request_state = None
            if self.request_state == "new":
                dut.cmd_plo_req.value = self.pack_command(self.record.command)
                dut.cmd_plo_req_valid.value = 1
                self.request_state = "driven"
            for port, (valid, _, slot) in REPAIR_PORTS.items():
                if port in self.repair_taken:
                    self.repair_slot[port] = self.random_slot(2 if port == "scrub_fix" else 0)
                getattr(dut, valid).value = int(self.repairs_on)
                getattr(dut, slot).value = self.repair_slot[port]
            self.repair_taken = set()
            dut.keybld_writer_search_valid_q5.value = int(rng.random() < 0.5)
            dut.csr_writer_hit_bit.value = rng.getrandbits(1)
            await ReadOnly()
            try:
                self.sample()
            except AssertionError as error:
                self.errors.append(str(error))
                self.done_event.set()
                raise

    def sample(self):
        dut = self.dut
        record = self.record
        if self.request_state == "driven" and int(dut.plo_cmd_req_ready.value):
            record.accept_cycle = self.cycle
            self.request_state = "accepted"
        for port, (valid, ready, _) in REPAIR_PORTS.items():
            if int(getattr(dut, valid).value) and int(getattr(dut, ready).value):
                self.repair_taken.add(port)
                if record is not None and record.accept_cycle is not None:
                    record.repairs += 1
        if int(dut.plo_writer_op_valid.value) and int(dut.writer_plo_op_ready.value):
            assert record is not None and record.accept_cycle is not None, "operation with no command"
            op = self.layout.unpack(self.layout.op_fields, int(dut.plo_writer_op.value))
            record.ops.append(op["op"])
            commits = (op["op"] == pm.SOP_WRITE) or (op["op"] == pm.SOP_INVALIDATE
                                                     and record.outcome.kind == "delete")
            if commits and record.commit_op is None:
                record.commit_op = op
        write = self.layout.unpack(self.bank_write_fields, int(dut.writer_bank_write.value))
        if write["en"]:
            self.bank_write(write, record)
        assert not int(dut.writer_csr_shadow_err.value), f"cycle {self.cycle}: shadow error"
        if int(dut.plo_cmd_done.value):
            assert record is not None and record.result is None, "done with no command"
            record.result = self.layout.unpack(self.layout.result_fields, int(dut.plo_cmd_result.value))
            record.done_cycle = self.cycle
            self.done_event.set()

    def bank_write(self, write, record):
        rows = 1 << write["width_log2"]
        x_rows = self.layout.unpack_rows(write["x"])
        y_rows = self.layout.unpack_rows(write["y"])
        for row in range(rows):
            self.image[write["slot"] + row] = ((write["valid"] >> row) & 1, x_rows[row], y_rows[row])
        op = record.commit_op if record is not None else None
        if op is None or record.commit_cycle is not None or write["slot"] != op["dst"]:
            return
        if op["op"] == pm.SOP_WRITE:
            op_x = self.layout.unpack_rows(op["x"])
            if write["valid"] == op["valid"] and x_rows[:rows] == op_x[:rows]:
                record.commit_cycle = self.cycle
        elif write["valid"] == 0:
            record.commit_cycle = self.cycle

    # CHECKS
    def finish(self, record):
        command = record.command
        result = record.result
        outcome = record.outcome
        assert result["status"] == outcome.status, f"{command}: status {result['status']}"
        if outcome.status != pm.ST_OK:
            return
        if outcome.kind in ("insert", "delete"):
            assert record.commit_cycle is not None, f"{command}: no commit write seen"
            moves = result["moves"]
            assert record.ops.count(pm.SOP_MOVE) == moves
            latency = record.commit_cycle - record.accept_cycle
            key = (outcome.kind, moves)
            if key not in self.worst or latency > self.worst[key][0]:
                self.worst[key] = (latency, record.done_cycle - record.accept_cycle, record.repairs,
                                   len(record.ops), str(command))
        self.model.commit(command, outcome)
        self.check_table(command.table, str(command))

    def check_table(self, table, where):
        """Rules in class order, each once, from the bank writes seen."""
        geometry = self.geometry[table]
        rows = pm.rows_of(table)
        live = {(rule.x_word, rule.y_word): rule_id
                for rule_id, rule in self.model.table_rules(table).items()}
        seen = set()
        last_class = -1
        for position, slot in enumerate(geometry.slots):
            words = [self.image.get(slot + row, (0, 0, 0)) for row in range(rows)]
            valid = [word[0] for word in words]
            if not any(valid):
                continue
            assert all(valid), f"{where}: position {position} partly valid"
            key = (pm.join_rows(table, [word[1] for word in words]),
                   pm.join_rows(table, [word[2] for word in words]))
            rule_id = live.get(key)
            assert rule_id is not None, f"{where}: position {position} holds no live rule"
            assert rule_id not in seen, f"{where}: rule {rule_id} held twice"
            seen.add(rule_id)
            acl_class = self.model.rules[rule_id].acl_class
            assert acl_class >= last_class, f"{where}: class {acl_class} at {position} after {last_class}"
            last_class = acl_class
        missing = set(live.values()) - seen
        assert not missing, f"{where}: rules {sorted(missing)[:8]} missing"

    def class_members(self, table, acl_class):
        """Ids of a class's rules in table order"""
        live = {(rule.x_word, rule.y_word): rule_id
                for rule_id, rule in self.model.table_rules(table).items()}
        rows = pm.rows_of(table)
        found = []
        for slot in self.geometry[table].slots:
            words = [self.image.get(slot + row, (0, 0, 0)) for row in range(rows)]
            if words[0][0]:
                key = (pm.join_rows(table, [word[1] for word in words]),
                       pm.join_rows(table, [word[2] for word in words]))
                rule_id = live[key]
                if self.model.rules[rule_id].acl_class == acl_class:
                    found.append(rule_id)
        return found


async def longest_ripples(bench, table):
    """31-move inserts and a 32-move delete at both ends of the table."""
    capacity = bench.geometry[table].capacity
    for top, others in ((0, range(1, 32)), (63, range(32, 63))):
        for acl_class in others:
            await bench.execute(bench.insert(table, acl_class))
        for _ in range(2 if capacity > pm.HALF_CLASSES else 1):
            record = await bench.execute(bench.insert(table, top))
            assert record.result["moves"] == pm.MAX_INSERT_MOVES
        peers = bench.class_members(table, top)
        victim = peers[0] if top < pm.HALF_CLASSES else peers[-1]
        record = await bench.execute(bench.delete(table, victim))
        expected = pm.MAX_DELETE_MOVES if len(peers) > 1 else pm.MAX_INSERT_MOVES
        assert record.result["moves"] == expected
        for rule_id in list(bench.model.table_rules(table)):
            await bench.execute(bench.delete(table, rule_id))


@cocotb.test()
async def test_latency_with_writer(dut):
    """Longest ripples through the real writer, with repair requests on every port in every cycle"""
    bench = WriterPloBench(dut, 12)
    await bench.start()
    banks = min(2, bench.layout.num_banks)
    await bench.assign_banks({bank: (A4, bank) for bank in range(banks)})
    await longest_ripples(bench, A4)
    await bench.assign_banks({bank: (A6, bank) for bank in range(banks)})
    await longest_ripples(bench, A6)

    for (kind, moves), (latency, done, repairs, ops, text) in sorted(bench.worst.items()):
        if moves >= pm.MAX_INSERT_MOVES:
            dut._log.info("worst %s with %d moves: commit %d cycles and done %d cycles after the engine "
                          "took it, %d operations, %d repairs (%s)", kind, moves, latency, done, ops,
                          repairs, text)
    insert = bench.worst[("insert", pm.MAX_INSERT_MOVES)]
    delete = bench.worst[("delete", pm.MAX_DELETE_MOVES)]
    assert insert[2] >= (insert[3] - 1) // PACE_OPS, f"only {insert[2]} repairs in the worst insert"
    for kind, worst in (("insert", insert), ("delete", delete)):
        assert worst[0] <= ENGINE_BOUND, f"{kind} committed {worst[0]} cycles after the engine took it"


@cocotb.test()
async def test_random_with_writer(dut):
    """Random inserts and deletes in both tables through the real writer, checked against the bank writes"""
    bench = WriterPloBench(dut, 13)
    await bench.start()
    rng = bench.rng
    num_banks = bench.layout.num_banks
    if num_banks >= 4:
        assignment = {0: (A4, 1), 3: (A4, 0), 1: (A6, 0)}
    else:
        assignment = {0: (A4, 0), 1: (A6, 0)}
    await bench.assign_banks(assignment)
    for _ in range(300):
        table = rng.choice([A4, A6])
        rules = list(bench.model.table_rules(table))
        full = len(rules) >= bench.geometry[table].capacity
        if rules and (full or rng.random() < 0.35):
            await bench.execute(bench.delete(table, rng.choice(rules)))
        else:
            await bench.execute(bench.insert(table, rng.randrange(pm.NUM_CLASSES)))
    worst = max(entry[0] for entry in bench.worst.values())
    dut._log.info("worst commit %d cycles after the engine took the command; %d rules left",
                  worst, len(bench.model.rules))
    assert worst <= ENGINE_BOUND
