import cocotb

from test_top_route import RouteBench
from test_top_route_repair import trie_depths
from solgen import MAX_CHAIN, AclRules
from solmodel import ChainForest, Opcode, Reg, Status, Table, bank_move, table_mode
from solmodel.commands import Command
from solmodel.scrub import REPAIR_MARGIN
from solmodel.spec import ACL_COMMIT_BOUND, ACL_TABLES, NUM_CLASSES

FILL = 0.95
FILL_PAUSE = 0.95
ACL_UPDATES = 600
ACL_SHARE = 0.2
ROUTE_SHARE = 0.2
ACL_LOOKUP_SHARE = 0.4
ACL_OPCODES = (Opcode.ACL_INSERT, Opcode.ACL_DELETE)
PROGRESS_EVERY = 100
INTERIM_EVERY = 50


class RouterBench(RouteBench):
    """RouteBench with both ACL tables managed at once and the trie depth of every route update."""

    acl_tables = ()

    def request(self):
        if not self.acl_tables:
            return super().request()
        if self.rng.random() < ACL_LOOKUP_SHARE or not self.tables:
            return self.acl.lookup(self.rng.choice(self.acl_tables))
        return self.views[self.rng.choice(self.tables)].lookup()

    async def manage_rules(self, rules, table, banks):
        """Both ACL tables share one rule view, because rule ids are shared."""
        record = await self.env.command(table_mode(self.tag(), table, True))
        if record.seen.status != Status.OK:
            self.env.error(f"TABLE_MODE managed on {table.name}: {record.seen.describe()}")
        for rank, bank in enumerate(banks):
            await self.env.command(bank_move(self.tag(), bank, table, rank))
        rules.banks[table] = len(banks)

    def route_update(self, view, fill):
        """Beats of one BGP-like update and the trie depth of its route."""
        beats = view.update(fill)
        command = Command(beats)
        key = view.key(command.vrf, beats[1], command.prefix_length)
        keys = set(view.live) | {key}
        depth = trie_depths(view.table, keys).get(key, 0)
        return beats, depth

    async def timed_route_update(self, view, fill):
        beats, depth = self.route_update(view, fill)
        record = await self.paced(beats)
        record.trie_depth = depth
        return record

    async def scrub_on(self):
        """Both sweeps are on from reset and are left on."""
        value = await self.env.check_read(Reg.SCRUB_CTRL)
        if value & 0x3 != 0x3:
            self.env.error(f"SCRUB_CTRL reads 0x{value:x}, both sweeps should run")

    async def scrub_passes(self):
        value, _ = await self.env.read(Reg.SCRUB_PASSES)
        return value, self.env.cycle

    def check_sweeps(self, start, end, what):
        """Sweeps completed between two reads, at least one per sweep bound of the cycles between them."""
        passes = end[0] - start[0]
        wanted = (end[1] - start[1]) // (self.env.config.scrub_bound + REPAIR_MARGIN)
        if passes < wanted:
            self.env.error(f"{what}: {passes} bank sweeps in {end[1] - start[1]} cycles, at least {wanted} expected")
        return passes

    def check_fill(self, table, count, what):
        """The model holds every entry the host view planned, at 95% of the table or more."""
        env = self.env
        held = len(env.model.routes[table]) if table in env.model.routes else sum(
            1 for rule in env.model.rules.values() if rule.table == table)
        capacity = env.model.capacity(table)
        if held != count or held < int(FILL * capacity):
            env.error(f"{what}: {table.name} holds {held} entries of {capacity}, the host view {count}, "
                      f"{int(FILL * capacity)} wanted")

    def unmeasured(self, table, opcodes, measured, what):
        """Every OK update of the table after the start of the measurement must have a latency."""
        count = sum(1 for record in self.records
                    if record.seen is not None and record.seen.status == Status.OK and record.seen.opcode in opcodes
                    and Command(record.beats).table == table and record.accept_cycle >= self.measure_from)
        if count != len(measured):
            self.env.error(f"{what}: {count - len(measured)} of {count} {table.name} updates have no commit cycle")

    async def sent(self, count, beats, what):
        """Queue one command and log the progress of long fills and update runs."""
        record = await self.paced(beats)
        if count and count % PROGRESS_EVERY == 0:
            self.env.log.info("%s: %d commands sent, cycle %d", what, count, self.env.cycle)
        return record

    def interim(self, table, what):
        """Latency so far, so that a run cut short still gives figures."""
        self.monitor.flush()
        found = self.latencies(table)
        if found:
            cycles = [latency for latency, _ in found]
            self.env.log.info("%s: so far %d updates, commit latency worst %d mean %.1f cycles, moves worst %d",
                              what, len(found), max(cycles), sum(cycles) / len(cycles),
                              max(record.seen.moves for _, record in found))

    def check_gaps(self, what):
        env = self.env
        first = next(record.index for record in env.lookups if record.cycle >= self.measure_from)
        if env.request_gaps(first):
            env.error(f"{what}: {env.request_gaps(first)} cycles without a request, so the stamps are not exact")

    # REPORTS

    def route_line(self, table, what):
        line = self.report(table, what)
        if line is None:
            return None
        self.unmeasured(table, (Opcode.ROUTE_INSERT, Opcode.ROUTE_DELETE), self.latencies(table), what)
        depths = [getattr(record, "trie_depth", 0) for _, record in self.latencies(table)]
        deepest = max(trie_depths(table, list(self.views[table].live)).values(), default=0)
        return f"{line}, trie depth of the updated routes worst {max(depths, default=0)}, deepest route at the end {deepest}"

    def acl_latencies(self, table):
        """Commit latency of the ACL updates: the cycle of the write that commit_seq names, less the last beat taken.

        The write is timed as for the routes, four cycles after the acceptance of lookup commit_seq, so both
        kinds are measured to the same edge.
        """
        env = self.env
        found = []
        for record in self.records:
            seen = record.seen
            if seen is None or seen.status != Status.OK or seen.opcode not in ACL_OPCODES:
                continue
            if Command(record.beats).table != table or record.accept_cycle < self.measure_from:
                continue
            cycle = env.commit_write_cycle(record)
            if cycle is not None:
                found.append((cycle - record.accept_cycle, record))
        return found

    def acl_interim(self, what):
        for table in self.acl_tables:
            found = self.acl_latencies(table)
            if found:
                cycles = [latency for latency, _ in found]
                self.env.log.info("%s, %s: so far %d updates, commit latency worst %d mean %.1f cycles, moves worst %d",
                                  what, table.name, len(found), max(cycles), sum(cycles) / len(cycles),
                                  max(record.seen.moves for _, record in found))

    def acl_line(self, table, what):
        env = self.env
        found = self.acl_latencies(table)
        if not found:
            env.error(f"{what}: no {table.name} update was measured")
            return None
        self.unmeasured(table, ACL_OPCODES, found, what)
        cycles = [latency for latency, _ in found]
        moves = [record.seen.moves for _, record in found]
        inserts = sum(1 for _, record in found if record.seen.opcode == Opcode.ACL_INSERT)
        line = (f"{what}: {len(found)} updates ({inserts} inserts), commit latency worst {max(cycles)} mean "
                f"{sum(cycles) / len(cycles):.1f} cycles (limit {ACL_COMMIT_BOUND}), moves worst {max(moves)} mean "
                f"{sum(moves) / len(moves):.2f}, {len(self.acl.rules_of(table))} rules")
        env.log.info("%s", line)
        worst = max(cycles)
        if worst > ACL_COMMIT_BOUND:
            slowest = next(record for latency, record in found if latency == worst)
            env.error(f"{what}: {Opcode(slowest.seen.opcode).name} tag 0x{slowest.seen.tag:04x} committed {worst} "
                      f"cycles after its last beat, over {ACL_COMMIT_BOUND}")
        return line


async def route_sizes(dut, seed, table, banks, acl_table, acl_bank, updates, what):
    """One route table at 95% of several banks, updated under a lookup every cycle with ACL updates between."""
    bench = await RouterBench.start(dut, seed=seed)
    env = bench.env
    await bench.scrub_on()
    view = await bench.manage(table, banks, defaults=table == Table.R6)
    await bench.manage_acl(acl_table, [acl_bank])
    acl = bench.acl
    bench.sparse(FILL_PAUSE)
    bench.traffic()

    # Chains of six reach the move bound, one per bank of the table
    for _ in banks:
        for key in view.family(chain=MAX_CHAIN):
            await bench.paced(view.insert(key))
    for count, key in enumerate(view.build(int(FILL * view.capacity) - len(view.live))):
        await bench.sent(count, view.insert(key), f"{what}, fill")
    for _ in range(int(FILL * acl.capacity(acl_table))):
        await bench.paced(acl.insert(acl_table))
    await bench.drain()
    bench.check_fill(table, len(view.live), what)
    bench.check_fill(acl_table, len(acl.rules_of(acl_table)), what)
    longest = ChainForest(table, view.live).longest_chain()
    if longest != MAX_CHAIN:
        env.error(f"{what}: the generated table's longest chain is {longest}, not {MAX_CHAIN}")
    env.log.info("%s: %d routes in %d entries, %d %s rules", what, len(view.live), view.capacity,
                 len(acl.rules_of(acl_table)), acl_table.name)

    await bench.dense()
    bench.start_measuring()
    passes = await bench.scrub_passes()
    for count in range(updates):
        if count and count % INTERIM_EVERY == 0:
            bench.interim(table, what)
        if bench.rng.random() < ACL_SHARE:
            await bench.paced(acl.random_command(acl_table, FILL))
        else:
            await bench.timed_route_update(view, FILL)
    await bench.drain()
    passes = bench.check_sweeps(passes, await bench.scrub_passes(), what)
    await bench.quiet()
    bench.check_gaps(what)
    line = bench.route_line(table, what)
    if line:
        env.log.info("SUMMARY %s, %d bank sweeps during the updates", line, passes)
    await bench.finish()


async def acl_sizes(dut, seed, banks, route_bank, what):
    """A4 and A6 at 95% of two banks each, updated under a lookup every cycle with route updates between."""
    bench = await RouterBench.start(dut, seed=seed)
    env = bench.env
    await bench.scrub_on()
    view = await bench.manage(Table.R4, [route_bank])
    rules = AclRules(env.config, bench.rng, bench.profiles, bench.ranges, classes=list(range(NUM_CLASSES)))
    for table in ACL_TABLES:
        await bench.manage_rules(rules, table, banks[table])
    bench.acl = rules
    bench.acl_tables = ACL_TABLES
    bench.sparse(FILL_PAUSE)
    bench.traffic()

    for key in view.build(int(FILL * view.capacity)):
        await bench.paced(view.insert(key))
    for table in ACL_TABLES:
        for count in range(int(FILL * rules.capacity(table))):
            await bench.sent(count, rules.insert(table), f"{what}, {table.name} fill")
    await bench.drain()
    bench.check_fill(Table.R4, len(view.live), what)
    for table in ACL_TABLES:
        bench.check_fill(table, len(rules.rules_of(table)), what)
    env.log.info("%s: %d A4 and %d A6 rules, %d R4 routes", what, len(rules.rules_of(Table.A4)),
                 len(rules.rules_of(Table.A6)), len(view.live))

    await bench.dense()
    bench.start_measuring()
    passes = await bench.scrub_passes()
    for count in range(ACL_UPDATES):
        if count and count % INTERIM_EVERY == 0:
            bench.acl_interim(what)
        if bench.rng.random() < ROUTE_SHARE:
            await bench.timed_route_update(view, FILL)
        else:
            await bench.paced(rules.random_command(bench.rng.choice(ACL_TABLES), FILL))
    await bench.drain()
    passes = bench.check_sweeps(passes, await bench.scrub_passes(), what)
    await bench.quiet()
    bench.check_gaps(what)
    for table in ACL_TABLES:
        line = bench.acl_line(table, f"{what}, {table.name} over {len(banks[table])} banks")
        if line:
            env.log.info("SUMMARY %s, %d bank sweeps during the updates", line, passes)
    await bench.finish()


@cocotb.test(timeout_time=40000, timeout_unit="us")
async def router_sizes_r4(dut):
    """R4 at 95% of eight banks with chains up to six, commit latency against 256 cycles."""
    await route_sizes(dut, 611, Table.R4, list(range(8)), Table.A4, 8, 250, "router size R4, release, 8 banks")


@cocotb.test(timeout_time=20000, timeout_unit="us")
async def router_sizes_r6(dut):
    """R6 at 95% of four banks with chains up to six, commit latency against 640 cycles."""
    await route_sizes(dut, 612, Table.R6, [4, 5, 6, 7], Table.A6, 8, 300, "router size R6, release, 4 banks")


@cocotb.test(timeout_time=20000, timeout_unit="us")
async def router_sizes_acl(dut):
    """A4 and A6 at 95% of two banks each, commit latency against 384 cycles."""
    await acl_sizes(dut, 613, {Table.A4: [8, 9], Table.A6: [10, 11]}, 12, "router size ACL, release")
