import os

import cocotb

from tcam_env import TcamEnv, random_pause
from solgen import AclRules, RouteTable, standard_profiles, standard_ranges
from solmodel import RELEASE, Reg, Status, Table, bank_move, splice, table_mode
from solmodel.spec import ROUTE_TABLES, ROW_BITS, ones

CPL_PAUSE = 0.3
SPARSE = 0.95
FILL = 0.95
UPDATES_BETWEEN = 5
DELETE_BATCH = 8
STEER_VRF = {Table.R4: 0x7A4, Table.R6: 0x7A6}
STEER_LENGTH = {Table.R4: (24, 32), Table.R6: (48, 64)}
UPPER_CLASSES = (0, 5, 17, 31)
LOWER_CLASSES = (32, 40, 58, 63)
KINDS = ("up", "down", "boundary")

# At 256 rows a bank, filling a grown A4 or R4 to every entry is left to SOL_REGRESS=1 because
# of its run time. bankmove_across fills A6 and R6 after their moves. Smaller builds fill all four.
REGRESS = os.environ.get("SOL_REGRESS") == "1"
FULL_AFTER_GROWTH = {Table.A6} if not REGRESS else {Table.A4, Table.A6, Table.R4, Table.R6}

# Worst BANK_MOVE figures of every test in this run, by the table the bank joined
MEASURED = {}


def join_kind(per_bank, pool, rank=0):
    choice = splice(per_bank, pool[0], pool[1], rank)
    return choice.direction or "boundary"


class BankBench:
    """Managed tables of both engines under lookups, with banks moved in and out while they hold entries."""

    def __init__(self, env, profiles, ranges):
        self.env = env
        self.rng = env.rng
        self.profiles = profiles
        self.ranges = ranges
        self.views = {}
        self.rules = AclRules(env.config, env.rng, profiles, ranges,
                              classes=sorted(set(UPPER_CLASSES + LOWER_CLASSES)))
        self.tables = []
        self.records = []
        self.moves = []
        self.monitor = env.watch_routes()
        self.tag_serial = 0

    @classmethod
    async def start(cls, dut, seed):
        env = TcamEnv(dut, seed=seed)
        await env.reset()
        await env.wait_init()
        profiles = standard_profiles()
        ranges = standard_ranges()
        for number, profile in profiles.items():
            await env.write_profile(number, profile)
        for index, port_range in enumerate(ranges):
            await env.write(Reg.RANGE + 4 * index, port_range.to_word())
        bench = cls(env, profiles, ranges)
        bench.backpressure(True)
        return bench

    def tag(self):
        self.tag_serial = (self.tag_serial + 1) & 0xFFFF
        return self.tag_serial

    # TABLES

    def per_bank(self, table):
        return self.env.config.entries_per_bank(table)

    def owned(self, table):
        """Banks of a table in rank order, as the monitor follows them."""
        self.monitor.flush()
        ranked = [(entry[1], bank) for bank, entry in enumerate(self.monitor.map)
                  if entry is not None and entry[0] == table]
        return [bank for _, bank in sorted(ranked)]

    def capacity(self, table):
        return len(self.owned(table)) * self.per_bank(table)

    def count(self, table):
        if table in ROUTE_TABLES:
            return len(self.views[table].live)
        return len(self.rules.rules_of(table))

    def resize(self, table):
        """The host views follow the bank count of a table."""
        banks = len(self.owned(table))
        if table in ROUTE_TABLES:
            self.views[table].capacity = banks * self.per_bank(table)
        else:
            self.rules.banks[table] = banks

    async def manage(self, table, banks):
        env = self.env
        record = await self.run(table_mode(self.tag(), table, True))
        if record.seen.status != Status.OK:
            env.error(f"TABLE_MODE managed on {table.name}: {record.seen.describe()}")
        for rank, bank in enumerate(banks):
            await self.run(bank_move(self.tag(), bank, table, rank))
        if table in ROUTE_TABLES:
            view = RouteTable(table, self.rng, capacity=0, profiles=self.profiles)
            view.vrfs.append(STEER_VRF[table])
            view.by_vrf[STEER_VRF[table]] = set()
            self.views[table] = view
        self.tables.append(table)
        self.resize(table)

    def pool(self, table):
        """The table's pool when the writes show it, else None."""
        self.monitor.flush()
        candidates = self.monitor.pool_candidates(table)
        return candidates[0] if len(candidates) == 1 else None

    # TRAFFIC

    def request(self):
        filled = [table for table in self.tables if self.count(table)]
        table = self.rng.choice(filled or self.tables)
        if table in ROUTE_TABLES:
            return self.views[table].lookup()
        return self.rules.lookup(table)

    def traffic(self):
        self.env.start_traffic(self.request)

    def sparse(self):
        """A lookup in about one cycle of twenty while tables are built, to save run time."""
        self.env.req_source.set_pause_generator(random_pause(self.rng, SPARSE))

    async def dense(self):
        self.env.req_source.clear_pause_generator()
        self.env.req_source.pause = False
        await self.env.cycles(8)

    def backpressure(self, on):
        sink = self.env.cpl_sink
        if on:
            sink.set_pause_generator(random_pause(self.rng, CPL_PAUSE))
        else:
            sink.clear_pause_generator()
            sink.pause = False

    # COMMANDS

    def send(self, beats):
        record = self.env.send_command(beats)
        self.records.append(record)
        return record

    async def paced(self, beats, depth=2):
        record = self.send(beats)
        while self.env.cmd_source.count() >= depth:
            await self.env.cycles(1)
        return record

    async def drain(self):
        for record in self.records:
            await self.env.wait_command(record)
        self.records = []

    async def run(self, beats):
        record = self.send(beats)
        await self.env.wait_command(record)
        return record

    def insert(self, table, side=None):
        """Beats of an insert of a new entry; side 'first' or 'end' aims it at one end of the pool."""
        if table in ROUTE_TABLES:
            view = self.views[table]
            if side == "first":
                key = self.isolated(table)
            elif side == "end":
                key = self.under_isolated(table) or self.isolated(table)
            else:
                key = view.new_key() or self.isolated(table)
            return view.insert(key)
        if side == "first":
            rule_class = self.rng.choice(UPPER_CLASSES)
        elif side == "end":
            rule_class = self.rng.choice(LOWER_CLASSES)
        else:
            rule_class = None
        return self.rules.insert(table, rule_class)

    def isolated(self, table):
        """A route that covers no route and that no route covers, which goes to pool_first."""
        view = self.views[table]
        return view._free_root(STEER_VRF[table], STEER_LENGTH[table][0])

    def under_isolated(self, table):
        """A longer route under an isolated route above the pool, which sends that route past pool_end."""
        view = self.views[table]
        pool = self.pool(table)
        if pool is None:
            return None
        short, long = STEER_LENGTH[table]
        placed = {key: position for position, key in self.monitor.positions[table].items()}
        for key, position in placed.items():
            if key.vrf != STEER_VRF[table] or key.length != short or position >= pool[0]:
                continue
            if view.descendants(key):
                continue
            address = key.address | self.rng.getrandbits(view.bits) & ones(view.bits - short)
            child = view.key(key.vrf, address & ~ones(view.bits - long), long)
            if child not in view.live:
                return child
        return None

    def delete_beats(self, table, position):
        """Beats of a delete of the entry the monitor sees at a position, or None."""
        entry = self.monitor.positions[table].get(position)
        if entry is None:
            return None
        if table in ROUTE_TABLES:
            if entry not in self.views[table].live:
                return None
            return self.views[table].delete(entry)
        value = mask = 0
        for _, x, y in entry:
            value = (value << ROW_BITS) | x
            mask = (mask << ROW_BITS) | x | y
        for rule_id in self.rules.rules_of(table):
            rule = self.rules.live[rule_id]
            if rule.value == value and rule.mask == mask:
                return self.rules.delete(table, rule_id)
        return None

    async def fill(self, table, count):
        self.backpressure(False)
        while self.count(table) < count:
            await self.paced(self.insert(table))
        await self.drain()
        self.backpressure(True)

    async def fill_full(self, table):
        """Every entry of the table, then one insert past full."""
        capacity = self.capacity(table)
        self.resize(table)
        await self.fill(table, capacity)
        record = await self.run(self.insert(table))
        if record.seen.status != Status.TABLE_FULL:
            self.env.error(f"insert into the full {table.name}: {record.seen.describe()}")
        held = len(self.env.model.held(table))
        if held != capacity:
            self.env.error(f"{table.name} holds {held} entries when full, not {capacity}")
        self.env.log.info("%s filled to all %d entries of %d banks", table.name, capacity, len(self.owned(table)))

    async def updates(self, count=UPDATES_BETWEEN):
        """Route and ACL updates of every table that holds entries, between bank moves."""
        await self.dense()
        for _ in range(count):
            for table in self.tables:
                if not self.count(table):
                    continue
                level = self.count(table) / max(1, self.capacity(table))
                if table in ROUTE_TABLES:
                    beats = self.views[table].update(fill=min(level, FILL))
                else:
                    beats = self.rules.random_command(table, fill=min(level, FILL))
                await self.paced(beats)
        await self.drain()
        self.sparse()

    # STEERING

    async def step(self, table, action):
        """One command that moves a pool end by one entry: first+, first-, end-, end+."""
        pool = self.pool(table)
        first, end = pool
        if action in ("first+", "end-"):
            beats = self.insert(table, "first" if action == "first+" else "end")
        else:
            positions = sorted(self.monitor.positions[table])
            side = [p for p in positions if (p < first if action == "first-" else p >= end)]
            if not side:
                return False
            nearest = side[-1] if action == "first-" else side[0]
            beats = self.delete_beats(table, nearest)
            if beats is None:
                return False
        await self.run(beats)
        return True

    def plan(self, table, goal, pool):
        """The next pool step towards the goal. Slides are aimed at with inserts only, at the cheapest bank."""
        per_bank = self.per_bank(table)
        first, end = pool
        if goal == "boundary":
            below = first // per_bank * per_bank
            return "first-" if first - below <= below + per_bank - end else "end+"
        # A route only goes past pool_end when an isolated route is ready above the pool, so every
        # other such step sends a route to pool_first instead. That keeps up - down, so an up join
        # is aimed at with pool_first steps where it can be.
        weight = 3 if table in ROUTE_TABLES and goal == "up" else 1
        targets = []
        for bank in range(len(self.owned(table))):
            start = bank * per_bank
            if goal == "up":
                target_first = max(first, start + 1)
                target_end = min(end, start + per_bank - (target_first - start))
            else:
                target_end = min(end, start + per_bank - 1)
                target_first = max(first, start + (start + per_bank - target_end) + 1)
            if start < target_first < target_end - 1:
                targets.append(((target_first - first) + weight * (end - target_end), target_first, target_end))
        if not targets:
            return None
        _, target_first, target_end = min(targets)
        if first < target_first:
            return "first+"
        return "end-" if end > target_end else None

    async def steer(self, table, goal, limit):
        """Inserts and deletes until a bank joining the table meets the pool as the goal says."""
        actions = {}
        for _ in range(limit):
            pool = self.pool(table)
            if pool is None:
                break
            if join_kind(self.per_bank(table), pool) == goal:
                return True
            action = self.plan(table, goal, pool)
            actions[action] = actions.get(action, 0) + 1
            if action is None or not await self.step(table, action):
                break
        self.env.log.info("%s: steering to a %s join stopped at pool %s after %s", table.name, goal,
                          self.pool(table), actions)
        return False

    # BANK MOVES

    async def move(self, bank, destination, rank, status=Status.OK):
        """One BANK_MOVE under a lookup every cycle and no completion backpressure, timed."""
        env = self.env
        await self.dense()
        self.backpressure(False)
        record = await self.run(bank_move(self.tag(), bank, destination, rank))
        await env.cycles(24)
        self.backpressure(True)
        self.sparse()
        seen = record.seen
        if seen.status != status:
            env.error(f"BANK_MOVE of bank {bank} to {destination} rank {rank}: {seen.describe()}")
        case = env.model.last_bank_move
        record.splice = case.splice if case is not None else None
        record.destination = destination
        self.moves.append(record)
        for table in self.tables:
            self.resize(table)
        env.log.info("BANK_MOVE bank %d to %s rank %d: %s, %s", bank, destination, rank, seen.describe(),
                     record.splice)
        return record

    async def grow(self, table, spares):
        """Grow the table by one bank three times, meeting the pool in every way, then fill it."""
        per_bank = self.per_bank(table)
        await self.fill(table, int(FILL * self.capacity(table)))
        met = set()
        for bank in spares:
            pool = self.pool(table)
            natural = join_kind(per_bank, pool) if pool else None
            goal = natural if natural not in met else next(kind for kind in KINDS if kind not in met)
            if goal != natural:
                await self.steer(table, goal, 3 * per_bank)
            record = await self.move(bank, table, self.rng.randrange(len(self.owned(table)) + 1))
            if record.splice is not None:
                met.add(record.splice.direction or "boundary")
            await self.updates()
        missing = [kind for kind in KINDS if kind not in met]
        if missing:
            self.env.error(f"{table.name}: no join of kind {', '.join(missing)}")
        if table in FULL_AFTER_GROWTH or self.env.config.bank_rows < RELEASE.bank_rows:
            await self.fill_full(table)

    async def empty_bank(self, table):
        """Delete the entries of the table's emptiest bank, nearest the pool first; return the bank."""
        per_bank = self.per_bank(table)
        banks = self.owned(table)
        held = [sum(1 for p in self.monitor.positions[table] if rank * per_bank <= p < (rank + 1) * per_bank)
                for rank in range(len(banks))]
        bank = banks[held.index(min(held))]
        self.backpressure(False)
        for _ in range(2 * per_bank):
            self.monitor.flush()
            rank = self.owned(table).index(bank)
            inside = [p for p in self.monitor.positions[table] if rank * per_bank <= p < (rank + 1) * per_bank]
            if not inside:
                self.backpressure(True)
                return bank
            pool = self.pool(table) or self.monitor.pool_candidates(table)[0]
            inside.sort(key=lambda p: min(abs(p - pool[0]), abs(p - pool[1])))
            for position in inside[:DELETE_BATCH]:
                beats = self.delete_beats(table, position)
                if beats is not None:
                    await self.paced(beats)
            await self.drain()
        self.env.error(f"{table.name}: bank {bank} still holds entries")
        return bank

    # CHECKS AND REPORT

    async def check_state(self):
        """BANK_MAP, TABLE_MODES and the valid rows of every bank in a quiet state."""
        env = self.env
        env.stop_traffic()
        await env.quiet()
        for word in range(env.config.bank_map_words):
            await env.check_read(Reg.BANK_MAP + 4 * word)
        await env.check_read(Reg.TABLE_MODES)
        for bank in range(env.config.num_banks):
            value = await env.check_read(Reg.VALID_COUNT + 4 * bank)
            held = sum(1 for row in range(env.config.bank_rows) if self.monitor.rows.get((bank, row), (0,))[0])
            if value != held:
                env.error(f"VALID_COUNT[{bank}] is {value}, the bank writes leave {held} valid rows")
        self.traffic()

    def report(self, overall=False):
        """Worst commit latency (last beat to the switch) and completion time of the BANK_MOVEs, by table."""
        env = self.env
        for record in self.moves:
            seen = record.seen
            if seen is None or seen.status != Status.OK or record.destination not in list(Table):
                continue
            index = env.index_of(seen.commit_seq)
            if not 0 < index < env.req_count:
                continue
            commit = env.lookups[index].cycle - record.accept_cycle
            done = record.cpl_cycle - record.accept_cycle
            table = Table(record.destination)
            worst = MEASURED.setdefault(table, {"commit": (0, 0), "done": (0, 0)})
            worst["commit"] = max(worst["commit"], (commit, seen.moves))
            worst["done"] = max(worst["done"], (done, seen.moves))
        tables = sorted(MEASURED) if overall else sorted({Table(r.destination) for r in self.moves
                                                         if r.destination in list(Table)})
        scope = "over the set" if overall else "so far"
        for table in tables:
            if table not in MEASURED:
                continue
            commit, slides = MEASURED[table]["commit"]
            env.log.info("%s bankmove worst commit latency %d cycles (%d slides, %s) (make test-top_bankmove)",
                         table.name, commit, slides, scope)
            done, slides = MEASURED[table]["done"]
            env.log.info("%s bankmove worst completion time %d cycles (%d slides, %s) (make test-top_bankmove)",
                         table.name, done, slides, scope)

    async def finish(self, overall=False):
        self.env.stop_traffic()
        await self.drain()
        self.backpressure(False)
        self.report(overall)
        await self.env.finish()


async def grown(dut, seed, table, first, spares):
    bench = await BankBench.start(dut, seed)
    await bench.manage(table, [first])
    partner = {Table.R4: Table.A4, Table.R6: Table.A6, Table.A4: Table.R4, Table.A6: Table.R6}[table]
    await bench.manage(partner, [first + 1])
    bench.sparse()
    bench.traffic()
    await bench.fill(partner, bench.capacity(partner) // 4)
    await bench.grow(table, spares)
    await bench.check_state()
    return bench


@cocotb.test(timeout_time=4000, timeout_unit="us")
async def bankmove_grow_a6(dut):
    """A6 at 95% of one bank grows by three banks (boundary, up and down slide), then fills every entry."""
    bench = await grown(dut, 91, Table.A6, 0, [2, 3, 4])
    await bench.finish()


@cocotb.test(timeout_time=6000, timeout_unit="us")
async def bankmove_grow_a4(dut):
    """A4 at 95% of one bank grows by three banks, then fills every entry."""
    bench = await grown(dut, 92, Table.A4, 0, [2, 3, 4])
    await bench.finish()


@cocotb.test(timeout_time=6000, timeout_unit="us")
async def bankmove_grow_r6(dut):
    """R6 at 95% of one bank grows by three banks, then fills every entry."""
    bench = await grown(dut, 93, Table.R6, 0, [2, 3, 4])
    await bench.finish()


@cocotb.test(timeout_time=10000, timeout_unit="us")
async def bankmove_grow_r4(dut):
    """R4 at 95% of one bank grows by three banks, then fills every entry."""
    bench = await grown(dut, 94, Table.R4, 0, [2, 3, 4])
    await bench.finish()


@cocotb.test(timeout_time=8000, timeout_unit="us")
async def bankmove_across(dut):
    """Emptied banks move route to ACL, R6 to R4, ACL to route, within A6 and A4 to A6 while tables hold entries."""
    bench = await BankBench.start(dut, 95)
    env = bench.env
    layout = {Table.R4: [0, 7], Table.R6: [1, 2], Table.A4: [3, 8], Table.A6: [4, 5]}
    levels = {Table.R4: 0.3, Table.R6: 0.5, Table.A4: 0.3, Table.A6: 0.5}
    for table, banks in layout.items():
        await bench.manage(table, banks)
    bench.sparse()
    bench.traffic()
    for table, level in levels.items():
        await bench.fill(table, int(level * bench.capacity(table)))

    # Route to ACL, then between the route tables
    bank = await bench.empty_bank(Table.R4)
    await bench.updates()
    await bench.move(bank, Table.A6, 1)
    await bench.fill_full(Table.A6)
    bank = await bench.empty_bank(Table.R6)
    await bench.updates()
    await bench.move(bank, Table.R4, env.rng.randrange(2))
    await bench.updates()

    # ACL to route
    bank = await bench.empty_bank(Table.A6)
    await bench.updates()
    await bench.move(bank, Table.R6, 0)
    await bench.fill_full(Table.R6)
    await bench.check_state()

    # Rank change of an emptied bank inside a table that holds entries
    bank = await bench.empty_bank(Table.A6)
    await bench.updates()
    ranks = len(bench.owned(Table.A6))
    await bench.move(bank, Table.A6, ranks - 1 if bench.owned(Table.A6).index(bank) == 0 else 0)
    await bench.fill_full(Table.A6)

    # Between the ACL tables
    bank = await bench.empty_bank(Table.A4)
    await bench.updates()
    await bench.move(bank, Table.A6, env.rng.randrange(4))
    await bench.updates()
    await bench.check_state()
    await bench.finish(overall=True)
