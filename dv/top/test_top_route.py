import cocotb

from tcam_env import INIT_BOUND, TcamEnv, build_config, random_pause
from solgen import AclRules, RouteTable, route_query, standard_profiles, standard_ranges
from solmodel import (
    Opcode,
    Reg,
    Status,
    Table,
    bank_move,
    make_key,
    splice,
    table_mode,
)
from solmodel.commands import Command
from solmodel.spec import DEST_NONE, ID_VALUE, RELEASE

ROUTE_COMMIT_BOUND = {Table.R4: 256, Table.R6: 640}
UPDATES = (Opcode.ROUTE_INSERT, Opcode.ROUTE_DELETE)
CPL_PAUSE = 0.4
ROUTE_ONLY_PROFILE = 2


class RouteBench:
    """Managed route tables under a lookup every cycle, with the commit latency of every update."""

    def __init__(self, env, profiles, ranges):
        self.env = env
        self.rng = env.rng
        self.profiles = profiles
        self.ranges = ranges
        self.views = {}
        self.records = []
        self.tables = []
        self.acl = None
        self.measure_from = 0
        self.start_chain = {}
        self.monitor = env.watch_routes()

    @classmethod
    async def start(cls, dut, seed, config=None, backpressure=CPL_PAUSE):
        config = config or build_config(dut)
        env = TcamEnv(dut, seed=seed, config=config)
        await env.reset()
        await env.wait_init()
        profiles = standard_profiles()
        ranges = standard_ranges()
        for number, profile in profiles.items():
            await env.write_profile(number, profile)
        for index, port_range in enumerate(ranges):
            await env.write(Reg.RANGE + 4 * index, port_range.to_word())
        bench = cls(env, profiles, ranges)
        if backpressure:
            env.cpl_sink.set_pause_generator(random_pause(env.rng, backpressure))
        return bench

    def tag(self):
        return self.rng.getrandbits(16)

    def scaled(self, count):
        """A route count chosen for release-size banks, in proportion on banks of fewer rows."""
        return max(1, count * self.env.config.bank_rows // RELEASE.bank_rows)

    async def manage(self, table, banks, **options):
        """Set a route table managed, give it banks and return its host view."""
        env = self.env
        record = await env.command(table_mode(self.tag(), table, True))
        if record.seen.status != Status.OK:
            env.error(f"TABLE_MODE managed on {table.name}: {record.seen.describe()}")
        for rank, bank in enumerate(banks):
            await env.command(bank_move(self.tag(), bank, table, rank))
        view = RouteTable(table, self.rng, capacity=len(banks) * env.config.entries_per_bank(table),
                          profiles=self.profiles, **options)
        self.views[table] = view
        if table not in self.tables:
            self.tables.append(table)
        return view

    async def manage_acl(self, table, banks):
        env = self.env
        await env.command(table_mode(self.tag(), table, True))
        for rank, bank in enumerate(banks):
            await env.command(bank_move(self.tag(), bank, table, rank))
        self.acl = AclRules(env.config, self.rng, self.profiles, self.ranges)
        self.acl.banks[table] = len(banks)
        self.acl_table = table

    async def release(self, table, banks):
        """Give an empty table's banks back and set it raw."""
        for bank in banks:
            await self.expect(bank_move(self.tag(), bank, DEST_NONE), Status.OK)
        await self.expect(table_mode(self.tag(), table, False), Status.OK)
        self.tables.remove(table)
        del self.views[table]

    # TRAFFIC

    def request(self):
        rng = self.rng
        if self.acl is not None and (rng.random() < 0.25 or not self.tables):
            return self.acl.lookup(self.acl_table)
        if not self.tables:
            return rng.getrandbits(256), ROUTE_ONLY_PROFILE | rng.getrandbits(16) << 4
        table = rng.choice(self.tables)
        return self.views[table].lookup()

    def traffic(self):
        self.env.start_traffic(self.request)

    def sparse(self, busy=0.8):
        """A lookup in about one cycle of five, to save run time while tables are built."""
        self.env.req_source.set_pause_generator(random_pause(self.rng, busy))

    async def dense(self):
        """A lookup every cycle from here on."""
        self.env.req_source.clear_pause_generator()
        self.env.req_source.pause = False
        await self.env.cycles(8)

    def start_measuring(self):
        self.measure_from = self.env.cycle
        self.start_chain = {table: self.env.model.longest_chain(table) for table in self.tables}

    def send(self, beats):
        record = self.env.send_command(beats)
        self.records.append(record)
        return record

    async def paced(self, beats, depth=2):
        """Queue a command, keeping at most depth commands waiting at the port."""
        record = self.send(beats)
        while self.env.cmd_source.count() >= depth:
            await self.env.cycles(1)
        return record

    async def drain(self):
        for record in self.records:
            await self.env.wait_command(record)

    async def run(self, beats):
        record = self.send(beats)
        await self.env.wait_command(record)
        return record

    async def expect(self, beats, status, detail=None, moves=None):
        """Run one command and check the status it is aimed at (the model checks every field)."""
        record = await self.run(beats)
        seen = record.seen
        if seen.status != status or (detail is not None and seen.detail != detail) or (
                moves is not None and seen.moves != moves):
            self.env.error(f"command {Command(beats).opcode:#x}: {seen.describe()}, aimed at {status.name}"
                           + (f" detail {detail}" if detail is not None else "")
                           + (f" moves {moves}" if moves is not None else ""))
        return record

    async def fill(self, table, keys, depth=2):
        view = self.views[table]
        for key in keys:
            await self.paced(view.insert(key), depth)
        await self.drain()

    async def quiet(self):
        self.env.stop_traffic()
        await self.env.quiet()

    # PLACEMENT SEEN BY THE MONITOR

    def position(self, table, key):
        self.monitor.flush()
        found = [position for position, other in self.monitor.positions[table].items() if other == key]
        return found[0] if found else None

    def pool(self, table):
        self.monitor.flush()
        return self.monitor.pool[table]

    # LATENCY

    def latencies(self, table):
        """Cycles from the last beat of each OK update of the table to its commit write."""
        env = self.env
        found = []
        for record in self.records:
            seen = record.seen
            if seen is None or seen.status != Status.OK or seen.opcode not in UPDATES:
                continue
            if Command(record.beats).table != table or record.accept_cycle < self.measure_from:
                continue
            stamped = env.commit_write_cycle(record)
            written = getattr(record, "commit_write", None)
            if written is not None and stamped is not None and written != stamped:
                env.error(f"{table.name} command tag 0x{seen.tag:04x}: commit write in cycle {written}, "
                          f"but its commit number {seen.commit_seq} names a write in cycle {stamped}")
            cycle = written if written is not None else stamped
            if cycle is not None:
                found.append((cycle - record.accept_cycle, record))
        return found

    def report(self, table, what):
        """One summary line per table; fails only on the commit bound."""
        env = self.env
        self.monitor.flush()
        found = self.latencies(table)
        if not found:
            env.error(f"{what}: no {table.name} update was measured")
            return None
        cycles = [latency for latency, _ in found]
        moves = [record.seen.moves for _, record in found]
        lapses = [record.lapses for _, record in found if getattr(record, "lapses", None)]
        commands = sum(1 for count, _ in lapses if count)
        prefixes = max((count for count, _ in lapses), default=0)
        excess = max((excess for _, excess in lapses), default=0)
        view = self.views.get(table)
        chain = env.model.longest_chain(table)
        if table in self.start_chain:
            chain = f"{self.start_chain[table]} at the start, {chain} at the end"
        line = (f"{what}: {len(found)} updates, commit latency worst {max(cycles)} mean {sum(cycles) / len(cycles):.1f} "
                f"cycles (limit {ROUTE_COMMIT_BOUND[table]}), moves worst {max(moves)} mean "
                f"{sum(moves) / len(moves):.2f}, longest chain {chain}, {len(view.live) if view else 0} routes, "
                f"distance bound lapsed after {commands} commands (at most {prefixes} prefixes, excess {excess})")
        env.log.info("%s", line)
        worst = max(cycles)
        if worst > ROUTE_COMMIT_BOUND[table]:
            slowest = next(record for latency, record in found if latency == worst)
            env.error(f"{what}: {Opcode(slowest.seen.opcode).name} tag 0x{slowest.seen.tag:04x} committed {worst} "
                      f"cycles after its last beat, over {ROUTE_COMMIT_BOUND[table]}")
        return line

    def lapse_note(self, record, what):
        self.monitor.flush()
        lapses = getattr(record, "lapses", None)
        if lapses and lapses[0]:
            self.env.log.info("%s: distance bound lapsed for %d prefixes (largest excess %d), %d moves",
                              what, lapses[0], lapses[1], record.seen.moves)
        else:
            self.env.log.info("%s: distance bound held, %d moves", what, record.seen.moves)

    async def finish(self):
        self.env.stop_traffic()
        await self.drain()
        self.env.cpl_sink.clear_pause_generator()
        self.env.cpl_sink.pause = False
        await self.env.finish()


def chain(view, vrf, address, lengths):
    return [view.key(vrf, address, length) for length in lengths]


# DIRECTED CORNERS

@cocotb.test(timeout_time=600, timeout_unit="us")
async def route_full_table(dut):
    """A full R4 table refuses a new key with no move and still takes a rewrite; no bank is full too.

    A bank that joins the full table takes the entries on the near side of the closed pool, and the
    table then fills a second bank.
    """
    bench = await RouteBench.start(dut, seed=301)
    env = bench.env
    view = await bench.manage(Table.R4, [0])
    await bench.expect(table_mode(bench.tag(), Table.R6, True), Status.OK)
    bench.sparse()
    bench.traffic()
    await bench.fill(Table.R4, view.build(view.capacity))
    await bench.dense()
    if len(env.model.routes[Table.R4]) != view.capacity:
        env.error(f"R4 holds {len(env.model.routes[Table.R4])} routes, expected {view.capacity}")
    full = view.new_key()
    await bench.expect(view.insert(full), Status.TABLE_FULL, moves=0)
    present = bench.rng.choice(view.keys())
    await bench.expect(view.insert(present), Status.OK, moves=0)
    await bench.expect(view.delete(full), Status.KEY_MISSING, moves=0)
    no_bank = make_key(Table.R6, 1, 0x20010DB8 << 96, 32)
    await bench.expect(route_query(bench.tag(), Table.R6, no_bank), Status.KEY_MISSING)
    wide = RouteTable(Table.R6, bench.rng, capacity=0)
    await bench.expect(wide.insert(no_bank), Status.TABLE_FULL, moves=0)
    await bench.expect(bank_move(bench.tag(), 0, DEST_NONE), Status.MALFORMED)

    # Bank 5 joins the full table
    per_bank = env.config.entries_per_bank(Table.R4)
    bench.monitor.flush()
    choices = [splice(per_bank, first, end, 0) for first, end in bench.monitor.pool_candidates(Table.R4)]
    joined = await bench.expect(bank_move(bench.tag(), 5, Table.R4, 0), Status.OK)
    bench.monitor.flush()
    rank = bench.monitor.map[5][1] if bench.monitor.map[5] is not None else None
    taken = [choice for choice in choices if choice.count == joined.seen.moves]
    if not taken:
        env.error(f"bank 5 joined the full R4 with {joined.seen.moves} slides, the pool allows {choices}")
    elif rank != taken[0].rank:
        env.error(f"bank 5 joined the full R4 at rank {rank}, expected {taken[0].rank}")
    if joined.seen.moves > per_bank // 2:
        env.error(f"bank 5 joined the full R4 with {joined.seen.moves} slides, over half a bank")
    env.log.info("bank 5 joined the full R4 at rank %s with %d slides", rank, joined.seen.moves)
    view.capacity += per_bank
    if env.model.capacity(Table.R4) != view.capacity:
        env.error(f"R4 has room for {env.model.capacity(Table.R4)} routes after the join, expected {view.capacity}")

    # The refused key goes in now, and the table fills its second bank
    await bench.expect(view.insert(full), Status.OK)
    bench.sparse()
    await bench.fill(Table.R4, view.build(view.capacity - len(view.live)))
    await bench.dense()
    if len(env.model.routes[Table.R4]) != view.capacity:
        env.error(f"R4 holds {len(env.model.routes[Table.R4])} routes, expected {view.capacity}")
    await bench.expect(view.insert(view.build(1)[0]), Status.TABLE_FULL, moves=0)

    # Prefix checks of the route form, state checks for HIT_QUERY
    bad = make_key(Table.R4, 1, 0x0A000000, 8)._replace(address=0x0A000001)
    await bench.expect(route_query(bench.tag(), Table.R4, bad), Status.MALFORMED, detail=5)
    await bench.expect(route_query(bench.tag(), Table.R4, bad._replace(length=33)), Status.MALFORMED, detail=4)
    await bench.expect(view.insert(bad), Status.MALFORMED, detail=5)
    view.live.pop(bad, None)
    view.by_vrf[bad.vrf].discard(bad)
    await bench.expect(view.delete(bad._replace(length=40)), Status.MALFORMED, detail=4)
    await bench.quiet()
    await env.check_read(Reg.TABLE_MODES)
    for word in range(env.config.bank_map_words):
        await env.check_read(Reg.BANK_MAP + 4 * word)
    rows = 0
    for bank in (0, 5):
        rows += await env.check_read(Reg.VALID_COUNT + 4 * bank)
    if rows != view.capacity:
        env.error(f"VALID_COUNT of banks 0 and 5 adds up to {rows}, expected {view.capacity}")
    await env.check_read(Reg.UPDATE_CNT)
    await env.check_read(Reg.CMD_ERR_CNT)
    bench.report(Table.R4, "full R4 table")
    await bench.finish()


@cocotb.test(timeout_time=600, timeout_unit="us")
async def route_delete_next_to_pool(dut):
    """Deletes of the longest chain's members next to the pool, above and below it."""
    bench = await RouteBench.start(dut, seed=302)
    env = bench.env
    view = await bench.manage(Table.R4, [2])
    bench.sparse()
    bench.traffic()
    keys = view.build(bench.scaled(150))
    longest = chain(view, 7, 0x0A0B0C0D, (8, 12, 16, 20, 24, 28))
    view.vrfs.append(7)
    split = len(keys) * 2 // 5
    order = keys[:split] + longest[::2] + keys[split:] + longest[1::2]
    await bench.fill(Table.R4, order)
    await bench.dense()
    for side in ("above", "below", "above", "below"):
        first, end = bench.pool(Table.R4)
        placed = {key: bench.position(Table.R4, key) for key in longest}
        on_side = [key for key, position in placed.items() if (position < first) == (side == "above")]
        if not on_side:
            env.log.info("no member of the longest chain lies %s the pool", side)
            continue
        target = min(on_side, key=lambda key: first - 1 - placed[key] if side == "above" else placed[key] - end)
        edge = placed[target] in (first - 1, end)
        record = await bench.expect(view.delete(target), Status.OK)
        bench.lapse_note(record, f"delete of /{target.length} {side} the pool "
                                 f"({'next to it' if edge else 'nearest to it on its side'})")
        await bench.expect(view.insert(target), Status.OK)

    # The member farthest from the pool on each side needs the longest ripple
    for side in ("above", "below"):
        first, end = bench.pool(Table.R4)
        placed = {key: bench.position(Table.R4, key) for key in longest}
        on_side = [key for key, position in placed.items() if (position < first) == (side == "above")]
        if not on_side:
            continue
        target = max(on_side, key=lambda key: first - 1 - placed[key] if side == "above" else placed[key] - end)
        record = await bench.expect(view.delete(target), Status.OK)
        bench.lapse_note(record, f"delete of /{target.length} {side} the pool, "
                                 f"{abs(placed[target] - (first - 1 if side == 'above' else end))} positions from it")
        await bench.expect(view.insert(target), Status.OK)
    bench.report(Table.R4, "deletes next to the pool")
    await bench.finish()


@cocotb.test(timeout_time=600, timeout_unit="us")
async def route_corner_lengths(dut):
    """/0, /32 and /128 prefixes and a /0 per VRF as the default route."""
    bench = await RouteBench.start(dut, seed=303)
    env = bench.env
    v4 = await bench.manage(Table.R4, [3], defaults=True)
    v6 = await bench.manage(Table.R6, [4, 5], defaults=True)
    bench.traffic()
    for view in (v4, v6):
        await bench.fill(view.table, view.build(bench.scaled(40)))
        host = view.key(2, bench.rng.getrandbits(view.bits), view.bits)
        await bench.expect(view.insert(host), Status.OK)
        for vrf in view.vrfs:
            default = view.key(vrf, 0, 0)
            await bench.expect(view.insert(default), Status.OK, moves=0)
        await env.cycles(300)
        await bench.expect(view.delete(view.key(view.vrfs[0], 0, 0)), Status.OK)
        await bench.expect(view.delete(host), Status.OK)
        await env.cycles(200)
        await bench.run(view.insert(host))
        await bench.run(view.insert(view.key(view.vrfs[0], 0, 0)))
    await env.cycles(300)
    bench.report(Table.R4, "corner lengths R4")
    bench.report(Table.R6, "corner lengths R6")
    await bench.finish()


@cocotb.test(timeout_time=400, timeout_unit="us")
async def route_r8(dut):
    """Insert P8, P16, P20, P24 and P28 on one chain, then delete P8 and P16."""
    bench = await RouteBench.start(dut, seed=304)
    view = await bench.manage(Table.R4, [1])
    bench.traffic()
    await bench.fill(Table.R4, view.build(bench.scaled(30)))
    keys = chain(view, 9, 0xC0A80101, (8, 16, 20, 24, 28))
    view.vrfs.append(9)
    for key in keys:
        record = await bench.expect(view.insert(key), Status.OK)
        bench.lapse_note(record, f"R8 insert of /{key.length}")
    for key in keys[:2]:
        record = await bench.expect(view.delete(key), Status.OK)
        bench.lapse_note(record, f"R8 delete of /{key.length}")
    await bench.env.cycles(200)
    bench.report(Table.R4, "R8")
    await bench.finish()


S2_PREFIXES = ["", "0", "000", "001", "010", "011", "0000", "0010", "0100", "0110",
               "00000", "00100", "01000", "01100"]


def s2_keys(view, vrf, base_length=8, base=0x0A):
    """The S2 prefixes of doc/placement.rst below a /8 of one VRF."""
    keys = []
    for bits in S2_PREFIXES:
        length = base_length + len(bits)
        value = (base << len(bits) | (int(bits, 2) if bits else 0)) << (view.bits - length)
        keys.append(view.key(vrf, value, length))
    return keys


@cocotb.test(timeout_time=400, timeout_unit="us")
async def route_s2(dut):
    """S2 of doc/placement.rst scaled to the route key; the distance lapse is reported, not failed."""
    bench = await RouteBench.start(dut, seed=305)
    view = await bench.manage(Table.R4, [6])
    bench.traffic()
    keys = s2_keys(view, 11)
    view.vrfs = [11]
    for key in keys:
        await bench.paced(view.insert(key))
    await bench.drain()
    for key in keys[:2]:
        record = await bench.expect(view.delete(key), Status.OK)
        bench.lapse_note(record, f"S2 delete of /{key.length}")
    await bench.env.cycles(200)
    bench.report(Table.R4, "S2")
    await bench.finish()


@cocotb.test(timeout_time=400, timeout_unit="us")
async def route_same_key_back_to_back(dut):
    """Insert and delete of one key in consecutive commands, and the reverse, while lookups aim at it."""
    bench = await RouteBench.start(dut, seed=306)
    view = await bench.manage(Table.R4, [7])
    bench.traffic()
    await bench.fill(Table.R4, view.build(bench.scaled(120)))
    for _ in range(12):
        key = view.new_key() if bench.rng.random() < 0.5 else bench.rng.choice(view.keys())
        if key in view.live:
            bench.send(view.delete(key))
            bench.send(view.insert(key))
        else:
            bench.send(view.insert(key))
            bench.send(view.delete(key))
        bench.send(view.insert(key))
        await bench.drain()
    bench.report(Table.R4, "same key back to back")
    await bench.finish()


@cocotb.test(timeout_time=400, timeout_unit="us")
async def route_hit_query_after_move(dut):
    """The hit bit of a route follows it when it moves between hits."""
    bench = await RouteBench.start(dut, seed=307)
    env = bench.env
    view = await bench.manage(Table.R4, [8])
    await bench.fill(Table.R4, view.build(bench.scaled(60)))
    target = view.key(13, 0x0A140000, 16)
    view.vrfs.append(13)
    await bench.expect(view.insert(target), Status.OK)
    await bench.expect(view.query(target, clear=True), Status.OK)
    moved = 0
    for length in (20, 12, 24, 10, 28):
        header, number = view.aimed_header(target)
        for _ in range(4):
            env.lookup(header, number)
        await env.quiet()
        before = bench.position(Table.R4, target)
        key = view.key(13, target.address | 0x00000F00, length) if length > 16 else view.key(13, target.address,
                                                                                                length)
        await bench.expect(view.insert(key), Status.OK)
        after = bench.position(Table.R4, target)
        if before != after:
            moved += 1
        record = await bench.expect(view.query(target, clear=bool(moved % 2)), Status.OK)
        if record.seen.hit != 1:
            env.error(f"hit bit of a route that moved from {before} to {after} after its hits is {record.seen.hit}")
    if not moved:
        env.error("the target route never moved, so the case was not reached")
    env.log.info("the target route moved in %d of 5 inserts", moved)
    await bench.finish()


@cocotb.test(timeout_time=400, timeout_unit="us")
async def route_t2(dut):
    """A chain of five, the two longest deleted, then the next: no stale copy may answer."""
    bench = await RouteBench.start(dut, seed=308)
    view = await bench.manage(Table.R4, [9])
    await bench.fill(Table.R4, view.build(bench.scaled(40)))
    keys = chain(view, 5, 0xAC100101, (8, 12, 16, 20, 24))
    view.vrfs = [5]
    bench.traffic()
    for key in keys:
        await bench.expect(view.insert(key), Status.OK)
    for key in (keys[4], keys[3], keys[2]):
        record = await bench.expect(view.delete(key), Status.OK)
        bench.lapse_note(record, f"T2 delete of /{key.length}")
        await bench.env.cycles(64)
    bench.report(Table.R4, "T2")
    await bench.finish()


@cocotb.test(timeout_time=400, timeout_unit="us")
async def route_shadow_error(dut):
    """An uncorrectable shadow word on a move source fails the insert with SHADOW_ERROR and no move."""
    bench = await RouteBench.start(dut, seed=309, backpressure=0)
    env = bench.env
    view = await bench.manage(Table.R4, [10])
    first = view.key(1, 0x0A000000, 8)
    await env.write(Reg.ERR_INJECT, 0x8)
    record = await bench.expect(view.insert(first), Status.OK, moves=0)
    bench.traffic()
    await env.cycles(100)
    slot = bench.monitor.slot_of(Table.R4, bench.position(Table.R4, first))
    under = view.key(1, 0x0A0B0000, 16)
    record = await bench.expect(view.insert(under), Status.SHADOW_ERROR, moves=0)
    if slot is not None and record.seen.detail != (slot[0] << 8 | slot[1]):
        env.error(f"SHADOW_ERROR names slot 0x{record.seen.detail:04x}, the source is bank {slot[0]} row {slot[1]}")
    view.live.pop(under, None)
    await env.cycles(100)
    await bench.quiet()
    await env.check_read(Reg.CMD_ERR_CNT)
    await env.check_read(Reg.UPDATE_CNT)
    await bench.finish()


@cocotb.test(timeout_time=1200, timeout_unit="us")
async def route_reset_mid_command(dut):
    """Reset while a route command runs, then an access on every port in the first cycle after reset."""
    bench = await RouteBench.start(dut, seed=310)
    env = bench.env
    rng = bench.rng
    view = await bench.manage(Table.R4, [0])
    bench.sparse()
    bench.traffic()
    await bench.fill(Table.R4, view.build(bench.scaled(100)))
    await bench.dense()
    for hold, delay in ((2, 0.4), (5, 1.3)):
        for _ in range(4):
            bench.send(view.update())
        await env.wait_until(lambda: env.cmd_inflight, 400, "a route command in execution")
        await env.cycles(rng.randrange(2, 12))
        header, tuser = view.lookup()
        first = {}

        def offer_first_accesses():
            env.lookup(header, tuser)
            first["command"] = env.send_command(table_mode(0x55, Table.R4, True))
            first["read"] = cocotb.start_soon(env.read(Reg.ID))

        bench.records = []
        await env.reset(hold=hold, assert_delay_ns=delay, before_release=offer_first_accesses)
        await env.wait_until(lambda: env.req_count > 0, 16, "first request")
        if env.lookups[0].cycle != env.e3_cycle:
            env.error(f"first request taken in cycle {env.lookups[0].cycle}, E3 cycle is {env.e3_cycle}")
        value, resp = await first["read"]
        if (value, resp) != (ID_VALUE, 0):
            env.error(f"first read of ID gave 0x{value:08x} response {resp}")
        await env.wait_command(first["command"], INIT_BOUND + 200)
        await env.wait_init()
        for addr in (Reg.TABLE_MODES, Reg.BANK_MAP, Reg.VALID_COUNT, Reg.UPDATE_CNT):
            await env.check_read(addr)

        # The table comes back empty and works again
        bench.tables = []
        view = await bench.manage(Table.R4, [0])
        env.cpl_sink.set_pause_generator(random_pause(rng, CPL_PAUSE))
        bench.sparse()
        bench.traffic()
        await bench.fill(Table.R4, view.build(bench.scaled(60)))
        await bench.dense()
    await bench.finish()


async def run_trace(dut, seed, plan, fill, updates):
    """Generated tables at the fill level, then a BGP-like trace with every lookup checked."""
    bench = await RouteBench.start(dut, seed=seed)
    env = bench.env
    for table, banks, options in plan:
        await bench.manage(table, banks, **options)
    bench.sparse()
    bench.traffic()
    for table, _, _ in plan:
        view = bench.views[table]
        await bench.fill(table, view.build(int(fill * view.capacity)))
    await bench.dense()
    bench.start_measuring()
    for _ in range(updates):
        table = bench.rng.choice([table for table, _, _ in plan])
        view = bench.views[table]
        if view.live and bench.rng.random() < 0.05:
            await bench.paced(view.query(bench.rng.choice(view.keys()), clear=bench.rng.random() < 0.5))
            continue
        await bench.paced(view.update(fill))
    await bench.drain()
    return bench


@cocotb.test(timeout_time=2000, timeout_unit="us")
async def route_random_trace(dut):
    """BGP-like traces on R4 and R6 at 90% with the model checking every lookup."""
    bench = await run_trace(dut, 311, [(Table.R4, [11], {}), (Table.R6, [12], {"defaults": True})],
                            fill=0.9, updates=240)
    for table in (Table.R4, Table.R6):
        bench.report(table, f"random trace {table.name}")
    await bench.finish()
