import copy
import os

import cocotb

from tcam_env import TestbenchError
from test_top_route import ROUTE_COMMIT_BOUND, RouteBench, build_config
from placement.cao import HARDWARE, Prefix
from placement.cao import RouteTable as Placement
from placement.ops import MOVE
from solmodel import ADDRESS_BITS, LAYOUT, ROWS_PER_ENTRY, Opcode, Reg, Status, Table
from solmodel.commands import Command
from solmodel.routes import VRF_BITS
from solmodel.scrub import REPAIR_MARGIN

INJECT_AD_CORRECTABLE = 0x1
INJECT_AD_UNCORRECTABLE = 0x3
INJECT_SHADOW_UNCORRECTABLE = 0x8
INJECT_PARITY = 0x10
ALL_CAUSES = 0x3F
BANK_SWEEP_ONLY = 0x1
FILL = 0.95
FOCUS_SHARE = 0.8


class Placer:
    """Positions of one managed route table by the placement rules, in the placement model's hardware mode."""

    def __init__(self, table, banks, config):
        self.table = Table(table)
        self.banks = list(banks)
        self.per_bank = config.entries_per_bank(self.table)
        self.width = ROWS_PER_ENTRY[self.table]
        self.bits = ADDRESS_BITS[self.table]
        self.engine = Placement(VRF_BITS + self.bits, len(self.banks) * self.per_bank, **HARDWARE)
        self.keys = {}

    def prefix(self, key):
        return Prefix(key.vrf << key.length | key.address >> (self.bits - key.length), VRF_BITS + key.length)

    def insert(self, key):
        self.keys[self.prefix(key)] = key
        return self.engine.insert(self.prefix(key), 0)

    def delete(self, key, hop_fails=False):
        return self.engine.delete(self.prefix(key), hop_fails=hop_fails)

    def trial(self):
        return copy.deepcopy(self)

    def position(self, key):
        return self.engine.entries().get(self.prefix(key))

    def positions(self):
        return {position: self.keys[prefix] for prefix, position in self.engine.entries().items()}

    def slot(self, position):
        rank, index = divmod(position, self.per_bank)
        return self.banks[rank], index * self.width

    def slot_of(self, key):
        return self.slot(self.position(key))

    @property
    def pool(self):
        return self.engine.pool_first, self.engine.pool_end


def move_count(outcome):
    return sum(1 for op in outcome.ops if op.kind == MOVE)


def describe_ops(outcome):
    return ", ".join(str(op) for op in outcome.ops)


def key_bits(table, key):
    bits = ADDRESS_BITS[Table(table)]
    return format(key.vrf, f"0{VRF_BITS}b") + format(key.address, f"0{bits}b")[:key.length]


def trie_depths(table, keys):
    """Depth of every route in the path-compressed trie: the nodes a descent reads down to it."""
    depths = {}
    by_bits = {key_bits(table, key): key for key in keys}

    def walk(items, level):
        common = os.path.commonprefix(items)
        level += 1
        if common in by_bits:
            depths[by_bits[common]] = level
        rest = [item for item in items if len(item) > len(common)]
        for bit in "01":
            side = [item for item in rest if item[len(common)] == bit]
            if side:
                walk(side, level)

    if by_bits:
        walk(sorted(by_bits), 0)
    return depths


class RepairBench:
    """One managed route table whose placement is predicted, with lookups aimed at chosen routes."""

    def __init__(self, bench, table, banks):
        self.bench = bench
        self.env = bench.env
        self.rng = bench.rng
        self.table = Table(table)
        self.banks = banks
        self.view = None
        self.placer = Placer(table, banks, self.env.config)
        self.focus = []
        self.avoid = set()

    @classmethod
    async def start(cls, dut, seed, table, banks):
        config = build_config(dut)
        if config != LAYOUT:
            raise TestbenchError("this module runs on the layout build")
        bench = await RouteBench.start(dut, seed=seed, config=config, backpressure=0)
        repair = cls(bench, table, banks)
        repair.view = await bench.manage(table, banks)
        await bench.env.write(Reg.IRQ_ENABLE, ALL_CAUSES)
        return repair

    # TRAFFIC

    def request(self):
        view = self.view
        live = [key for key in self.focus if key in view.live]
        if live and self.rng.random() < FOCUS_SHARE:
            header, number = view.aimed_header(self.rng.choice(live))
            return header, number | self.rng.getrandbits(16) << 4
        if not self.avoid:
            return view.lookup()
        others = [key for key in view.live if key not in self.avoid and not any(
            key.covers(avoided, view.bits) for avoided in self.avoid)]
        if not others or self.rng.random() < 0.1:
            header, number = view.miss_header()
        else:
            header, number = view.aimed_header(self.rng.choice(others))
        return header, number | self.rng.getrandbits(16) << 4

    def traffic(self):
        self.env.start_traffic(self.request)

    # COMMANDS WITH THE PREDICTED PLACEMENT

    def _expect_moves(self, record, outcome, what):
        seen = record.seen
        if seen.status == Status.OK and seen.moves != move_count(outcome):
            self.env.error(f"{what}: {seen.moves} moves, the placement rules give {move_count(outcome)} "
                           f"({describe_ops(outcome)})")

    async def insert(self, key, status=Status.OK):
        outcome = self.placer.insert(key)
        record = await self.bench.expect(self.view.insert(key), status)
        self._expect_moves(record, outcome, f"insert of {key.describe(self.table)}")
        return record, outcome

    async def delete(self, key, hop_fails=False):
        outcome = self.placer.delete(key, hop_fails=hop_fails)
        record = await self.bench.expect(self.view.delete(key), Status.OK)
        self._expect_moves(record, outcome, f"delete of {key.describe(self.table)}")
        return record, outcome

    async def fill(self, keys, depth=2):
        records = []
        for key in keys:
            outcome = self.placer.insert(key)
            records.append((await self.bench.paced(self.view.insert(key), depth), outcome, key))
        await self.bench.drain()
        for record, outcome, key in records:
            if record.seen.status != Status.OK:
                self.env.error(f"insert of {key.describe(self.table)}: {record.seen.describe()}")
            self._expect_moves(record, outcome, f"insert of {key.describe(self.table)}")

    def check_positions(self, what):
        """The positions seen on the bank-write bus against the placement rules."""
        monitor = self.bench.monitor
        monitor.flush()
        seen = dict(monitor.positions[self.table])
        expected = self.placer.positions()
        if seen == expected:
            return True
        wrong = sorted(set(seen) ^ set(expected) | {p for p in seen if p in expected and seen[p] != expected[p]})
        shown = "; ".join(
            f"position {p}: seen {seen[p].describe(self.table) if p in seen else 'free'}, "
            f"expected {expected[p].describe(self.table) if p in expected else 'free'}" for p in wrong[:6])
        self.env.error(f"{what}: placement differs from the rules at {len(wrong)} positions: {shown}")
        return False

    def background(self, count):
        return self.view.build(count)

    async def finish(self):
        await self.bench.finish()


def nested(view, vrf, address, lengths):
    return [view.key(vrf, address, length) for length in lengths]


# SCRUB REPAIR OF A MOVE SOURCE

# Insert order of a Case I chain that leaves /20 in place with no move and then
# moves it first when /30 goes in (found with the placement model in its
# hardware mode). Other orders below are tried when the table shifts the plan.
CASE_ONE_PLANS = [
    ((8, 16, 24, 28), 20, 30),
    ((8, 24, 16, 28), 20, 30),
    ((16, 8, 24, 28), 20, 30),
]
SCRUB_ATTEMPTS = 16
SCRUB_DELAY_STEP = 12


def plan_case_one(repair, vrf):
    """A chain whose planted member is placed with no move and moved by the last insert."""
    for setup, planted_length, last_length in CASE_ONE_PLANS:
        trial = repair.placer.trial()
        keys = nested(repair.view, vrf, 0x0A000000, setup)
        for key in keys:
            trial.insert(key)
        planted = repair.view.key(vrf, 0x0A000000, planted_length)
        if move_count(trial.insert(planted)):
            continue
        source = trial.position(planted)
        last = repair.view.key(vrf, 0x0A000000, last_length)
        outcome = trial.insert(last)
        if move_count(outcome) >= 2 and any(op.kind == MOVE and op.src == source for op in outcome.ops):
            return keys, planted, last, outcome
    return None


@cocotb.test(timeout_time=1500, timeout_unit="us")
async def scrub_repair_of_moving_route(dut):
    """A parity error on a Case I move source, repaired by the scrub while the insert moves it."""
    repair = await RepairBench.start(dut, seed=811, table=Table.R4, banks=[0, 1])
    env = repair.env
    view = repair.view
    repair.traffic()
    await repair.fill(repair.background(10))
    met = found_before = missed = 0
    count = 0
    for attempt in range(SCRUB_ATTEMPTS):
        vrf = 0x200 + attempt
        view.vrfs.append(vrf)
        plan = plan_case_one(repair, vrf)
        if plan is None:
            env.error(f"attempt {attempt}: no chain plan moves the planted route")
            break
        keys, planted, last, predicted = plan
        repair.focus = keys + [planted]
        for key in keys:
            await repair.insert(key)

        # Plant the fault on the planted route's own bank write
        await env.wait_until(env.commands_idle, 20000, "end of the chain inserts")
        trial = repair.placer.trial()
        trial.insert(planted)
        slot = trial.slot_of(planted)
        await env.write(Reg.ERR_INJECT, INJECT_PARITY)
        env.model.planted_slot = slot
        await repair.insert(planted)
        delay = attempt * SCRUB_DELAY_STEP
        await env.cycles(delay)

        before = await env.check_read(Reg.PARITY_ERR_CNT, quiet=False)
        record, _ = await repair.insert(last)
        repair.focus = keys + [planted, last]

        # The insert rewrites the planted row before its completion, so the sweep can find it no later
        env.model.retire_slot_faults(*slot, record.cpl_cycle)
        await env.cycles(REPAIR_MARGIN + 16)
        after = await env.check_read(Reg.PARITY_ERR_CNT, quiet=False)
        if before > count:
            found_before += 1
            outcome = "found before the insert"
        elif after > before:
            met += 1
            await env.check_read(Reg.PARITY_ERR_SLOT, quiet=False)
            outcome = "found while the insert ran"
        else:
            missed += 1
            outcome = "overwritten by the move before the sweep reached it"
        count = after
        env.log.info("attempt %d: parity error at bank %d row %d, insert %d cycles later (%s): %s",
                     attempt, slot[0], slot[1], delay, describe_ops(predicted), outcome)
        repair.check_positions(f"attempt {attempt}")

    # A repaired row is not found again by the next full sweep
    await env.cycles(env.config.scrub_bound + REPAIR_MARGIN)
    await env.check_read(Reg.PARITY_ERR_CNT, quiet=False)
    env.stop_traffic()
    for addr in (Reg.PARITY_ERR_CNT, Reg.PARITY_ERR_SLOT, Reg.IRQ_STATUS, Reg.ERR_INJECT):
        await env.check_read(addr)
    await env.check_irq()
    env.log.info("scrub against moves: %d met the insert, %d found before it, %d overwritten first",
                 met, found_before, missed)
    if not met:
        env.error(f"in {SCRUB_ATTEMPTS} attempts the scrub never repaired a row while an insert moved it")
    await repair.finish()


# ASSOCIATED-DATA REFRESH OF A RIPPLE SOURCE

# Code bits, and the cycle of the first lookup aimed at the faulty route:
# after the delete's acceptance, or before its send when negative
REFRESH_CASES = [
    (INJECT_AD_UNCORRECTABLE, -40),
    (INJECT_AD_UNCORRECTABLE, -12),
    (INJECT_AD_UNCORRECTABLE, 0),
    (INJECT_AD_UNCORRECTABLE, 12),
    (INJECT_AD_UNCORRECTABLE, 24),
    (INJECT_AD_UNCORRECTABLE, 30),
    (INJECT_AD_UNCORRECTABLE, 36),
    (INJECT_AD_UNCORRECTABLE, 42),
    (INJECT_AD_UNCORRECTABLE, 60),
    (INJECT_AD_CORRECTABLE, -12),
    (INJECT_AD_CORRECTABLE, 12),
    (INJECT_AD_CORRECTABLE, 24),
    (INJECT_AD_CORRECTABLE, 36),
]


def plan_ripple(repair, victim):
    """An above-pool route whose delete ripples the victim, which sits next to the pool, into its place."""
    placer = repair.placer
    source = placer.position(victim)
    first, _ = placer.pool
    if source != first - 1:
        return None
    candidates = [key for position, key in sorted(placer.positions().items())
                  if position < source and key.vrf != victim.vrf]
    repair.rng.shuffle(candidates)
    for key in candidates:
        trial = placer.trial()
        outcome = trial.delete(key)
        if any(op.kind == MOVE and op.src == source for op in outcome.ops):
            return key, outcome
    return None


def aimed_results(env, victim, first_seq):
    """Lookups since first_seq won by the victim: total, flagged uncorrectable, and the cycle of the first detection."""
    total = flagged = 0
    detected = None
    for record in env.lookups[first_seq:]:
        answer = record.answer
        if answer is None or answer.route is None or answer.route.entry.key != victim:
            continue
        total += 1
        if record.result is not None and record.result >> 62 & 1:
            flagged += 1
        if answer.route.fresh_fault and detected is None:
            detected = record.cycle
    return total, flagged, detected


@cocotb.test(timeout_time=1500, timeout_unit="us")
async def refresh_of_rippling_route(dut):
    """An associated-data error found by lookups on a route that a delete's ripple moves in the same window."""
    repair = await RepairBench.start(dut, seed=812, table=Table.R4, banks=[0])
    env = repair.env
    view = repair.view
    repair.traffic()
    await repair.fill(repair.background(30))
    met = {INJECT_AD_UNCORRECTABLE: 0, INJECT_AD_CORRECTABLE: 0}
    for attempt, (code, offset) in enumerate(REFRESH_CASES):
        vrf = 0x300 + attempt
        view.vrfs.append(vrf)
        victim = view.key(vrf, 0xC0A80000 | attempt << 8, 24)
        trial = repair.placer.trial()
        if move_count(trial.insert(victim)):
            env.error(f"attempt {attempt}: the victim would not go straight into the pool")
            continue
        slot = trial.slot_of(victim)

        # Plant the error on the victim's own associated-data write; only the aimed lookups may find it
        repair.focus = []
        repair.avoid = {victim}
        await env.wait_until(env.commands_idle, 20000, "end of the earlier commands")
        await env.write(Reg.ERR_INJECT, code)
        env.model.planted_slot = slot
        await repair.insert(victim)
        plan = plan_ripple(repair, victim)
        if plan is None:
            env.error(f"attempt {attempt}: no delete ripples the victim at position {repair.placer.position(victim)}")
            continue
        target, predicted = plan

        # Lookups aimed at the victim and the delete, in the chosen order
        first_seq = env.req_count
        route = env.model.routes[Table.R4][victim]
        if offset <= 0:
            repair.focus = [victim]
            await env.cycles(-offset)
        outcome = repair.placer.delete(target)
        record = repair.bench.send(view.delete(target))

        # From the delete's acceptance the move may retire the faulty copy at any time
        await env.wait_until(lambda: record.accept_cycle is not None, 20000, "acceptance of the delete")
        route.fault_window = (record.accept_cycle, None)
        if offset > 0:
            await env.cycles(offset)
            repair.focus = [victim]
        await env.wait_command(record)
        route.fault_window = (route.fault_window[0], record.cpl_cycle)
        if record.seen.status != Status.OK:
            env.error(f"attempt {attempt}: delete of {target.describe(Table.R4)}: {record.seen.describe()}")
        repair._expect_moves(record, outcome, f"attempt {attempt}: delete of {target.describe(Table.R4)}")
        await env.cycles(200)
        total, flagged, detected = aimed_results(env, victim, first_seq)
        if detected is None:
            outcome = "no lookup reached the faulty copy before the move"
        elif detected >= record.accept_cycle:
            met[code] += 1
            outcome = f"found {detected - record.accept_cycle} cycles into the delete"
        else:
            outcome = f"found {record.accept_cycle - detected} cycles before the delete"
        env.log.info("attempt %d: code bits %d at bank %d row %d, lookups from %+d cycles of the delete (%s): "
                     "%s, %d of %d answers flagged", attempt, min(code, 2), slot[0], slot[1], offset,
                     describe_ops(predicted), outcome, flagged, total)

        # Counters, slot and causes in a quiet state
        env.stop_traffic()
        for addr in (Reg.AD_CORR_CNT, Reg.AD_UNCORR_CNT, Reg.AD_ERR_SLOT, Reg.IRQ_STATUS, Reg.REFRESH_DROP_CNT):
            await env.check_read(addr)
        await env.check_irq()
        repair.check_positions(f"attempt {attempt}")
        repair.traffic()
        await repair.insert(target)
    for code, count in met.items():
        if not count:
            env.error(f"no lookup found the error of code bits {min(code, 2)} while a delete was moving the route")
    await repair.finish()


# SHADOW ERROR ON THE RESTORE HOP'S SOURCE

@cocotb.test(timeout_time=800, timeout_unit="us")
async def shadow_error_on_restore_hop(dut):
    """R8: an uncorrectable shadow word on P20 skips the hop of the delete of P16, which still completes OK."""
    # Bank 1 keeps every slot's detail non-zero
    repair = await RepairBench.start(dut, seed=813, table=Table.R4, banks=[1])
    env = repair.env
    view = repair.view
    bench = repair.bench

    # Only the hop's check may find the planted word
    await env.write(Reg.SCRUB_CTRL, BANK_SWEEP_ONLY)
    repair.traffic()
    await repair.fill(repair.background(12))
    chain = nested(view, 9, 0xC0A80101, (8, 16, 20, 24, 28))
    p8, p16, p20, p24, p28 = chain
    view.vrfs.append(9)
    repair.focus = chain
    for key in chain:
        await repair.insert(key)
    await repair.delete(p8)
    repair.check_positions("R8 after the delete of P8")

    trial = repair.placer.trial()
    source = trial.position(p20)
    hop = trial.delete(p16)
    if not any(op.kind == MOVE and op.src == source for op in hop.ops):
        env.error(f"the rules give no hop of P20 at position {source} for the delete of P16: {describe_ops(hop)}")
    first, end = repair.placer.pool
    env.log.info("P20 at position %d, pool %d to %d, delete of P16 as planned: %s", source, first, end - 1,
                 describe_ops(hop))
    bank, row = repair.placer.slot(source)

    # The rewrite of P20 writes its shadow word, which takes the fault
    await env.wait_until(env.commands_idle, 20000, "end of the R8 inserts")
    await env.write(Reg.ERR_INJECT, INJECT_SHADOW_UNCORRECTABLE)
    record, _ = await repair.insert(p20)
    if record.seen.moves:
        env.error(f"rewrite of P20 made {record.seen.moves} moves")

    outcome = repair.placer.delete(p16, hop_fails=True)
    record = await bench.expect(view.delete(p16), Status.OK, detail=bank << 8 | row, moves=move_count(outcome))
    env.log.info("delete of P16 with the hop source bad: %s, rules give %s", record.seen.describe(),
                 describe_ops(outcome))
    repair.check_positions("R8 after the delete of P16")
    await env.cycles(300)

    env.stop_traffic()
    for addr in (Reg.SHADOW_ERR_CNT, Reg.SHADOW_ERR_SLOT, Reg.IRQ_STATUS, Reg.CMD_ERR_CNT, Reg.UPDATE_CNT,
                 Reg.ERR_INJECT):
        await env.check_read(addr)
    await env.check_irq()
    for key in (p20, p24, p28):
        await bench.expect(view.query(key), Status.OK)
    await repair.finish()


# DELETE LATENCY ON DEEP TRIES

MEASURED_ABOVE = 5
MEASURED_BELOW = 8
MEASURED_OTHERS = 5

# Address bits cleared to start the deep side chains of the comb
SIDE_CHAINS = {Table.R4: (4, 5, 6, 7, 8, 9), Table.R6: (4,)}


def deep_keys(view, target):
    """A comb over the VRF and address bits, with chains of five near the bottom and host routes off the spine.

    Chains of long prefixes make deep routes that Case I sends below the pool,
    so the deepest deletes below the pool meet a deep pool-edge owner.
    """
    bits = view.bits
    spine_vrf = (1 << VRF_BITS) - 1
    spine = (1 << bits) - 1
    tail = (bits - 4, bits - 3, bits - 2, bits - 1)
    keys = [view.key(spine_vrf ^ 1 << j, spine, bits) for j in range(VRF_BITS)]
    keys += [view.key(spine_vrf, spine, length) for length in tail]
    for cleared in SIDE_CHAINS[view.table]:
        keys += [view.key(spine_vrf, spine ^ 1 << cleared, length) for length in tail + (bits,)]
    keys.append(view.key(spine_vrf, spine, bits))
    single = [view.key(spine_vrf, spine ^ 1 << i, bits) for i in range(bits)]
    pairs = [view.key(spine_vrf, spine ^ 1 << i ^ 1 << k, bits) for i in range(1, bits) for k in range(i)]
    for key in single + pairs:
        if len(keys) >= target:
            break
        if key not in keys:
            keys.append(key)
    return keys[:target]


async def deep_delete_latency(dut, seed, table):
    repair = await RepairBench.start(dut, seed=seed, table=table, banks=[0, 1])
    env = repair.env
    view = repair.view
    bench = repair.bench
    rng = repair.rng
    bound = ROUTE_COMMIT_BOUND[table]
    view.vrfs = [(1 << VRF_BITS) - 1]
    keys = deep_keys(view, int(FILL * view.capacity))
    depths = trie_depths(table, keys)
    order = sorted(keys, key=lambda key: (-key.length, rng.random()))
    bench.sparse()
    repair.traffic()
    await repair.fill(order)
    repair.check_positions(f"deep {table.name} after the fill")
    await bench.dense()
    bench.start_measuring()

    # The deepest routes on each side of the pool (away from its edge), then a few others
    sides = {}
    edges = {}
    first, end = repair.placer.pool
    deepest = sorted(keys, key=lambda key: (-depths[key], rng.random()))
    above = [key for key in deepest if repair.placer.position(key) < first - 1]
    below = [key for key in deepest if repair.placer.position(key) > end]
    measured = above[:MEASURED_ABOVE] + below[:MEASURED_BELOW]
    measured += rng.sample([key for key in deepest if key not in measured], MEASURED_OTHERS)
    for key in measured:
        first, end = repair.placer.pool
        placed = repair.placer.positions()
        position = repair.placer.position(key)
        sides[key] = "above" if position < first else "below"
        edge = placed.get(first - 1 if position < first else end)
        edges[key] = depths.get(edge, 0)
        repair.focus = [key] + view.ancestors(key)
        await repair.delete(key)
        await repair.insert(key)
    repair.check_positions(f"deep {table.name} after the measured deletes")
    await bench.quiet()
    bench.monitor.flush()

    deletes = []
    for latency, record in bench.latencies(table):
        command = Command(record.beats)
        if record.seen.opcode != Opcode.ROUTE_DELETE:
            continue
        key = view.key(command.vrf, record.beats[1], command.prefix_length)
        deletes.append((latency, key))
        env.log.info("delete of %s: trie depth %d, %s the pool, pool-edge owner at depth %d, %d moves, "
                     "commit after %d cycles", key.describe(table), depths[key], sides[key], edges[key],
                     record.seen.moves, latency)
    if len(deletes) != len(measured):
        env.error(f"deep {table.name}: {len(deletes)} of {len(measured)} deletes have a measured commit")
    if not deletes:
        return repair, None
    worst, slowest = max(deletes, key=lambda item: item[0])
    mean = sum(latency for latency, _ in deletes) / len(deletes)
    line = (f"deep {table.name}: {len(keys)} routes in {view.capacity} entries, longest chain "
            f"{env.model.longest_chain(table)}, deepest route at trie depth {max(depths.values())}, delete commit "
            f"latency worst {worst} cycles (route at depth {depths[slowest]}, {sides[slowest]} the pool, pool-edge "
            f"owner at depth {edges[slowest]}) mean {mean:.1f} over {len(deletes)} deletes, limit {bound}")
    env.log.info("SUMMARY %s", line)
    if worst > bound:
        env.error(f"deep {table.name}: delete of {slowest.describe(table)} (trie depth {depths[slowest]}, "
                  f"{sides[slowest]} the pool) committed {worst} cycles after its last beat, over {bound}")
    return repair, line


@cocotb.test(timeout_time=2000, timeout_unit="us")
async def deep_trie_delete_latency_r4(dut):
    """Delete commit latency of the deepest /32 host routes of an R4 table 95% full."""
    repair, _ = await deep_delete_latency(dut, 814, Table.R4)
    await repair.finish()


@cocotb.test(timeout_time=2000, timeout_unit="us")
async def deep_trie_delete_latency_r6(dut):
    """Delete commit latency of the deepest /128 host routes of an R6 table 95% full."""
    repair, _ = await deep_delete_latency(dut, 815, Table.R6)
    await repair.finish()
