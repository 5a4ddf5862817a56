import random
from collections import Counter, deque
from dataclasses import dataclass, field

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, Event, FallingEdge, with_timeout

import plo_model as pm

CLOCK_NS = 2.5
COMMAND_TIMEOUT_NS = 20_000
MAX_IN_FLIGHT = 8  # operations the engine may have issued and not had answered


@dataclass
class Stored:
    owner: int
    x: int  # whole entry, group row 0 on top
    y: int
    ad: int


@dataclass
class Record:
    """One command as the responder saw it."""

    command: pm.Command
    outcome: pm.Outcome
    moves: int = 0
    accept_cycle: int = None
    ops: list = field(default_factory=list)
    checked: set = field(default_factory=set)
    writes: int = 0
    failed_check: int = None
    squashed_at: int = None  # operation whose MOVE source failed
    failed_stamp: int = None
    failure_seen: int = None  # cycle in which the failing answer reached the engine
    checks_answered: int = 0
    last_move: tuple = None  # source, destination, rule id
    commit_index: int = None
    commit_cycle: int = None
    commit_stamp: int = None
    reported_hit: int = 0
    result: dict = None
    stamped: int = None


class PloBench:
    # The writer is a Python responder that keeps the array and checks the
    # table after every operation against a model with no placement.

    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.layout = pm.Layout(len(dut.bankmap_plo_map), len(dut.plo_cmd_op))
        self.banks = [pm.BankEntry() for _ in range(self.layout.num_banks)]
        self.geometry = {}
        self.model = pm.RuleModel()
        self.update_geometry()

        # Responder knobs
        self.ready_rate = 0.8
        self.resp_delay = (1, 5)
        self.lookup_rate = 0.5
        self.hit_rate = 0.05
        self.answer_checks = True

        self.array = {}  # slot -> Stored
        self.where = {}  # rule id -> slots holding it
        self.hits = {}  # slot -> hit bit
        self.poisoned = set()
        self.move_poisoned = set()  # sources that fail at their MOVE, after a clean CHECK
        self.free_ids = list(range(pm.NUM_RULES))
        self.rng.shuffle(self.free_ids)

        self.cycle = 0
        self.seq = 0
        self.record = None
        self.request_state = None
        self.done_event = Event()
        self.pool_after_pulse = None
        self.errors = []
        self.worst = {}
        self.worst_done = {}
        self.stats = Counter()
        self.most_in_flight = 0
        self.loop = None

    # SET-UP
    def update_geometry(self):
        for table in pm.ACL_TABLES:
            self.geometry[table] = pm.TableGeometry(self.layout, self.banks, table)
            self.model.capacity[table] = self.geometry[table].capacity

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start())
        await self.reset()

    async def reset(self, cycles=3):
        dut = self.dut
        if self.loop is not None:
            self.loop.cancel()
            self.loop = None
        dut.rst_n.value = 0
        dut.cmd_plo_req_valid.value = 0
        dut.cmd_plo_req.value = 0
        dut.cmd_plo_op_ready.value = 0
        dut.cmd_plo_resp_valid.value = 0
        dut.cmd_plo_resp.value = 0
        dut.cmd_plo_renumber_valid.value = 0
        dut.cmd_plo_renumber.value = 0
        # The bank map resets with the block, so every table is empty.
        self.banks = [pm.BankEntry() for _ in range(self.layout.num_banks)]
        self.update_geometry()
        dut.bankmap_plo_map.value = self.layout.pack_map(self.banks)
        self.model = pm.RuleModel()
        self.update_geometry()
        self.array = {}
        self.where = {}
        self.hits = {}
        self.poisoned = set()
        self.move_poisoned = set()
        self.record = None
        self.request_state = None
        self.done_event.clear()
        await ClockCycles(dut.clk, cycles)
        await FallingEdge(dut.clk)
        assert not int(dut.plo_cmd_req_ready.value), "request ready while in reset"
        dut.rst_n.value = 1
        await FallingEdge(dut.clk)
        assert int(dut.plo_cmd_req_ready.value), "request not ready after reset"
        assert int(dut.plo_cmd_table_used.value) == 0
        self.loop = cocotb.start_soon(self.run())

    async def assign_banks(self, assignment, same_cycle=True):
        """assignment: bank -> (table, rank) for every assigned bank.

        Only tables with no rules may change. The map switches at once, and
        one renumber pulse follows per bank joined or left.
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
        dut.bankmap_plo_map.value = self.layout.pack_map(self.banks)
        if not same_cycle:
            await FallingEdge(dut.clk)
        while any(change.values()):
            grow = [table for table in pm.ACL_TABLES if change[table] > 0]
            shrink = [table for table in pm.ACL_TABLES if change[table] < 0]
            busy = await self.renumber(grow, shrink)
            assert busy == 1, f"renumber of empty tables busy for {busy} cycles"
            for table in grow:
                change[table] -= 1
            for table in shrink:
                change[table] += 1
        for table in pm.ACL_TABLES:
            bit = (int(dut.plo_cmd_table_used.value) >> (table - pm.TBL_A4)) & 1
            assert bit == int(self.model.live_count(table) > 0)
        self.check_pool("bank assignment")

    # BANK MOVES
    def per_bank(self, table):
        return self.layout.bank_rows >> pm.WIDTH_LOG2[table]

    def pool_of(self, table, capacity=None):
        """Pool bounds the rule set implies: upper classes fill [0, first), lower [end, N)."""
        if capacity is None:
            capacity = self.geometry[table].capacity
        counts = self.model.class_counts(table)
        return sum(counts[:pm.HALF_CLASSES]), capacity - sum(counts[pm.HALF_CLASSES:])

    async def renumber(self, grow, shrink, drop=()):
        """One renumber pulse; returns the cycles of plo_cmd_renumber_busy.

        The pool ports seen in the first busy cycle are kept in pool_after_pulse.
        """
        dut = self.dut
        enable = 0
        grow_bits = 0
        drop_bits = 0
        for table in drop:
            drop_bits |= 1 << (table - pm.TBL_A4)
        for table in grow:
            enable |= 1 << (table - pm.TBL_A4)
            grow_bits |= 1 << (table - pm.TBL_A4)
        for table in shrink:
            enable |= 1 << (table - pm.TBL_A4)
        await FallingEdge(dut.clk)
        assert not int(dut.plo_cmd_renumber_busy.value)
        dut.cmd_plo_renumber.value = (drop_bits << 4) | (enable << 2) | grow_bits
        dut.cmd_plo_renumber_valid.value = 1
        await FallingEdge(dut.clk)
        dut.cmd_plo_renumber_valid.value = 0
        self.pool_after_pulse = self.pool_ports()
        busy = 0
        while int(dut.plo_cmd_renumber_busy.value):
            assert not int(dut.plo_cmd_req_ready.value), "request ready during a renumber"
            busy += 1
            await FallingEdge(dut.clk)
        assert busy >= 1, "no busy cycle after the renumber pulse"
        return busy

    async def move_bank(self, bank, dest, rank=0, drop=None):
        """BANK_MOVE of an empty bank as the command unit runs it.

        The rank is clamped to the boundaries that touch the destination's
        pool, or the bank is spliced next to the bank that holds the pool
        and the entries between slide into it. The map switches, the slides
        are applied to the array, and the engine renumbers. A drop of the
        other table can share the renumber pulse (see drop_table).
        Returns the slide kind and the busy cycles.
        """
        dut = self.dut
        entry = self.banks[bank]
        source = entry.table if entry.assigned else None
        assert source != dest, "a rank change is not a renumber"
        banks = [pm.BankEntry(item.assigned, item.table, item.rank) for item in self.banks]
        if source is not None:
            rows = pm.rows_of(source)
            for row in range(0, self.layout.bank_rows, rows):
                assert self.layout.slot(bank, row) not in self.array, \
                    f"bank {bank} leaves {pm.TABLE_NAMES[source]} with an entry at row {row}"
            for item in banks:
                if item.assigned and item.table == source and item.rank > entry.rank:
                    item.rank -= 1
            banks[bank] = pm.BankEntry()

        kind = "leave"
        slides = []
        if dest is not None:
            per_bank = self.per_bank(dest)
            count = sum(1 for item in banks if item.assigned and item.table == dest)
            first, end = self.pool_of(dest, count * per_bank)
            low = -(-first // per_bank)
            high = end // per_bank
            if low <= high:
                new_rank = min(max(rank, low), high)
                kind = "clamp"
            else:
                held = first // per_bank
                up = first - held * per_bank
                down = (held + 1) * per_bank - end
                holder = next(index for index, item in enumerate(banks)
                              if item.assigned and item.table == dest and item.rank == held)
                if up <= down:
                    new_rank = held
                    slides = [(holder, index) for index in range(up)]
                    kind = "slide up"
                else:
                    new_rank = held + 1
                    slides = [(holder, index)
                              for index in range(per_bank - 1, end - held * per_bank - 1, -1)]
                    kind = "slide down"
                assert len(slides) <= per_bank // 2
            for item in banks:
                if item.assigned and item.table == dest and item.rank >= new_rank:
                    item.rank += 1
            banks[bank] = pm.BankEntry(True, dest, new_rank)

        # Switch, then the slides, then the renumber in the next cycle
        self.banks = banks
        self.update_geometry()
        await FallingEdge(dut.clk)
        dut.bankmap_plo_map.value = self.layout.pack_map(self.banks)
        for holder, index in slides:
            row = index * pm.rows_of(dest)
            src = self.layout.slot(holder, row)
            dst = self.layout.slot(bank, row)
            moved = self.array[src]
            self.set_slot(dst, moved)
            self.set_slot(src, None)
            self.hits[dst] = self.hits.pop(src, 0)
        grow = [dest] if dest is not None else []
        shrink = [source] if source is not None else []
        dropped = [drop] if drop is not None else []
        assert drop not in grow + shrink, "a dropped table is not renumbered"
        scanned = any(self.model.live_count(table) for table in grow + shrink + dropped)
        expected = pm.NUM_RULES + 1 + len(self.model.rules) if scanned else 1
        busy = await self.renumber(grow, shrink, dropped)
        assert busy == expected, f"renumber busy {busy} cycles, expected {expected}"
        if drop is not None:
            self.check_dropped(drop)
            await self.forget(drop)
        self.check_pool(f"bank {bank} {kind}")
        return kind, busy

    # DROPS
    async def drop_table(self, table):
        """Drop of a table as the command unit runs it for TABLE_MODE raw.

        The engine forgets the table's rules and bounds. The bench then does
        what software does with the raw table: it invalidates the rows and
        moves the banks out. Returns the forgotten ids and the busy cycles.
        """
        scanned = self.model.live_count(table) > 0
        expected = pm.NUM_RULES + 1 + len(self.model.rules) if scanned else 1
        busy = await self.renumber([], [], [table])
        assert busy == expected, f"drop busy {busy} cycles, expected {expected}"
        self.check_dropped(table)
        ids = await self.forget(table)
        self.check_pool(f"{pm.TABLE_NAMES[table]} dropped")
        return ids, busy

    def check_dropped(self, table):
        """The bounds went to zero at the pulse, and the table holds no rule."""
        index = table - pm.TBL_A4
        name = pm.TABLE_NAMES[table]
        for when, (firsts, ends) in (("at the pulse", self.pool_after_pulse),
                                     ("after the scan", self.pool_ports())):
            assert firsts[index] == 0 and ends[index] == 0, \
                f"{name} pool ({firsts[index]}, {ends[index]}) {when} of its drop"
        used = (int(self.dut.plo_cmd_table_used.value) >> index) & 1
        assert used == 0, f"{name} still used after its drop"

    async def forget(self, table):
        ids = self.model.drop(table)
        for slot in self.geometry[table].slots:
            self.set_slot(slot, None)
            self.hits.pop(slot, None)
        for bank in self.geometry[table].banks:
            self.banks[bank] = pm.BankEntry()
        self.update_geometry()
        await FallingEdge(self.dut.clk)
        self.dut.bankmap_plo_map.value = self.layout.pack_map(self.banks)
        return ids

    def pool_ports(self):
        dut = self.dut
        width = len(dut.plo_cmd_pool_first) // 2
        firsts = int(dut.plo_cmd_pool_first.value)
        ends = int(dut.plo_cmd_pool_end.value)
        return ([pm.field_of(firsts, index * width, width) for index in range(2)],
                [pm.field_of(ends, index * width, width) for index in range(2)])

    def check_pool(self, where):
        """Engine pool ports and the array against the rule set."""
        dut = self.dut
        width = len(dut.plo_cmd_pool_first) // 2
        firsts = int(dut.plo_cmd_pool_first.value)
        ends = int(dut.plo_cmd_pool_end.value)
        for table in pm.ACL_TABLES:
            index = table - pm.TBL_A4
            first, end = self.pool_of(table)
            seen = (pm.field_of(firsts, index * width, width), pm.field_of(ends, index * width, width))
            assert seen == (first, end), \
                f"{where}: {pm.TABLE_NAMES[table]} pool {seen}, expected {(first, end)}"
            for position, slot in enumerate(self.geometry[table].slots):
                entry = self.array.get(slot)
                free = first <= position < end
                assert (entry is None) == free, \
                    f"{where}: {pm.TABLE_NAMES[table]} position {position} " \
                    f"{'holds an entry in the pool' if entry else 'is free outside the pool'}"
                if entry is not None:
                    upper = self.model.rules[entry.owner].acl_class < pm.HALF_CLASSES
                    assert upper == (position < first), \
                        f"{where}: rule {entry.owner} at {position} on the wrong side of the pool"
            self.check_table(table, Record(None, None), where)

    # STIMULUS
    def take_id(self):
        return self.free_ids.pop()

    def random_rule_bits(self, table):
        # Two care bits in a four-bit window of every row, so that random
        # keys match several rules and every row holds its own pattern.
        rows = pm.rows_of(table)
        width = pm.key_width(table)
        value = 0
        mask = 0
        for row in range(rows):
            lo = width - pm.ROW_W * (row + 1)
            for bit in self.rng.sample(range(4), 2):
                mask |= 1 << (lo + bit)
                value |= self.rng.getrandbits(1) << (lo + bit)
        return value, mask

    def insert(self, table, acl_class, rule_id=None):
        if rule_id is None:
            rule_id = self.take_id()
        value, mask = self.random_rule_bits(table)
        return pm.Command(pm.OP_ACL_INSERT, table, rule_id, acl_class, value, mask,
                          self.rng.getrandbits(pm.AD_W))

    def delete(self, table, rule_id):
        return pm.Command(pm.OP_ACL_DELETE, table, rule_id)

    def query(self, table, rule_id, hit_clear=0):
        return pm.Command(pm.OP_HIT_QUERY, table, rule_id, hit_clear=hit_clear)

    def pack_command(self, command):
        x_rows, y_rows = pm.encode_rows(command.table, command.value, command.mask)
        if command.opcode != pm.OP_ACL_INSERT:
            x_rows = y_rows = [0] * pm.MAX_GROUP
        values = dict(opcode=command.opcode, table_id=command.table, acl_class=command.acl_class,
                      rule_id=command.rule_id, ad=command.ad, hit_clear=command.hit_clear,
                      x=self.layout.pack_rows(x_rows), y=self.layout.pack_rows(y_rows))
        return self.layout.pack(self.layout.cmd_fields, values)

    # PLACEMENT QUERIES
    def position_of_rule(self, rule_id):
        rule = self.model.rules[rule_id]
        slots = self.where.get(rule_id, set())
        assert len(slots) == 1
        return self.geometry[rule.table].position_of(next(iter(slots)))

    def class_by_position(self, table, acl_class):
        """Ids of a class's rules in table order"""
        found = []
        for slot in self.geometry[table].slots:
            entry = self.array.get(slot)
            if entry and self.model.rules[entry.owner].acl_class == acl_class:
                found.append(entry.owner)
        return found

    def hit_rule(self, rule_id):
        slots = sorted(self.where[rule_id])
        self.hits[self.rng.choice(slots)] = 1
        self.model.rules[rule_id].hit = True

    # COMMANDS
    async def execute(self, command):
        record = self.begin(command)
        self.request_state = "new"
        await with_timeout(self.done_event.wait(), COMMAND_TIMEOUT_NS, "ns")
        self.done_event.clear()
        if self.errors:
            raise AssertionError(self.errors[0])
        self.record = None
        return record

    async def run_all(self, commands):
        return [await self.execute(command) for command in commands]

    def begin(self, command):
        outcome = self.model.expect(command)
        record = Record(command, outcome)
        if outcome.kind == "insert":
            record.moves = self.model.moves_between(command.table, command.acl_class)
        elif outcome.kind == "delete":
            rule = self.model.rules[command.rule_id]
            peers = self.class_by_position(command.table, rule.acl_class)
            pool_side = peers[-1] if rule.acl_class < pm.HALF_CLASSES else peers[0]
            record.moves = self.model.moves_between(command.table, rule.acl_class) \
                + int(pool_side != command.rule_id)
        self.record = record
        return record

    def finish(self, result_word, stamped):
        record = self.record
        command = record.command
        result = self.layout.unpack(self.layout.result_fields, result_word)
        record.result = result
        record.stamped = stamped
        where = f"{command}"
        counts = Counter(record.ops)
        if record.squashed_at is not None:
            # The engine runs on and reports success; the command unit fails it.
            assert result["status"] == pm.ST_OK, f"{where}: status {result}"
            moves = counts[pm.SOP_MOVE]
            assert result["moves"] == moves == record.moves, f"{where}: moves {result['moves']}"
            expected_ops = 2 * moves + 1 + int(record.outcome.kind == "delete" and moves > 0)
            assert len(record.ops) == expected_ops, f"{where}: {len(record.ops)} operations"
            self.stats["squashed"] += 1
            return
        if record.failed_check is not None:
            bank, row = self.layout.slot_parts(record.failed_check)
            assert result["status"] == pm.ST_SHADOW_ERROR, f"{where}: status {result}"
            assert result["detail"] == (bank << 8) | row, f"{where}: detail {result['detail']:#x}"
            assert record.writes == 0
            assert stamped == 1 and result["commit_seq"] == record.failed_stamp, \
                f"{where}: commit_seq {result['commit_seq']} after a failed check at " \
                f"{record.failed_stamp}"
            assert result["moves"] == 0 and result["hit"] == 0
            self.stats["shadow_error"] += 1
            return
        outcome = record.outcome
        assert result["status"] == outcome.status, \
            f"{where}: status {result['status']}, expected {outcome.status}"
        assert result["detail"] == outcome.detail, f"{where}: detail {result['detail']}"
        self.stats[f"status_{outcome.status}"] += 1
        if outcome.status != pm.ST_OK:
            assert not record.ops, f"{where}: failed command issued {len(record.ops)} operations"
            assert stamped == 0, f"{where}: failed command stamped"
            assert result["moves"] == 0 and result["hit"] == 0
            return
        assert record.commit_index is not None, f"{where}: no commit"
        assert stamped == 1, f"{where}: result not stamped"
        assert result["commit_seq"] == record.commit_stamp, \
            f"{where}: commit_seq {result['commit_seq']}, commit stamped {record.commit_stamp}"
        moves = counts[pm.SOP_MOVE]
        assert result["moves"] == moves == record.moves, \
            f"{where}: moves reported {result['moves']}, issued {moves}, expected {record.moves}"
        limit = pm.MAX_INSERT_MOVES if outcome.kind == "insert" else pm.MAX_DELETE_MOVES
        assert moves <= limit
        expected_ops = {"insert": 2 * moves + 1, "delete": 2 * moves + 1 + int(moves > 0),
                        "replace": 1, "query": 1}[outcome.kind]
        assert len(record.ops) == expected_ops, \
            f"{where}: {len(record.ops)} operations, expected {expected_ops}"
        assert counts[pm.SOP_CHECK] == moves
        if outcome.kind == "query":
            assert result["hit"] == record.reported_hit, f"{where}: hit {result['hit']}"
        else:
            assert result["hit"] == 0
        cycles = record.commit_cycle - record.accept_cycle
        kind = outcome.kind
        if kind not in self.worst or cycles > self.worst[kind][0]:
            self.worst[kind] = (cycles, moves, str(command))
        done = self.cycle - record.accept_cycle
        self.worst_done[kind] = max(self.worst_done.get(kind, 0), done)
        self.stats[kind] += 1
        self.stats["max_moves_" + kind] = max(self.stats["max_moves_" + kind], moves)

    def check_used(self):
        used = int(self.dut.plo_cmd_table_used.value)
        for table in pm.ACL_TABLES:
            bit = (used >> (table - pm.TBL_A4)) & 1
            assert bit == int(self.model.live_count(table) > 0), \
                f"{pm.TABLE_NAMES[table]} used {bit} with {self.model.live_count(table)} rules"

    # RESPONDER
    # Every step runs at the falling edge and drives the inputs for the
    # rising edge ahead, whose number is self.cycle.
    async def run(self):
        dut = self.dut
        rng = self.rng
        pending = deque()  # answers in issue order: cycle, word, kind, failed
        last_answer = 0
        op_since = None  # cycle the operation on the port first appeared
        held = False
        while True:
            await FallingEdge(dut.clk)
            self.cycle += 1
            try:
                # Request
                if self.request_state == "accepted":
                    dut.cmd_plo_req_valid.value = 0
                    self.request_state = None
                if self.request_state == "new":
                    dut.cmd_plo_req.value = self.pack_command(self.record.command)
                    dut.cmd_plo_req_valid.value = 1
                    self.request_state = "driven"
                if self.request_state == "driven" and int(dut.plo_cmd_req_ready.value):
                    self.record.accept_cycle = self.cycle
                    self.request_state = "accepted"

                # Response
                if pending and pending[0][0] == self.cycle:
                    _, word, kind, failed = pending.popleft()
                    dut.cmd_plo_resp.value = word
                    dut.cmd_plo_resp_valid.value = 1
                    if kind == pm.SOP_CHECK:
                        self.record.checks_answered += 1
                        if failed and self.record.failure_seen is None:
                            self.record.failure_seen = self.cycle
                else:
                    dut.cmd_plo_resp_valid.value = 0

                # Operation
                valid = int(dut.plo_cmd_op_valid.value)
                if valid and not held:
                    op_since = self.cycle
                ready = int(rng.random() < self.ready_rate)
                dut.cmd_plo_op_ready.value = ready
                held = bool(valid and not ready)
                if ready and valid:
                    assert len(pending) < MAX_IN_FLIGHT, f"{len(pending) + 1} operations in flight"
                    self.most_in_flight = max(self.most_in_flight, len(pending) + 1)
                    op = self.layout.unpack(self.layout.op_fields, int(dut.plo_cmd_op.value))
                    response = self.apply_op(op, op_since)
                    last_answer = max(self.cycle + rng.randint(*self.resp_delay), last_answer + 1)
                    if self.record.commit_cycle is None and self.record.commit_index is not None:
                        self.record.commit_cycle = last_answer
                        self.record.commit_stamp = response["stamp"]
                    failed = response["status"] == pm.SOP_SHADOW_ERR
                    if failed and self.record.failed_stamp is None:
                        self.record.failed_stamp = response["stamp"]
                    pending.append((last_answer, self.layout.pack(self.layout.resp_fields, response),
                                    op["op"], failed))

                # Completion
                if int(dut.plo_cmd_done.value):
                    assert self.record is not None and self.record.accept_cycle is not None, \
                        "done with no request"
                    assert self.record.result is None, "second done for one request"
                    assert not pending, f"done with {len(pending)} operations unanswered"
                    self.finish(int(dut.plo_cmd_result.value),
                                int(dut.plo_cmd_result_stamped.value))
                    self.check_used()
                    self.done_event.set()
            except AssertionError as error:
                self.errors.append(str(error))
                self.done_event.set()
                raise

            # Lookups between operations
            if rng.random() < self.lookup_rate:
                self.seq = (self.seq + 1) & ((1 << pm.SEQ_W) - 1)
            if self.hit_rate and rng.random() < self.hit_rate and self.where:
                self.hit_rule(rng.choice(list(self.where)))

    def set_slot(self, slot, entry):
        old = self.array.get(slot)
        if old is not None:
            self.where[old.owner].discard(slot)
            if not self.where[old.owner]:
                del self.where[old.owner]
        if entry is None:
            self.array.pop(slot, None)
        else:
            self.array[slot] = entry
            self.where.setdefault(entry.owner, set()).add(slot)

    def apply_op(self, op, op_since):
        record = self.record
        assert record is not None and record.accept_cycle is not None, "operation with no request"
        command = record.command
        table = command.table
        geometry = self.geometry[table]
        kind = op["op"]
        record.ops.append(kind)
        name = pm.SOP_NAMES.get(kind)
        where = f"{command}: operation {len(record.ops)}"
        assert name is not None, f"{where}: unexpected code {kind}"
        where += f" ({name})"
        assert record.outcome.status == pm.ST_OK, f"{where}: the command should issue nothing"
        # A CHECK already on the port when another fails may still go, but
        # nothing new may follow the failure and no write may follow a CHECK
        # whose answer is still out.
        if record.failure_seen is not None:
            assert op_since <= record.failure_seen, \
                f"{where}: issued in cycle {op_since}, after the failed CHECK in {record.failure_seen}"
        if kind != pm.SOP_CHECK:
            assert record.failed_check is None, f"{where}: write after a failed CHECK"
            checks = record.ops.count(pm.SOP_CHECK)
            assert record.checks_answered == checks, \
                f"{where}: write with {checks - record.checks_answered} CHECKs unanswered"
        assert op["width_log2"] == pm.WIDTH_LOG2[table], f"{where}: width {op['width_log2']}"

        # Behind a MOVE whose source failed, the writer writes nothing.
        if record.squashed_at is not None:
            return dict(status=pm.SOP_SKIPPED, stamp=self.seq)
        if kind == pm.SOP_MOVE and op["src"] in self.move_poisoned:
            record.squashed_at = len(record.ops)
            return dict(status=pm.SOP_SHADOW_ERR, stamp=self.seq, err_slot=op["src"])

        def position(slot, what):
            found = geometry.position_of(slot)
            assert found is not None, f"{where}: {what} {slot:#x} is no entry of the table"
            return found

        response = dict(status=pm.SOP_OK, stamp=self.seq)
        dst = op["dst"]
        src = op["src"]
        if kind == pm.SOP_CHECK:
            assert record.outcome.kind in ("insert", "delete"), f"{where}: not expected"
            assert record.writes == 0, f"{where}: CHECK after a write"
            position(src, "source")
            entry = self.array.get(src)
            assert entry is not None, f"{where}: CHECK of an empty slot"
            record.checked.add(src)
            if src in self.poisoned:
                response.update(status=pm.SOP_SHADOW_ERR, err_slot=src)
                if record.failed_check is None:
                    record.failed_check = src
            else:
                response["owner"] = entry.owner
            return response

        record.writes += 1
        position(dst, "destination")
        old = self.array.get(dst)
        others = sorted(self.where[old.owner] - {dst}) if old is not None else []
        retire = bool(others)
        assert op["retire_moved"] == int(retire), f"{where}: retire_moved {op['retire_moved']}"
        if retire:
            assert len(others) == 1
            assert op["moved_to"] == others[0], \
                f"{where}: moved_to {op['moved_to']:#x}, copy at {others[0]:#x}"
            if kind != pm.SOP_HIT_QUERY:
                self.hits[others[0]] = self.hits.get(others[0], 0) | self.hits.get(dst, 0)

        if kind == pm.SOP_MOVE:
            assert record.outcome.kind in ("insert", "delete"), f"{where}: not expected"
            assert record.commit_index is not None or record.outcome.kind == "insert", \
                f"{where}: a delete moves only after its commit"
            assert src in record.checked, f"{where}: source {src:#x} was never checked"
            position(src, "source")
            entry = self.array.get(src)
            assert entry is not None, f"{where}: MOVE from an empty slot"
            assert len(self.where[entry.owner]) == 1, f"{where}: source is a stale copy"
            assert old is None or retire, f"{where}: overwrites rule {old.owner}"
            self.set_slot(dst, Stored(entry.owner, entry.x, entry.y, entry.ad))
            self.hits[dst] = 0
            record.last_move = (src, dst, entry.owner)
        elif kind == pm.SOP_WRITE:
            assert record.outcome.kind in ("insert", "replace"), f"{where}: not expected"
            assert record.commit_index is None, f"{where}: second commit"
            x_rows, y_rows = pm.encode_rows(table, command.value, command.mask)
            rows = pm.rows_of(table)
            op_x = self.layout.unpack_rows(op["x"])
            op_y = self.layout.unpack_rows(op["y"])
            assert op["valid"] == (1 << rows) - 1, f"{where}: valid {op['valid']:#x}"
            assert op_x[:rows] == x_rows[:rows] and op_y[:rows] == y_rows[:rows], \
                f"{where}: key rows differ"
            assert op["ad"] == command.ad and op["owner"] == command.rule_id, \
                f"{where}: action or owner differs"
            if record.outcome.kind == "replace":
                assert old is not None and old.owner == command.rule_id and not retire, \
                    f"{where}: replace writes elsewhere"
            else:
                assert old is None or retire, f"{where}: overwrites rule {old.owner}"
                if record.moves:
                    assert record.last_move and dst == record.last_move[0], \
                        f"{where}: commit is not the last source"
            self.set_slot(dst, Stored(command.rule_id, pm.join_rows(table, x_rows),
                                      pm.join_rows(table, y_rows), command.ad))
            self.hits[dst] = 0
            self.commit(record)
        elif kind == pm.SOP_INVALIDATE:
            assert record.outcome.kind == "delete", f"{where}: not expected"
            assert old is not None, f"{where}: slot already empty"
            if record.commit_index is None:
                assert old.owner == command.rule_id and not retire, \
                    f"{where}: commit invalidates rule {old.owner}"
                self.commit(record)
            else:
                assert retire and record.last_move and dst == record.last_move[0], \
                    f"{where}: final INVALIDATE is not the last source"
            self.set_slot(dst, None)
            self.hits[dst] = 0
        elif kind == pm.SOP_HIT_QUERY:
            assert record.outcome.kind == "query", f"{where}: not expected"
            assert old is not None and old.owner == command.rule_id and not retire, \
                f"{where}: query of another slot"
            assert op["hit_clear"] == command.hit_clear
            bit = self.hits.get(dst, 0)
            rule = self.model.rules[command.rule_id]
            assert bit == int(rule.hit), f"{where}: slot hit {bit}, rule hit {int(rule.hit)}"
            response["hit"] = bit
            record.reported_hit = bit
            if command.hit_clear:
                self.hits[dst] = 0
                rule.hit = False
            self.commit(record)
        else:
            raise AssertionError(f"{where}: unexpected")
        self.check_table(table, record, where)
        return response

    def commit(self, record):
        record.commit_index = len(record.ops) - 1
        self.model.commit(record.command, record.outcome)

    # TABLE CHECKS
    def check_table(self, table, record, where):
        geometry = self.geometry[table]
        expected = self.model.table_rules(table)
        stale = None
        if record.last_move is not None:
            source, _, owner = record.last_move
            if len(self.where.get(owner, ())) == 2:
                stale = source
        seen = Counter()
        last_class = -1
        for position, slot in enumerate(geometry.slots):
            entry = self.array.get(slot)
            if entry is None:
                continue
            rule = expected.get(entry.owner)
            assert rule is not None, f"{where}: rule {entry.owner} at {position} is not live"
            assert (entry.x, entry.y, entry.ad) == (rule.x_word, rule.y_word, rule.ad), \
                f"{where}: rule {entry.owner} at {position} holds other contents"
            seen[entry.owner] += 1
            if slot == stale:
                continue
            assert rule.acl_class >= last_class, \
                f"{where}: class {rule.acl_class} at {position} after class {last_class}"
            last_class = rule.acl_class
        for owner, copies in seen.items():
            if copies > 1:
                assert copies == 2 and stale is not None and owner == record.last_move[2], \
                    f"{where}: rule {owner} held {copies} times"
        missing = set(expected) - set(seen)
        assert not missing, f"{where}: rules {sorted(missing)[:8]} lost"
        if self.answer_checks:
            self.check_answer(table, geometry, expected, where)

    def check_answer(self, table, geometry, expected, where):
        width = pm.key_width(table)
        if expected:
            pattern = self.rng.choice(list(expected.values()))
            key = pattern.value | (self.rng.getrandbits(width) & ~pattern.mask)
        else:
            key = self.rng.getrandbits(width)
        best = self.model.best_class(table, key)
        answer = None
        for slot in geometry.slots:
            entry = self.array.get(slot)
            if entry is not None and pm.stored_matches(entry.x, entry.y, key, width):
                answer = entry
                break
        if best is None:
            assert answer is None, f"{where}: array answers rule {answer.owner}, model misses"
        else:
            assert answer is not None, f"{where}: array misses, model answers class {best}"
            got = expected[answer.owner].acl_class
            assert got == best, f"{where}: array answers class {got}, model class {best}"
