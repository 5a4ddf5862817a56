import cocotb

from tcam_env import TcamEnv, build_config, random_pause
from commit_aim import CommitAimer, acl_aim
from solgen import AclRules, standard_profiles, standard_ranges
from solmodel import (
    RELEASE,
    Opcode,
    Reason,
    Reg,
    Status,
    Table,
    acl_delete,
    acl_insert,
    bank_move,
    hit_query_rule,
    slot_write,
    splice,
    table_mode,
)
from solmodel.commands import Command
from solmodel.spec import ACL_COMMIT_BOUND, DEST_NONE, NUM_CLASSES

ACL_TABLES = (Table.A4, Table.A6)


class AclBench:
    """Managed ACL tables under a lookup every cycle, with the update latency of every commit."""

    def __init__(self, env, rules):
        self.env = env
        self.rules = rules
        self.rng = env.rng
        self.records = []
        self.tables = ACL_TABLES
        self.measure_from = 0

    @classmethod
    async def start(cls, dut, config, seed, classes=None):
        env = TcamEnv(dut, seed=seed, config=config)
        await env.reset()
        await env.wait_init()
        profiles = standard_profiles()
        ranges = standard_ranges()
        for number, profile in profiles.items():
            await env.write_profile(number, profile)
        for index, port_range in enumerate(ranges):
            await env.write(Reg.RANGE + 4 * index, port_range.to_word())
        env.watch_routes()
        return cls(env, AclRules(config, env.rng, profiles, ranges, classes))

    async def manage(self, table, banks):
        """Set the table managed and give it banks."""
        env = self.env
        record = await env.command(table_mode(self.rules.next_tag(), table, True))
        assert record.seen.status == Status.OK, "TABLE_MODE managed on an ACL table was refused"
        for rank, bank in enumerate(banks):
            await env.command(bank_move(self.rules.next_tag(), bank, table, rank))
        self.rules.banks[table] = len(banks)

    def request(self):
        return self.rules.lookup(self.rng.choice(self.tables))

    def send(self, beats):
        record = self.env.send_command(beats)
        self.records.append(record)
        return record

    async def drain(self):
        for record in self.records:
            await self.env.wait_command(record)

    def latencies(self):
        """Cycles from the last beat of each ACL update to its commit write, four cycles after the first lookup
        that saw it."""
        env = self.env
        found = []
        for record in self.records:
            seen = record.seen
            if seen is None or seen.status != Status.OK or seen.opcode not in (Opcode.ACL_INSERT, Opcode.ACL_DELETE):
                continue
            if record.accept_cycle < self.measure_from:
                continue
            cycle = env.commit_write_cycle(record)
            if cycle is None:
                env.error(f"ACL update tag 0x{seen.tag:04x} has no commit cycle, so its latency is unknown")
                continue
            found.append((cycle - record.accept_cycle, record))
        return found

    def check_latency(self, what):
        env = self.env
        found = self.latencies()
        if not found:
            env.error(f"{what}: no ACL update was measured")
            return
        worst = max(latency for latency, _ in found)
        slowest = next(record for latency, record in found if latency == worst)
        command = Command(slowest.beats)
        env.log.info(
            "%s: ACL update latency over %d commits: worst %d, mean %.1f cycles (target %d)",
            what, len(found), worst, sum(latency for latency, _ in found) / len(found), ACL_COMMIT_BOUND,
        )
        env.log.info(
            "%s: slowest was %s of rule %d class %d in cycle %d, %d moves",
            what, Opcode(slowest.seen.opcode).name, command.rule_id, command.rule_class, slowest.accept_cycle,
            slowest.seen.moves,
        )
        moves = [record.seen.moves for _, record in found]
        env.log.info("%s: moves per update: worst %d, mean %.2f", what, max(moves), sum(moves) / len(moves))
        if worst > ACL_COMMIT_BOUND:
            env.error(f"{what}: an ACL update committed {worst} cycles after its last beat, over {ACL_COMMIT_BOUND}")

    async def check_valid_counts(self, table, banks):
        """The rows of a table's banks add up to its rules, wherever the engine placed them."""
        env = self.env
        total = 0
        for bank in banks:
            total += await env.check_read(Reg.VALID_COUNT + 4 * bank)
        expected = sum(rule.rows for rule in env.model.rules_of(table))
        if total != expected:
            env.error(f"VALID_COUNT of the {table.name} banks adds up to {total}, expected {expected}")


async def expect(env, beats, status, detail=0):
    """Run one command and check the status the test aims at (the model checks every field)."""
    record = await env.command(beats)
    if record.seen.status != status or record.seen.detail != detail:
        env.error(f"command {beats[0]:#x}: {record.seen.describe()}, aimed at status {status.name} detail {detail}")
    return record


def owned(monitor, table):
    """Banks of a table in rank order, as the bank-write monitor follows them."""
    monitor.flush()
    ranked = sorted((entry[1], bank) for bank, entry in enumerate(monitor.map)
                    if entry is not None and entry[0] == table)
    return [bank for _, bank in ranked]


async def move_bank(bench, monitor, beats):
    """Run one BANK_MOVE under lookups; when it succeeds, check its rank and slides against the pool before it."""
    env = bench.env
    command = Command(beats)
    table = Table(command.destination) if command.destination < DEST_NONE else None
    choices = []
    if table is not None and env.model.managed[table]:
        per_bank = env.config.entries_per_bank(table)
        monitor.flush()
        pools = monitor.pool_candidates(table)
        if command.bank in owned(monitor, table):
            pools = [(first, end - per_bank) for first, end in pools]
        choices = [splice(per_bank, first, end, command.rank) for first, end in pools]
    record = await env.command(beats)
    seen = record.seen
    if seen.status != Status.OK or not choices:
        return record
    taken = [choice for choice in choices if choice.count == seen.moves]
    rank = owned(monitor, table).index(command.bank)
    if not taken:
        env.error(f"BANK_MOVE of bank {command.bank} into {table.name}: {seen.moves} slides, the pool allows {choices}")
    elif rank != taken[0].rank:
        env.error(f"BANK_MOVE of bank {command.bank} into {table.name}: rank {rank}, expected {taken[0].rank}")
    elif seen.moves > env.config.entries_per_bank(table) // 2:
        env.error(f"BANK_MOVE of bank {command.bank} into {table.name}: {seen.moves} slides, over half a bank")
    env.log.info("BANK_MOVE of bank %d into %s: rank %d, %d slides %s", command.bank, table.name, rank,
                 seen.moves, taken[0].direction if taken else None)

    # The map read needs a quiet state
    env.stop_traffic()
    for word in range(env.config.bank_map_words):
        await env.check_read(Reg.BANK_MAP + 4 * word)
    env.start_traffic(bench.request)
    return record


@cocotb.test(timeout_time=1500, timeout_unit="us")
async def acl_commands(dut):
    """TABLE_MODE, bank moves of managed tables, rule ids, classes, hit bits and every managed status."""
    bench = await AclBench.start(dut, build_config(dut), seed=81)
    env = bench.env
    rules = bench.rules
    tag = rules.next_tag
    monitor = env.watch_routes()

    # MODES
    for table in (Table.R4, Table.R6):
        await expect(env, table_mode(tag(), table, True), Status.OK)
        await expect(env, table_mode(tag(), table, False), Status.OK)
    await expect(env, table_mode(tag(), Table.A4, True), Status.OK)
    await expect(env, table_mode(tag(), Table.A6, True), Status.OK)
    await env.check_read(Reg.TABLE_MODES)
    await expect(env, acl_insert(tag(), Table.A4, 3, 0x100, 0x1, 0, 0), Status.TABLE_FULL)
    await expect(env, acl_delete(tag(), Table.A4, 0x100), Status.KEY_MISSING)
    await expect(env, hit_query_rule(tag(), Table.A6, 0x100), Status.KEY_MISSING)

    # EMPTY MANAGED TABLES TAKE AND LOSE BANKS
    for bank, table, rank in ((2, Table.A4, 0), (3, Table.A4, 5), (4, Table.A6, 0), (3, Table.A4, 0),
                              (3, DEST_NONE, 0), (5, Table.A4, 1), (3, Table.A4, 9)):
        await expect(env, bank_move(tag(), bank, table, rank), Status.OK)
    for word in range(env.config.bank_map_words):
        await env.check_read(Reg.BANK_MAP + 4 * word)
    rules.banks[Table.A4] = 3
    rules.banks[Table.A6] = 1
    await expect(env, slot_write(tag(), Table.A4, 2, 0, 0, 0, 1), Status.MALFORMED, Reason.TABLE_MODE)

    # RULES
    # A6 takes 12 rules in its one bank, or half the bank where that is smaller, so its pool stays inside it
    env.start_traffic(bench.request)
    for _ in range(min(12, env.config.entries_per_bank(Table.A6) // 2)):
        for table in ACL_TABLES:
            await env.command(rules.insert(table))
    a4 = rules.rules_of(Table.A4)
    a6 = rules.rules_of(Table.A6)
    other_class = (rules.live[a4[0]].rule_class + 1) % 64
    await expect(env, acl_insert(tag(), Table.A4, other_class, a4[0], 0x5, 0, 0), Status.MALFORMED, Reason.RULE_CLASS)
    await expect(env, acl_insert(tag(), Table.A6, rules.live[a4[0]].rule_class, a4[0], 0x5, 0, 0),
                 Status.MALFORMED, Reason.RULE_CLASS)
    await expect(env, acl_delete(tag(), Table.A6, a4[0]), Status.KEY_MISSING)
    await expect(env, hit_query_rule(tag(), Table.A6, a4[0]), Status.KEY_MISSING)
    await expect(env, acl_insert(tag(), Table.A4, 64, rules.free_id(), 0x5, 0, 0), Status.MALFORMED, Reason.CLASS_RANGE)
    await expect(env, acl_insert(tag(), Table.A4, 1, rules.free_id(), 0x5, 1, 0),
                 Status.MALFORMED, Reason.VALUE_UNDER_DONT_CARE)
    await expect(env, acl_delete(tag(), Table.A4, a4[0]) + [0], Status.MALFORMED, Reason.BEAT_COUNT)
    await expect(env, hit_query_rule(tag(), Table.A6, a6[0])[:1], Status.MALFORMED, Reason.BEAT_COUNT)

    # HIT BITS BY RULE ID
    await env.cycles(200)
    for rule_id in a4 + a6:
        table = rules.live[rule_id].table
        await env.command(rules.query(table, rule_id, clear=rules.rng.random() < 0.5))
    await env.cycles(200)
    for rule_id in a4[:4] + a6[:4]:
        await env.command(rules.query(rules.live[rule_id].table, rule_id))
        await env.command(rules.replace(rule_id))
        await env.command(rules.query(rules.live[rule_id].table, rule_id))

    # BANK MOVES WHILE THE TABLES HOLD RULES
    # Bank 6 joins A4 where a boundary meets the pool, then A6, whose pool lies inside bank 4
    for beats in (bank_move(tag(), 6, Table.A4, 0), bank_move(tag(), 6, Table.A6, 3)):
        record = await move_bank(bench, monitor, beats)
        if record.seen.status != Status.OK:
            env.error(f"empty bank 6 into a managed table with rules: {record.seen.describe()}")
    await expect(env, bank_move(tag(), 4, DEST_NONE), Status.MALFORMED, Reason.BANK_NOT_EMPTY)
    for beats in (bank_move(tag(), 3, DEST_NONE), bank_move(tag(), 2, Table.A4, 2), bank_move(tag(), 5, Table.A6)):
        record = await move_bank(bench, monitor, beats)
        if record.seen.status != Status.OK and record.seen.detail != Reason.BANK_NOT_EMPTY:
            env.error(f"bank move of a managed table with rules: {record.seen.describe()}")
    await expect(env, table_mode(tag(), Table.A4, False), Status.MALFORMED, Reason.TABLE_OWNS_BANKS)
    env.stop_traffic()
    banks = {table: owned(monitor, table) for table in ACL_TABLES}
    env.log.info("after the bank moves A4 has banks %s and A6 banks %s", banks[Table.A4], banks[Table.A6])
    for table in ACL_TABLES:
        rules.banks[table] = len(banks[table])
        if env.model.capacity(table) != rules.capacity(table):
            env.error(f"{table.name} has room for {env.model.capacity(table)} rules, expected {rules.capacity(table)}")
    for word in range(env.config.bank_map_words):
        await env.check_read(Reg.BANK_MAP + 4 * word)
    await bench.check_valid_counts(Table.A4, banks[Table.A4])
    await bench.check_valid_counts(Table.A6, banks[Table.A6])

    # THE TABLES TAKE RULES AT THEIR NEW SIZE
    env.start_traffic(bench.request)
    for _ in range(4):
        await expect(env, rules.insert(Table.A4), Status.OK)
    while not rules.is_full(Table.A6):
        await expect(env, rules.insert(Table.A6), Status.OK)
    await expect(env, rules.insert(Table.A6), Status.TABLE_FULL)
    env.stop_traffic()
    if len(env.model.held(Table.A6)) != rules.capacity(Table.A6):
        env.error(f"the full A6 holds {len(env.model.held(Table.A6))} rules, expected {rules.capacity(Table.A6)}")
    await bench.check_valid_counts(Table.A4, banks[Table.A4])
    await bench.check_valid_counts(Table.A6, banks[Table.A6])

    # EMPTIED TABLES GIVE THEIR BANKS BACK
    env.start_traffic(bench.request)
    for rule_id in list(rules.live):
        await env.command(rules.delete(rules.live[rule_id].table, rule_id))
    env.stop_traffic()
    for bank in banks[Table.A4] + banks[Table.A6]:
        await expect(env, bank_move(tag(), bank, DEST_NONE), Status.OK)
    await expect(env, table_mode(tag(), Table.A4, False), Status.OK)
    await env.check_read(Reg.TABLE_MODES)
    for table in Table:
        await env.check_read(Reg.UPDATE_CNT + 16 * table)
    for addr in (Reg.CMD_ERR_CNT, Reg.IRQ_STATUS):
        await env.check_read(addr)
    await env.finish()


async def run_fill(dut, config, seed, table, banks, fill, commands, classes=None, aimed=30):
    """Random inserts, deletes, replaces and queries of rules to the fill level, then to full, all timed."""
    bench = await AclBench.start(dut, config, seed, classes)
    env = bench.env
    rules = bench.rules
    rng = bench.rng
    bench.tables = (table,)
    await bench.manage(table, banks)
    env.cpl_sink.set_pause_generator(random_pause(rng, 0.3))

    # Inserts up to the fill level with a lookup in about one cycle of five, to save run time
    env.req_source.set_pause_generator(random_pause(rng, 0.8))
    env.start_traffic(bench.request)
    while len(rules.rules_of(table)) < int(fill * rules.capacity(table)):
        if env.cmd_source.count() < 2:
            bench.send(rules.insert(table))
        await env.cycles(1)
    await bench.drain()
    env.log.info("%s holds %d of %d rules", table.name, len(rules.rules_of(table)), rules.capacity(table))

    # From here a lookup every cycle, so that every commit is timed
    env.req_source.clear_pause_generator()
    env.req_source.pause = False
    await env.cycles(8)
    bench.measure_from = env.cycle
    for _ in range(commands):
        bench.send(rules.random_command(table, fill))
        while env.cmd_source.count() >= 2:
            await env.cycles(1)

    # Rules that match every key leave before the aimed updates. Such a rule ties with every update of its
    # class and hides every update of a later class, so no lookup could tell those updates apart.
    for rule_id in rules.rules_of(table):
        if not rules.live[rule_id].mask:
            bench.send(rules.delete(table, rule_id))
            while env.cmd_source.count() >= 2:
                await env.cycles(1)

    # Updates one at a time at the fill level, each under lookups aimed at the rule it changes
    await bench.drain()
    aimer = CommitAimer(env, bench.request)
    env.stop_traffic()
    env.start_traffic(aimer.request)
    for _ in range(aimed):
        aim = acl_aim(aimer, rules, table, fill)
        if aim is not None:
            await aimer.run(aim)
    env.stop_traffic()
    env.start_traffic(bench.request)

    # To full, one insert past it, and replaces in the full table
    while not rules.is_full(table):
        bench.send(rules.insert(table))
        while env.cmd_source.count() >= 2:
            await env.cycles(1)
    full = bench.send(rules.insert(table))
    live = rules.rules_of(table)
    for rule_id in rng.sample(live, 6):
        bench.send(rules.replace(rule_id))
        bench.send(rules.query(table, rule_id))
    await bench.drain()
    if full.seen.status != Status.TABLE_FULL:
        env.error(f"insert into the full {table.name} table: {full.seen.describe()}")

    # Free a few entries and fill them again
    for rule_id in rng.sample(live, 5):
        bench.send(rules.delete(table, rule_id))
    for _ in range(5):
        bench.send(rules.insert(table))

    # Inserts at both ends of the class range cross the most classes
    for _ in range(3):
        for rule_class in (0, NUM_CLASSES - 1):
            bench.send(rules.delete(table, rng.choice(rules.rules_of(table))))
            bench.send(rules.insert(table, rule_class))
    await bench.drain()
    env.stop_traffic()
    env.cpl_sink.clear_pause_generator()
    env.cpl_sink.pause = False
    await env.quiet()
    first = next(record.seq for record in env.lookups if record.cycle >= bench.measure_from)
    if env.request_gaps(first):
        env.error(f"{env.request_gaps(first)} cycles without a request, so the latency is not exact")
    bench.check_latency(f"{table.name} with {len(banks)} bank(s)")
    line = aimer.report(table, ACL_COMMIT_BOUND, f"{table.name} with {len(banks)} bank(s), aimed lookups")
    if line:
        env.log.info("SUMMARY %s", line)
    await bench.check_valid_counts(table, banks)
    for addr in (Reg.UPDATE_CNT + 16 * table, Reg.LOOKUP_CNT + 16 * table, Reg.HIT_CNT + 16 * table,
                 Reg.CMD_ERR_CNT):
        await env.check_read(addr)
    await env.finish()


@cocotb.test(timeout_time=1500, timeout_unit="us")
async def acl_fill_a6(dut):
    """A6 with room for 64 rules (one release bank) to 95%, then to full."""
    # Smaller builds take as many banks as hold the rules of one release bank, so that the class
    # crossings and move counts behind the latency figure stay those of the release size
    config = build_config(dut)
    count = -(-RELEASE.entries_per_bank(Table.A6) // config.entries_per_bank(Table.A6))
    banks = [(9 + rank) % config.num_banks for rank in range(count)]
    await run_fill(dut, config, seed=82, table=Table.A6, banks=banks, fill=0.95, commands=40)
