import copy
import random
from collections import Counter, deque
from dataclasses import dataclass, field
from types import SimpleNamespace

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import Event, FallingEdge

import cao_model as cm
from placement.cao import HARDWARE, Prefix, RouteTable

CLOCK_NS = 2.5
COMMAND_CYCLES = 4000  # from the request to done, idle and ready again
MAX_IN_FLIGHT = 8  # the writer model holds ready low with this many answers due
FULL_CHECK_ENTRIES = 300  # whole-table order check after every operation up to this size
RENUMBER_CYCLES = 20000  # longest renumber scan waited for


@dataclass
class Stored:
    table: int
    prefix: Prefix
    owner: int
    x: list
    y: list
    ad: int


@dataclass
class Rule:
    ad: int
    x: list
    y: list
    hit: bool = False


@dataclass
class Record:
    """One command as the slot writer saw it."""

    command: cm.Command
    status: int
    kind: str  # insert, rewrite, delete, query or none
    expected: list = field(default_factory=list)  # model operations, positions
    hops: int = 0
    lapse: str = None
    poison: int = None  # slot whose CHECK answers uncorrectable
    poison_after_commit: bool = False
    poison_own: bool = False  # the deleted route's own slot, which never fails a delete
    squash_move: int = None  # this MOVE fails in the writer and every later operation is skipped
    squashed: bool = False
    hop_source: int = None  # slot of the hop's mover, the only CHECK after a delete's commit
    late_checks: int = 0
    detail: int = 0
    present_cycle: int = None
    accept_cycle: int = None
    ops: list = field(default_factory=list)
    matched: int = 0
    checked: set = field(default_factory=set)
    writes: int = 0
    failed_check: int = None
    failed_stamp: int = None
    failure_seen: int = None
    checks_answered: int = 0
    last_move: tuple = None  # source, destination, trie key
    commit_index: int = None
    commit_cycle: int = None
    commit_stamp: int = None
    reported_hit: int = 0
    result: dict = None
    stamped: int = None
    done_cycle: int = None

    @property
    def moves(self):
        return sum(1 for op in self.expected if op.kind == "MOVE")

    def __str__(self):
        return str(self.command)


class CaoBench:
    # The slot writer is a Python responder that keeps the array. The
    # expected operations come from the placement model in hardware mode.

    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.layout = cm.Layout(len(dut.bankmap_cao_map), len(dut.cao_cmd_op))
        assert len(dut.cmd_cao_req) == self.layout.width(self.layout.cmd_fields), \
            f"engine_cmd_t is {len(dut.cmd_cao_req)} bits, the bench packs " \
            f"{self.layout.width(self.layout.cmd_fields)}"
        assert len(dut.cao_cmd_result) == self.layout.width(self.layout.result_fields)
        assert len(dut.cmd_cao_resp) == self.layout.width(self.layout.resp_fields)
        self.banks = [cm.BankEntry() for _ in range(self.layout.num_banks)]
        self.geometry = {}
        self.models = {}
        self.rules = {}

        # Responder knobs
        self.ready_rate = 0.8
        self.resp_delay = (1, 5)
        self.lookup_rate = 0.5
        self.hit_rate = 0.05
        self.answer_checks = True
        self.full_check_every = 1  # commands between whole-table checks at the end
        self.finished = 0

        self.array = {}  # slot -> Stored
        self.where = {}  # (table, trie key) -> slots holding it
        self.owners = {}  # owner -> (table, trie key) of live routes
        self.hits = {}
        self.cycle = 0
        self.seq = 0
        self.record = None
        self.request_state = None
        self.done_event = Event()
        self.errors = []
        self.worst = {}
        self.stats = Counter()
        self.lapses = Counter()
        self.most_in_flight = 0
        self.scan_cycles = []  # busy cycles of every renumber
        self.loop = None
        self.reset_state()

    def reset_state(self):
        self.banks = [cm.BankEntry() for _ in range(self.layout.num_banks)]
        self.array = {}
        self.where = {}
        self.owners = {}
        self.hits = {}
        self.record = None
        self.previous = None
        self.request_state = None
        for table in cm.ROUTE_TABLES:
            self.geometry[table] = cm.TableGeometry(self.layout, self.banks, table)
            self.models[table] = RouteTable(cm.ROUTE_TRIE_W, 0, **HARDWARE)
            self.rules[table] = {}

    # SET-UP
    async def start(self):
        cocotb.start_soon(Clock(self.dut.clk, CLOCK_NS, unit="ns").start())
        await self.reset()

    async def reset(self, cycles=3):
        dut = self.dut
        if self.loop is not None:
            self.loop.cancel()
            self.loop = None
        dut.rst_n.value = 0
        dut.cmd_cao_req_valid.value = 0
        dut.cmd_cao_req.value = 0
        dut.cmd_cao_op_ready.value = 0
        dut.cmd_cao_resp_valid.value = 0
        dut.cmd_cao_resp.value = 0
        dut.cmd_cao_renumber_valid.value = 0
        dut.cmd_cao_renumber.value = 0
        self.reset_state()
        dut.bankmap_cao_map.value = self.layout.pack_map(self.banks)
        self.done_event.clear()
        for _ in range(cycles):
            await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        for _ in range(COMMAND_CYCLES):
            await FallingEdge(dut.clk)
            if int(dut.cao_cmd_req_ready.value) and int(dut.cao_cmd_idle.value):
                break
        else:
            raise AssertionError(f"not ready and idle {COMMAND_CYCLES} cycles after reset")
        assert int(dut.cao_cmd_table_used.value) == 0
        self.loop = cocotb.start_soon(self.run())

    async def assign_banks(self, assignment, same_cycle=True):
        """assignment: bank -> (table, rank), any table of the block. A route table whose
        banks change holds no route, and every bank it gains or loses is one renumber."""
        dut = self.dut
        old = {table: list(self.geometry[table].banks) for table in cm.ROUTE_TABLES}
        self.banks = [cm.BankEntry() for _ in range(self.layout.num_banks)]
        for bank, (table, rank) in assignment.items():
            self.banks[bank] = cm.BankEntry(True, table, rank)
        steps = {}
        for table in cm.ROUTE_TABLES:
            geometry = cm.TableGeometry(self.layout, self.banks, table)
            if geometry.banks != old[table]:
                assert not self.rules[table], "bank change in a route table that holds routes"
                steps[table] = len(geometry.banks) - len(old[table])
                self.geometry[table] = geometry
                self.models[table] = RouteTable(cm.ROUTE_TRIE_W, geometry.capacity, **HARDWARE)
        await FallingEdge(dut.clk)
        dut.bankmap_cao_map.value = self.layout.pack_map(self.banks)
        if not same_cycle:
            await FallingEdge(dut.clk)
        while any(steps.values()):
            en = sum(1 << table for table, step in steps.items() if step)
            grow = sum(1 << table for table, step in steps.items() if step > 0)
            await self.renumber(en, grow, wait=False)
            steps = {table: step - (step > 0) + (step < 0) for table, step in steps.items()}
        await FallingEdge(dut.clk)
        self.check_used()
        self.check_pools()

    async def renumber(self, en, grow, wait=True, drop=0):
        """One renumber pulse with the engine idle, then the busy time of the scan."""
        dut = self.dut
        if wait:
            await FallingEdge(dut.clk)
        assert int(dut.cao_cmd_idle.value) and int(dut.cao_cmd_req_ready.value), \
            "renumber while the engine is busy"
        dut.cmd_cao_renumber.value = (drop << 4) | (en << 2) | grow
        dut.cmd_cao_renumber_valid.value = 1
        await FallingEdge(dut.clk)
        dut.cmd_cao_renumber_valid.value = 0
        dut.cmd_cao_renumber.value = 0
        cycles = 0
        while int(dut.cao_cmd_renumber_busy.value):
            assert not int(dut.cao_cmd_idle.value) and not int(dut.cao_cmd_req_ready.value), \
                "idle or ready during a renumber"
            cycles += 1
            assert cycles <= RENUMBER_CYCLES, f"renumber busy for {cycles} cycles"
            await FallingEdge(dut.clk)
        assert cycles >= 1, "no busy cycle after the renumber pulse"
        self.scan_cycles.append(cycles)
        return cycles

    def check_pools(self):
        width = len(self.dut.cao_cmd_pool_end) // 2
        firsts = int(self.dut.cao_cmd_pool_first.value)
        ends = int(self.dut.cao_cmd_pool_end.value)
        for table in cm.ROUTE_TABLES:
            seen = (cm.field_of(firsts, width * table, width), cm.field_of(ends, width * table, width))
            assert seen == self.pool(table), \
                f"{cm.TABLE_NAMES[table]} pool [{seen[0]}, {seen[1]}), model {list(self.pool(table))}"

    # BANK MOVES
    def empty_banks(self, table):
        """Banks of a route table that lie wholly in its pool"""
        geometry = self.geometry[table]
        pool_first, pool_end = self.pool(table)
        return [bank for rank, bank in enumerate(geometry.banks)
                if pool_first <= rank * geometry.per_bank and (rank + 1) * geometry.per_bank <= pool_end]

    async def bank_move(self, bank, dest, rank=0, drop=None):
        """BANK_MOVE of an empty bank to table dest, or None to leave its table: the rank
        rule and slides of a managed destination, the map switch, then one renumber.
        drop: a route table that the same pulse forgets, and that the bank may leave."""
        layout = self.layout
        entry = self.banks[bank]
        source = entry.table if entry.assigned else None
        assert source != dest
        if drop is not None:
            assert dest != drop
            self.forget(drop)
        assert not any(layout.slot(bank, row) in self.array for row in range(layout.bank_rows)), \
            f"bank {bank} holds entries"
        if source in cm.ROUTE_TABLES and source != drop:
            assert bank in self.empty_banks(source), f"bank {bank} is not wholly in the pool"
        banks = [cm.BankEntry(b.assigned, b.table, b.rank) for b in self.banks]

        # Leave
        if source is not None:
            for other in banks:
                if other.assigned and other.table == source and other.rank > entry.rank:
                    other.rank -= 1
            banks[bank] = cm.BankEntry()

        # Join, with the slides of a pool that lies inside one bank
        slides = []
        if dest is not None:
            count = sum(1 for other in banks if other.assigned and other.table == dest)
            rank = min(rank, count)
            if dest in cm.ROUTE_TABLES:
                geometry = self.geometry[dest]
                per_bank = geometry.per_bank
                pool_first, pool_end = self.pool(dest)
                low = -(-pool_first // per_bank)
                high = pool_end // per_bank
                if low <= high:
                    rank = max(low, min(rank, high))
                else:
                    first_rank = pool_first // per_bank
                    holder = geometry.banks[first_rank]
                    up = pool_first - first_rank * per_bank
                    down = (first_rank + 1) * per_bank - pool_end
                    if up <= down:
                        rank = first_rank
                        indices = range(up)
                    else:
                        rank = first_rank + 1
                        indices = range(per_bank - 1, pool_end - first_rank * per_bank - 1, -1)
                    slides = [(layout.slot(holder, index << geometry.width_log2),
                               layout.slot(bank, index << geometry.width_log2)) for index in indices]
            for other in banks:
                if other.assigned and other.table == dest and other.rank >= rank:
                    other.rank += 1
            banks[bank] = cm.BankEntry(True, dest, rank)

        # Switch, slides, then the engine renumbers
        for src, dst in slides:
            self.set_slot(dst, self.array[src])
            self.hits[dst] = self.hits.pop(src, 0)
            self.set_slot(src, None)
        self.stats["slides"] += len(slides)
        self.banks = banks
        changed = {table: (1 if table == dest else -1) for table in (source, dest)
                   if table in cm.ROUTE_TABLES and table != drop}
        for table, sign in changed.items():
            self.renumber_model(table, sign)
        await FallingEdge(self.dut.clk)
        self.dut.bankmap_cao_map.value = layout.pack_map(self.banks)
        if changed or drop is not None:
            en = sum(1 << table for table in changed)
            grow = sum(1 << table for table, sign in changed.items() if sign > 0)
            await self.renumber(en, grow, drop=0 if drop is None else 1 << drop)
        await FallingEdge(self.dut.clk)
        self.check_used()
        self.check_pools()
        for table in changed:
            self.check_table(table, SimpleNamespace(last_move=None), "after the bank move", full=True)
        self.check_store()
        return len(slides)

    # DROP
    def forget(self, table):
        """The bench's side of a drop: the table holds no route and owns no bank in the
        engine. Software invalidates its rows, here at once in the writer's array."""
        for slot in self.geometry[table].slots:
            self.set_slot(slot, None)
            self.hits.pop(slot, None)
        for owner, (owner_table, _) in list(self.owners.items()):
            if owner_table == table:
                del self.owners[owner]
        self.rules[table] = {}
        self.models[table] = RouteTable(cm.ROUTE_TRIE_W, 0, **HARDWARE)
        self.geometry[table] = cm.TableGeometry(self.layout, [], table)

    async def unmap(self, table):
        """Takes every bank of a forgotten table out of the map stub, with no renumber."""
        self.banks = [cm.BankEntry() if entry.assigned and entry.table == table else entry
                      for entry in self.banks]
        await FallingEdge(self.dut.clk)
        self.dut.bankmap_cao_map.value = self.layout.pack_map(self.banks)

    async def drop(self, *tables):
        """One renumber pulse that forgets the tables, their banks still in the map, then the
        banks out of the map stub."""
        for table in tables:
            self.forget(table)
        cycles = await self.renumber(0, 0, drop=sum(1 << table for table in tables))
        for table in tables:
            await self.unmap(table)
        await FallingEdge(self.dut.clk)
        self.check_used()
        self.check_pools()
        self.check_store()
        self.check_free_list()
        return cycles

    def node_fields(self):
        layout = self.layout
        rows = layout.num_banks * layout.bank_rows
        pos_w = cm.clog2(rows + 1)
        node_w = cm.clog2(2 * rows)
        len_w = cm.clog2(cm.ROUTE_TRIE_W + 1)
        chain_w = cm.clog2(cm.V6_ADDR_W + 2)
        summary = [("valid", 1), ("node", node_w), ("wt", chain_w), ("wt_ptr", node_w),
                   ("hcld_ptr", node_w), ("hcld_pos", pos_w)]
        summary_w = layout.width(summary)
        fields = [("table_r6", 1), ("key", cm.ROUTE_TRIE_W), ("len", len_w), ("is_prefix", 1),
                  ("pos", pos_w), ("child1", summary_w), ("child0", summary_w)]
        return fields, summary

    def read_node(self, node):
        """One record of the node store, with its children unpacked"""
        fields, summary = self.node_fields()
        memory = self.dut.u_seq.u_trie.u_nodes.g_flops.mem
        record = self.layout.unpack(fields, int(memory[node].value))
        children = [self.layout.unpack(summary, record[f"child{side}"]) for side in (0, 1)]
        return record, children

    def live_counts(self):
        """The trie's own live node count of each table"""
        word = int(self.dut.u_seq.u_trie.live_nodes_q.value)
        width = len(self.dut.u_seq.u_trie.live_nodes_q) // 2
        return [cm.field_of(word, width * table, width) for table in cm.ROUTE_TABLES]

    def check_free_list(self):
        """The free list from its head: only free nodes below the bump pointer, each once, and
        with the live nodes every node ever handed out. Returns its length."""
        trie = self.dut.u_seq.u_trie
        bump = int(trie.bump_q.value)
        valid = int(trie.free_valid_q.value)
        node = int(trie.free_head_q.value)
        seen = set()
        while valid:
            assert node < bump and node not in seen, \
                f"free list reaches node {node} {'twice' if node in seen else f'at or past bump {bump}'}"
            seen.add(node)
            record, children = self.read_node(node)
            assert not record["is_prefix"] and not children[1]["valid"], f"free list holds live node {node}"
            valid, node = children[0]["valid"], children[0]["node"]
        live = self.live_counts()
        assert len(seen) + sum(live) == bump, \
            f"free list of {len(seen)} and live nodes {live} against bump pointer {bump}"
        self.stats["free_list_checks"] += 1
        return len(seen)

    def check_store(self):
        """Every live node of the trie store against the model's trie: the table, the position
        of a prefix and the highest position under each child. The live nodes of each table are
        the model's prefixes and branch points, as many as the trie counts."""
        trie = self.dut.u_seq.u_trie
        live = Counter()
        for node in range(int(trie.bump_q.value)):
            record, children = self.read_node(node)
            if not record["is_prefix"] and not children[1]["valid"]:
                continue
            table = record["table_r6"]
            live[table] += 1
            key = cm.Prefix(record["key"] >> (cm.ROUTE_TRIE_W - record["len"]), record["len"])
            where = f"node {node} ({cm.TABLE_NAMES[table]} key {key})"
            model = self.models[table].trie.node(key)
            assert model is not None, f"{where}: not in the model's trie"
            assert record["is_prefix"] == int(model.is_prefix), f"{where}: is_prefix {record['is_prefix']}"
            if model.is_prefix:
                assert record["pos"] == model.slot, f"{where}: pos {record['pos']}, model {model.slot}"
            for side, child in enumerate(children):
                expected = model.right if side else model.left
                assert child["valid"] == int(expected is not None), f"{where}: child {side} valid"
                if expected is not None:
                    assert child["hcld_pos"] == expected.hcld_slot, \
                        f"{where}: child {side} hcld_pos {child['hcld_pos']}, model {expected.hcld_slot}"
        counts = self.live_counts()
        for table in cm.ROUTE_TABLES:
            nodes = sum(1 for node in self.models[table].trie.nodes.values()
                        if node.is_prefix or (node.left is not None and node.right is not None))
            assert live[table] == nodes == counts[table], \
                f"{cm.TABLE_NAMES[table]}: {live[table]} live nodes in the store, trie count " \
                f"{counts[table]}, model {nodes}"
        self.stats["store_checks"] += 1

    def renumber_model(self, table, sign):
        """Positions from the pool end on move by one bank, and the array must agree."""
        model = self.models[table]
        geometry = cm.TableGeometry(self.layout, self.banks, table)
        step = sign * geometry.per_bank
        slots = [None] * geometry.capacity
        for position, entry in enumerate(model.array.slots):
            if entry is not None:
                slots[position + step if position >= model.pool_end else position] = entry
        for position, entry in enumerate(slots):
            held = self.array.get(geometry.slot_of(position))
            name = None if entry is None else cm.name_of(table, entry.prefix)
            assert (held is None) == (entry is None) and (held is None or held.prefix == entry.prefix), \
                f"{cm.TABLE_NAMES[table]} position {position} holds " \
                f"{None if held is None else cm.name_of(table, held.prefix)} after the bank move, " \
                f"renumbered model {name}"
        self.geometry[table] = geometry
        self.models[table] = RouteTable.from_state(cm.ROUTE_TRIE_W, slots, model.pool_first,
                                                   model.pool_end + step, **HARDWARE)

    def capacity(self, table):
        return self.geometry[table].capacity

    # STIMULUS
    def insert(self, route, ad=None):
        if ad is None:
            ad = self.rng.getrandbits(cm.CNT_ID_W) << cm.AD_DATA_W | self.rng.getrandbits(cm.NEXT_HOP_W)
        return cm.Command(cm.OP_ROUTE_INSERT, route, ad)

    def delete(self, route):
        return cm.Command(cm.OP_ROUTE_DELETE, route)

    def query(self, route, hit_clear=0):
        return cm.Command(cm.OP_HIT_QUERY, route, hit_clear=hit_clear)

    def pack_command(self, command):
        route = command.route
        values = dict(opcode=command.opcode, table_id=route.table, prefix_len=route.length,
                      route_key=route.route_key(), hit_clear=command.hit_clear)
        if command.opcode == cm.OP_ROUTE_INSERT:
            x_rows, y_rows = route.rows()
            values.update(ad=command.ad, x=self.layout.pack_rows(x_rows),
                          y=self.layout.pack_rows(y_rows))
        return self.layout.pack(self.layout.cmd_fields, values)

    # QUERIES
    def live(self, table):
        return [cm.name_of(table, prefix) for prefix in self.rules[table]]

    def position_of(self, route):
        slots = self.where.get((route.table, route.trie_key()), set())
        assert len(slots) == 1, f"{route} held in {len(slots)} slots"
        return self.geometry[route.table].position_of(next(iter(slots)))

    def route_at(self, table, position):
        entry = self.array.get(self.geometry[table].slot_of(position))
        return None if entry is None else cm.name_of(table, entry.prefix)

    def pool(self, table):
        model = self.models[table]
        return model.pool_first, model.pool_end

    def hit_route(self, route):
        key = route.trie_key()
        slots = sorted(self.where[(route.table, key)])
        self.hits[self.rng.choice(slots)] = 1
        self.rules[route.table][key].hit = True

    # COMMANDS
    async def execute(self, command, poison=None, squash=None):
        """poison: ("position", p) fails the CHECK of position p before the commit, "own" that
        of the route a delete removes,
        ("move", i) that of the i-th move source, "hop" the CHECK of the hop's mover.
        squash: index of a MOVE that fails in the writer, after which every operation of the
        command is skipped. The engine completes as for OK answers, and the array is left as
        the writer left it, so the bench takes no further command until a reset."""
        record = self.begin(command, poison)
        record.squash_move = squash
        self.request_state = "new"
        await self.done_event.wait()
        self.done_event.clear()
        if self.errors:
            raise AssertionError(self.errors[0])
        self.record = None
        self.previous = record
        return record

    async def run_all(self, commands):
        return [await self.execute(command) for command in commands]

    def begin(self, command, poison=None):
        table = command.table
        key = command.route.trie_key()
        model = self.models[table]
        record = Record(command, cm.ST_OK, "none")
        geometry = self.geometry[table]

        if poison is not None:
            trial = copy.deepcopy(model)
            outcome = self.model_step(trial, command, key)
            assert outcome is not None and outcome.status == "OK", f"{command}: nothing to poison"
            if poison == "own":
                assert command.opcode == cm.OP_ROUTE_DELETE
                record.poison = geometry.slot_of(model.trie.slot(key))
                record.poison_own = True
            elif poison == "hop":
                assert outcome.hops == 1, f"{command}: no hop to poison"
                mover = [op for op in outcome.ops if op.kind == "MOVE"][-1]
                record.poison = geometry.slot_of(mover.src)
                record.poison_after_commit = True
                record.hop_source = record.poison
                record.detail = self.layout.detail(record.poison)
            else:
                what, index = poison
                if what == "move":
                    sources = [op.src for op in outcome.ops if op.kind == "MOVE"]
                    position = sources[index]
                else:
                    position = index
                record.poison = geometry.slot_of(position)
                record.status = cm.ST_SHADOW_ERROR
                record.detail = self.layout.detail(record.poison)
                record.kind = "insert" if command.opcode == cm.OP_ROUTE_INSERT else "delete"
                self.record = record
                return record

        outcome = self.model_step(model, command, key, hop_fails=poison == "hop")
        if outcome is None:
            record.status = cm.ST_KEY_MISSING
        elif outcome.status == "TABLE_FULL":
            record.status = cm.ST_TABLE_FULL
        elif outcome.status == "KEY_MISSING":
            record.status = cm.ST_KEY_MISSING
        else:
            record.kind = {"OK": "insert" if command.opcode == cm.OP_ROUTE_INSERT else "delete",
                           "REWRITE": "rewrite", "QUERY": "query"}[outcome.status]
            record.expected = list(outcome.ops)
            record.hops = outcome.hops
            if outcome.hops:
                mover = [op for op in outcome.ops if op.kind == "MOVE"][-1]
                record.hop_source = geometry.slot_of(mover.src)
            if record.kind == "delete":
                record.lapse = model.lapse
                if model.lapse is not None:
                    self.lapses[model.lapse] += 1
        self.record = record
        return record

    def preview(self, command):
        """The model's outcome of a command, leaving the model as it is."""
        trial = copy.deepcopy(self.models[command.table])
        return self.model_step(trial, command, command.route.trie_key())

    @staticmethod
    def model_step(model, command, key, hop_fails=False):
        if command.opcode == cm.OP_ROUTE_INSERT:
            return model.insert(key, command.ad)
        if command.opcode == cm.OP_ROUTE_DELETE:
            return model.delete(key, hop_fails=hop_fails)
        if not model.trie.is_prefix(key):
            return None
        outcome = type("Query", (), {})()
        outcome.status = "QUERY"
        outcome.ops = [QueryOp(model.trie.slot(key))]
        outcome.hops = 0
        return outcome

    def finish(self, result_word, stamped):
        record = self.record
        result = self.layout.unpack(self.layout.result_fields, result_word)
        record.result = result
        record.stamped = stamped
        where = str(record.command)
        assert record.matched == len(record.expected), \
            f"{where}: done after {record.matched} of {len(record.expected)} expected operations " \
            f"({', '.join(map(str, record.expected[record.matched:]))} missing)"
        assert result["status"] == record.status, \
            f"{where}: status {result['status']:#x}, expected {record.status:#x}"
        assert result["detail"] == record.detail, \
            f"{where}: detail {result['detail']:#x}, expected {record.detail:#x}"
        self.stats[f"status_{record.status}"] += 1
        if record.status == cm.ST_SHADOW_ERROR:
            assert record.failed_check == record.poison, f"{where}: the poisoned CHECK never came"
            assert record.writes == 0
            assert stamped == 1 and result["commit_seq"] == record.failed_stamp, \
                f"{where}: stamped {stamped}, commit_seq {result['commit_seq']} after a failed " \
                f"CHECK at {record.failed_stamp}"
            assert result["moves"] == 0 and result["hit"] == 0
            return
        if record.status != cm.ST_OK:
            assert not record.ops, f"{where}: failed command issued {len(record.ops)} operations"
            assert stamped == 0, f"{where}: failed command stamped"
            assert result["moves"] == 0 and result["hit"] == 0
            return
        if record.poison is not None and not record.poison_own:
            assert record.failed_check == record.poison, f"{where}: the hop's CHECK never came"
        assert record.commit_index is not None, f"{where}: no commit"
        assert stamped == 1, f"{where}: result not stamped"
        assert result["commit_seq"] == record.commit_stamp, \
            f"{where}: commit_seq {result['commit_seq']}, commit stamped {record.commit_stamp}"
        assert result["moves"] == record.moves, \
            f"{where}: moves reported {result['moves']}, expected {record.moves}"
        if record.kind == "query":
            assert result["hit"] == record.reported_hit, f"{where}: hit {result['hit']}"
        else:
            assert result["hit"] == 0, f"{where}: hit set"
        self.stats[record.kind] += 1
        self.stats["hops"] += record.hops
        name = f"{record.kind} {cm.TABLE_NAMES[record.command.table]}"
        cycles = record.commit_cycle - record.accept_cycle
        if name not in self.worst or cycles > self.worst[name][0]:
            self.worst[name] = (cycles, record.moves, where)

    def check_used(self):
        used = int(self.dut.cao_cmd_table_used.value)
        for table in cm.ROUTE_TABLES:
            bit = (used >> table) & 1
            assert bit == int(bool(self.rules[table])), \
                f"{cm.TABLE_NAMES[table]} used {bit} with {len(self.rules[table])} routes"

    # RESPONDER
    # Every step runs at the falling edge and drives the inputs for the
    # rising edge ahead, whose number is self.cycle.
    async def run(self):
        dut = self.dut
        rng = self.rng
        pending = deque()  # answers in issue order: cycle, word, kind, failed
        last_answer = 0
        op_since = None
        held = False
        while True:
            await FallingEdge(dut.clk)
            self.cycle += 1
            try:
                record = self.record
                if record is not None and record.present_cycle is not None:
                    assert self.cycle - record.present_cycle <= COMMAND_CYCLES, \
                        f"{record}: not finished {COMMAND_CYCLES} cycles after the request " \
                        f"({len(record.ops)} operations, {record.matched} of " \
                        f"{len(record.expected)} expected seen, result {record.result})"

                # Request, once the engine is idle
                if self.request_state == "accepted":
                    dut.cmd_cao_req_valid.value = 0
                    self.request_state = None
                if self.request_state == "new":
                    record.present_cycle = self.cycle
                    self.request_state = "waiting"
                if self.request_state == "waiting" and int(dut.cao_cmd_idle.value):
                    dut.cmd_cao_req.value = self.pack_command(record.command)
                    dut.cmd_cao_req_valid.value = 1
                    self.request_state = "driven"
                if self.request_state == "driven" and int(dut.cao_cmd_req_ready.value):
                    record.accept_cycle = self.cycle
                    self.request_state = "accepted"

                # Busy from acceptance to done
                if record is not None and record.accept_cycle is not None and record.accept_cycle < self.cycle \
                        and record.done_cycle is None and not int(dut.cao_cmd_done.value):
                    assert not int(dut.cao_cmd_idle.value), f"{record}: idle before done"
                    assert not int(dut.cao_cmd_req_ready.value), f"{record}: request ready before done"

                # Response
                if pending and pending[0][0] == self.cycle:
                    _, word, kind, failed = pending.popleft()
                    dut.cmd_cao_resp.value = word
                    dut.cmd_cao_resp_valid.value = 1
                    if kind == cm.SOP_CHECK:
                        self.record.checks_answered += 1
                        if failed and self.record.failure_seen is None and not self.record.poison_own:
                            self.record.failure_seen = self.cycle
                else:
                    dut.cmd_cao_resp_valid.value = 0

                # Operation
                valid = int(dut.cao_cmd_op_valid.value)
                if valid and not held:
                    op_since = self.cycle
                ready = int(rng.random() < self.ready_rate and len(pending) < MAX_IN_FLIGHT)
                dut.cmd_cao_op_ready.value = ready
                held = bool(valid and not ready)
                if ready and valid:
                    self.most_in_flight = max(self.most_in_flight, len(pending) + 1)
                    op = self.layout.unpack(self.layout.op_fields, int(dut.cao_cmd_op.value))
                    response = self.apply_op(op, op_since)
                    last_answer = max(self.cycle + rng.randint(*self.resp_delay), last_answer + 1)
                    if op["op"] != cm.SOP_CHECK and self.record.commit_index == len(self.record.ops) - 1:
                        self.record.commit_cycle = self.cycle
                        self.record.commit_stamp = response["stamp"]
                    failed = response["status"] == cm.SOP_SHADOW_ERR
                    if failed and self.record.failed_stamp is None:
                        self.record.failed_stamp = response["stamp"]
                    pending.append((last_answer, self.layout.pack(self.layout.resp_fields, response),
                                    op["op"], failed))

                # Completion, then idle and ready again
                if int(dut.cao_cmd_done.value):
                    assert record is not None and record.accept_cycle is not None, \
                        "done with no request"
                    assert record.result is None, f"{record}: second done"
                    assert not pending, f"{record}: done with {len(pending)} operations unanswered"
                    self.finish(int(dut.cao_cmd_result.value), int(dut.cao_cmd_result_stamped.value))
                    record.done_cycle = self.cycle
                if record is not None and record.done_cycle is not None and record.done_cycle < self.cycle \
                        and int(dut.cao_cmd_req_ready.value) and not int(dut.cao_cmd_idle.value):
                    self.stats["ready_before_idle"] += 1
                if record is not None and record.done_cycle is not None and self.request_state is None \
                        and int(dut.cao_cmd_idle.value) and int(dut.cao_cmd_req_ready.value) \
                        and not self.done_event.is_set():
                    self.check_used()
                    self.check_pools()
                    self.finished += 1
                    if self.finished % self.full_check_every == 0 and not record.squashed:
                        self.check_table(record.command.table, record, "at the end", full=True)
                    self.done_event.set()
            except AssertionError as error:
                self.errors.append(str(error))
                self.done_event.set()
                raise

            # Lookups between operations
            if rng.random() < self.lookup_rate:
                self.seq = (self.seq + 1) & ((1 << cm.SEQ_W) - 1)
            if self.hit_rate and rng.random() < self.hit_rate and self.where:
                table, key = rng.choice(list(self.where))
                if key in self.rules[table]:
                    self.hit_route(cm.name_of(table, key))

    def set_slot(self, slot, entry):
        old = self.array.get(slot)
        if old is not None:
            name = (old.table, old.prefix)
            self.where[name].discard(slot)
            if not self.where[name]:
                del self.where[name]
        if entry is None:
            self.array.pop(slot, None)
        else:
            self.array[slot] = entry
            self.where.setdefault((entry.table, entry.prefix), set()).add(slot)

    def apply_op(self, op, op_since):
        record = self.record
        name = cm.SOP_NAMES.get(op["op"], op["op"])
        assert record is not None and record.accept_cycle is not None, \
            f"operation {name} (dst {op['dst']:#x}, src {op['src']:#x}) in cycle {self.cycle} with no " \
            f"request, after {self.previous} done in cycle {self.previous.done_cycle}"
        assert record.result is None, f"{record}: operation {name} after done"
        command = record.command
        table = command.table
        geometry = self.geometry[table]
        kind = op["op"]
        record.ops.append(kind)
        where = f"{command}: operation {len(record.ops)}"
        assert kind in cm.SOP_NAMES, f"{where}: unexpected code {kind}"
        where += f" ({name})"
        assert record.status in (cm.ST_OK, cm.ST_SHADOW_ERROR), \
            f"{where}: the command should issue nothing"
        if record.failure_seen is not None:
            assert op_since <= record.failure_seen, \
                f"{where}: issued in cycle {op_since}, after the failed CHECK in {record.failure_seen}"
        assert op["width_log2"] == cm.WIDTH_LOG2[table], f"{where}: width {op['width_log2']}"

        def position(slot, what):
            found = geometry.position_of(slot)
            assert found is not None, f"{where}: {what} {slot:#x} is no entry of the table"
            return found

        response = dict(status=cm.SOP_OK, stamp=self.seq)
        dst = op["dst"]
        src = op["src"]
        if record.squashed or (kind == cm.SOP_MOVE and record.squash_move is not None
                               and record.ops.count(cm.SOP_MOVE) == record.squash_move + 1):
            return self.squash_op(record, kind, dst, src, where, position, response)
        if kind == cm.SOP_CHECK:
            assert record.kind in ("insert", "delete"), f"{where}: not expected"
            assert record.commit_index is not None or record.writes == 0, \
                f"{where}: CHECK after a write before the commit"
            assert record.commit_index is None or record.kind == "delete", \
                f"{where}: CHECK after an insert's commit"
            if record.commit_index is not None:
                record.late_checks += 1
                assert src == record.hop_source and record.late_checks == 1, \
                    f"{where}: CHECK of {src:#x} after the commit, only the hop's mover " \
                    f"{'none' if record.hop_source is None else hex(record.hop_source)} may follow it"
            source = position(src, "source")
            entry = self.array.get(src)
            assert entry is not None, f"{where}: CHECK of empty position {source}"
            record.checked.add(src)
            armed = record.poison == src and record.failed_check is None \
                and (record.commit_index is not None or not record.poison_after_commit)
            if armed:
                response.update(status=cm.SOP_SHADOW_ERR, err_slot=src)
                record.failed_check = src
            else:
                response["owner"] = entry.owner
            return response

        # Everything else is matched against the model
        assert record.failed_check is None or record.poison_own, f"{where}: write after a failed CHECK"
        checks = record.ops.count(cm.SOP_CHECK)
        assert record.checks_answered == checks, \
            f"{where}: write with {checks - record.checks_answered} CHECKs unanswered"
        assert record.matched < len(record.expected), \
            f"{where}: more operations than the {len(record.expected)} expected"
        expected = record.expected[record.matched]
        record.matched += 1
        seen_dst = position(dst, "destination")
        seen = f"{name} dst {seen_dst}"
        if kind == cm.SOP_MOVE:
            seen = f"MOVE({position(src, 'source')}, {seen_dst})"
        assert kind == cm.MODEL_OPS.get(expected.kind, -1) and seen_dst == expected.dst and \
            (kind != cm.SOP_MOVE or position(src, "source") == expected.src), \
            f"{where}: {seen}, expected {expected} (operation {record.matched} of " \
            f"{len(record.expected)}: {', '.join(map(str, record.expected))})"
        if expected.commit:
            record.commit_index = len(record.ops) - 1

        record.writes += 1
        old = self.array.get(dst)
        others = []
        if old is not None:
            others = sorted(self.where[(old.table, old.prefix)] - {dst})
        retire = bool(others)
        assert op["retire_moved"] == int(retire), f"{where}: retire_moved {op['retire_moved']}"
        if retire:
            assert len(others) == 1
            assert op["moved_to"] == others[0], \
                f"{where}: moved_to {op['moved_to']:#x}, copy at {others[0]:#x}"
            self.hits[others[0]] = self.hits.get(others[0], 0) | self.hits.get(dst, 0)
        record.checked.discard(dst)

        if kind == cm.SOP_MOVE:
            assert src in record.checked, f"{where}: source {src:#x} not CHECKed since its last write"
            entry = self.array.get(src)
            assert entry is not None, f"{where}: MOVE from an empty slot"
            assert len(self.where[(entry.table, entry.prefix)]) == 1, f"{where}: source is a stale copy"
            assert old is None or retire, f"{where}: overwrites {cm.name_of(table, old.prefix)}"
            self.set_slot(dst, copy.copy(entry))
            self.hits[dst] = 0
            record.last_move = (src, dst, entry.prefix)
            response["moved"] = 1
        elif kind == cm.SOP_WRITE:
            x_rows, y_rows = command.route.rows()
            rows = cm.rows_of(table)
            op_x = self.layout.unpack_rows(op["x"])
            op_y = self.layout.unpack_rows(op["y"])
            assert op["valid"] == (1 << rows) - 1, f"{where}: valid {op['valid']:#x}"
            assert op_x[:rows] == x_rows[:rows] and op_y[:rows] == y_rows[:rows], \
                f"{where}: key rows differ"
            assert op["ad"] == command.ad, f"{where}: ad {op['ad']:#x}, expected {command.ad:#x}"
            owner = op["owner"]
            nodes = 2 * self.layout.num_banks * self.layout.bank_rows
            assert owner < nodes, f"{where}: owner {owner} is no node of a store of {nodes}"
            assert owner not in self.owners, \
                f"{where}: owner {owner} already names {cm.name_of(*self.owners[owner])}"
            assert old is None or retire, f"{where}: overwrites {cm.name_of(table, old.prefix)}"
            key = command.route.trie_key()
            self.set_slot(dst, Stored(table, key, owner, x_rows[:rows], y_rows[:rows], command.ad))
            self.hits[dst] = 0
            self.owners[owner] = (table, key)
            self.rules[table][key] = Rule(command.ad, x_rows[:rows], y_rows[:rows])
        elif kind == cm.SOP_AD_WRITE:
            # The rewrite carries the whole entry and keeps its hit bit.
            x_rows, y_rows = command.route.rows()
            rows = cm.rows_of(table)
            op_x = self.layout.unpack_rows(op["x"])
            op_y = self.layout.unpack_rows(op["y"])
            assert op["ad"] == command.ad, f"{where}: ad {op['ad']:#x}, expected {command.ad:#x}"
            key = command.route.trie_key()
            assert old is not None and old.prefix == key and not others, \
                f"{where}: rewrites another slot"
            assert op["valid"] == (1 << rows) - 1, f"{where}: valid {op['valid']:#x}"
            assert op_x[:rows] == x_rows[:rows] and op_y[:rows] == y_rows[:rows], \
                f"{where}: key rows differ"
            assert op["owner"] == old.owner, f"{where}: owner {op['owner']}, the route's node is {old.owner}"
            self.set_slot(dst, Stored(table, key, old.owner, x_rows[:rows], y_rows[:rows], command.ad))
            self.rules[table][key].ad = command.ad
        elif kind == cm.SOP_INVALIDATE:
            assert old is not None, f"{where}: slot already empty"
            if expected.commit:
                key = command.route.trie_key()
                assert old.prefix == key and not retire, f"{where}: commit invalidates another route"
                del self.rules[table][key]
                del self.owners[old.owner]
            else:
                assert retire, f"{where}: INVALIDATE of the only copy of {cm.name_of(table, old.prefix)}"
            self.set_slot(dst, None)
            self.hits[dst] = 0
        elif kind == cm.SOP_HIT_QUERY:
            key = command.route.trie_key()
            assert old is not None and old.prefix == key, f"{where}: query of another slot"
            assert op["hit_clear"] == command.hit_clear, f"{where}: hit_clear {op['hit_clear']}"
            bit = self.hits.get(dst, 0)
            response["hit"] = bit
            record.reported_hit = bit
            if command.hit_clear:
                self.hits[dst] = 0
                self.rules[table][key].hit = False
        self.check_table(table, record, where, dst=dst)
        return response

    @staticmethod
    def squash_op(record, kind, dst, src, where, position, response):
        """The failing MOVE and everything after it: matched against the model, nothing written"""
        first = not record.squashed
        record.squashed = True
        if kind != cm.SOP_CHECK:
            assert record.matched < len(record.expected), \
                f"{where}: more operations than the {len(record.expected)} expected"
            expected = record.expected[record.matched]
            record.matched += 1
            seen_dst = position(dst, "destination")
            assert kind == cm.MODEL_OPS.get(expected.kind, -1) and seen_dst == expected.dst and \
                (kind != cm.SOP_MOVE or position(src, "source") == expected.src), \
                f"{where}: dst {seen_dst}, expected {expected} after a failed MOVE"
            if expected.commit:
                record.commit_index = len(record.ops) - 1
        if first:
            response.update(status=cm.SOP_SHADOW_ERR, err_slot=src)
        else:
            response["status"] = cm.SOP_SKIPPED
        return response

    # TABLE CHECKS
    def check_table(self, table, record, where, dst=None, full=False):
        geometry = self.geometry[table]
        rules = self.rules[table]
        stale = None
        if record.last_move is not None and not full:
            source, _, key = record.last_move
            if len(self.where.get((table, key), ())) == 2:
                stale = source
        entries = []
        valid = []
        seen = Counter()
        for position, slot in enumerate(geometry.slots):
            entry = self.array.get(slot)
            if entry is None:
                continue
            valid.append(entry)
            rule = rules.get(entry.prefix)
            assert rule is not None, f"{where}: {cm.name_of(table, entry.prefix)} at {position} is not live"
            seen[entry.prefix] += 1
            if slot != stale:
                entries.append((position, slot, entry))
        for key, copies in seen.items():
            assert copies == 1 or copies == 2 and stale is not None and key == record.last_move[2], \
                f"{where}: {cm.name_of(table, key)} held {copies} times"
        missing = set(rules) - set(seen)
        assert not missing, f"{where}: {', '.join(str(cm.name_of(table, key)) for key in list(missing)[:4])} lost"

        if full or len(entries) <= FULL_CHECK_ENTRIES:
            self.check_order(table, entries, where)
        elif dst is not None and dst in self.array and dst != stale:
            self.check_order_of(table, entries, self.array[dst], geometry.position_of(dst), where)
        if full:
            pool_first, pool_end = self.pool(table)
            for position, slot, entry in entries:
                rule = rules[entry.prefix]
                assert (entry.x, entry.y, entry.ad) == (rule.x, rule.y, rule.ad), \
                    f"{where}: {cm.name_of(table, entry.prefix)} at {position} holds other contents"
                assert not pool_first <= position < pool_end, \
                    f"{where}: {cm.name_of(table, entry.prefix)} at {position}, inside the pool " \
                    f"[{pool_first}, {pool_end})"
            assert len(entries) == geometry.capacity - (pool_end - pool_first), \
                f"{where}: {len(entries)} entries, pool [{pool_first}, {pool_end}) of {geometry.capacity}"
        if self.answer_checks:
            self.check_answer(table, valid, where)

    @staticmethod
    def check_order(table, entries, where):
        placed = {entry.prefix: position for position, _, entry in entries}
        for position, _, entry in entries:
            prefix = entry.prefix
            for length in range(prefix.length):
                ancestor = Prefix(prefix.value >> (prefix.length - length), length)
                above = placed.get(ancestor)
                assert above is None or above > position, \
                    f"{where}: {cm.name_of(table, ancestor)} at {above} above its descendant " \
                    f"{cm.name_of(table, prefix)} at {position}"

    @staticmethod
    def check_order_of(table, entries, written, at, where):
        for position, _, entry in entries:
            if entry.prefix == written.prefix:
                continue
            if entry.prefix.covers(written.prefix):
                assert position > at, f"{where}: {cm.name_of(table, entry.prefix)} at {position} " \
                    f"above its descendant {cm.name_of(table, written.prefix)} at {at}"
            elif written.prefix.covers(entry.prefix):
                assert position < at, f"{where}: {cm.name_of(table, written.prefix)} at {at} " \
                    f"above its descendant {cm.name_of(table, entry.prefix)} at {position}"

    def check_answer(self, table, valid, where):
        rules = self.rules[table]
        width = cm.ROUTE_TRIE_W
        if rules and self.rng.random() < 0.9:
            pattern = self.rng.choice(list(rules))
            free = width - pattern.length
            key = (pattern.value << free) | self.rng.getrandbits(free) if free else pattern.value
        else:
            key = self.rng.getrandbits(width)
        best = None
        for length in range(width, -1, -1):
            prefix = Prefix(key >> (width - length), length)
            if prefix in rules:
                best = prefix
                break
        answer = None
        for entry in valid:
            if entry.prefix.matches(key, width):
                answer = entry
                break
        if best is None:
            assert answer is None, f"{where}: array answers {cm.name_of(table, answer.prefix)}, no route matches"
        else:
            assert answer is not None, f"{where}: array misses, {cm.name_of(table, best)} matches"
            assert answer.prefix == best and answer.ad == rules[best].ad, \
                f"{where}: array answers {cm.name_of(table, answer.prefix)} ad {answer.ad:#x}, " \
                f"expected {cm.name_of(table, best)} ad {rules[best].ad:#x}"


@dataclass(frozen=True)
class QueryOp:
    dst: int
    kind: str = "HIT_QUERY"
    src: int = None
    commit: bool = True

    def __str__(self):
        return f"HIT_QUERY({self.dst}) commit"
