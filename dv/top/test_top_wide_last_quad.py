from dataclasses import dataclass, field

import cocotb

import tcam_coverage as coverage
from tcam_env import SEARCH_STAGE, random_pause
from test_top_acl import AclBench
from test_top_route import build_config
from placement.ops import MOVE
from placement.plo import AclTable
from placement.plo import Rule as PlacedRule
from solgen import AclRule
from solmodel import Reg, Status, Table, acl_delete, acl_insert, bank_move, table_mode
from solmodel.spec import NUM_CLASSES, ROW_BITS, ROWS_PER_ENTRY, ones

TABLE = Table.A6
WIDTH = ROWS_PER_ENTRY[TABLE]
HEAD_CLASS = 3  # takes the inserts that shift the classes behind it
SHIFTED_CLASS = 20  # one rule, pushed along by every head-class insert
LOWER_CLASS = 40
LOWER_RULES = 3
LATER_CLASS = 50  # lower class behind LOWER_CLASS
AIMED = 0.7
CPL_PAUSE = 0.3
AIM_LEAD = 16  # cycles for the queued requests to drain before a command that moves the focus rule
ACTION_SHIFT = 36
ACL_HIT_BIT = 61


@dataclass
class BankWrite:
    cycle: int
    bank: int
    row: int
    rows: int
    rule_id: object  # None for an invalidate, "?" for rows that hold no known rule


@dataclass
class Step:
    """One command aimed at the last quad: its writes as predicted and as seen."""

    what: str
    record: object
    expected: list
    seen: list
    focus: object = None
    aim_all: bool = False
    ops: list = field(default_factory=list)
    kinds: list = field(default_factory=list)


class WideBench:
    """A6 rules placed by the ACL engine, with the placement model run beside it and every bank write logged."""

    def __init__(self, bench):
        self.bench = bench
        self.env = bench.env
        self.rules = bench.rules
        self.rng = bench.rng
        self.per_bank = self.env.config.entries_per_bank(TABLE)
        self.last = self.per_bank - 1
        self.banks = []
        self.placer = AclTable(self.per_bank, NUM_CLASSES)
        self.placer.array.observer = self._placed
        self.predicted = []
        self.writes = []
        self.by_rows = {}
        self.addresses = set()
        self.focus = None
        self.aim_all = False
        self.aimed = {}
        self.steps = []
        self.monitor = self.env.watch_routes()
        logged = self.monitor._write

        def log_write(cycle, value):
            bank, row, width_log2, valid, x, y = self.monitor._decode_write(value)
            self.writes.append(BankWrite(cycle, bank, row, 1 << width_log2, self._rule_of(valid, x, y)))
            logged(cycle, value)

        self.monitor._write = log_write

    @classmethod
    async def start(cls, dut, seed):
        bench = await AclBench.start(dut, build_config(dut), seed)
        return cls(bench)

    # RULES

    def _rule_of(self, valid, x, y):
        if not valid[0]:
            return None
        value = mask = 0
        for offset in range(WIDTH):
            value = (value << ROW_BITS) | x[offset]
            mask = (mask << ROW_BITS) | x[offset] | y[offset]
        return self.by_rows.get((value, mask), "?")

    def new_rule(self, rule_class):
        """A rule that matches one destination address of its own, so an aimed lookup has one answer."""
        rules = self.rules
        rule_id = rules.free_id()
        address = self.rng.getrandbits(32)
        while address in self.addresses:
            address = self.rng.getrandbits(32)
        self.addresses.add(address)
        value, mask = rules._put(0, 0, TABLE, rules.layout[TABLE]["dst_addr"], address, ones(32))
        action = rules.next_action(rule_id)
        rules.live[rule_id] = AclRule(TABLE, rule_class, value, mask, action)
        self.by_rows[(value, mask)] = rule_id
        return rule_id

    def slot(self, position):
        return self.banks[position // self.per_bank], (position % self.per_bank) * WIDTH

    def position_of(self, rule_id):
        return self.placer.where[rule_id]

    def _placed(self, op, slots):
        rule = slots[op.dst]
        self.predicted.append((op, rule.rule_id if rule is not None else None))

    # TRAFFIC

    def request(self):
        rules = self.rules
        if self.focus is not None and (self.aim_all or self.rng.random() < AIMED):
            rule = rules.live[self.focus]
            number = self.rng.choice(rules.searching[TABLE])
            header = rules.headers.acl_header(rules.profiles[number], rules.ranges, TABLE, rule.value, rule.mask)
            self.aimed[header] = self.focus
            return header, number | self.rng.getrandbits(16) << 4
        return rules.lookup(TABLE)

    def traffic(self):
        self.env.start_traffic(self.request)

    # COMMANDS

    def moves_focus(self):
        return self.focus is not None and any(owner == self.focus for _, owner in self.predicted)

    async def run(self, beats, what, expected, aim_all=False):
        """With aim_all, every lookup from a few cycles ahead of the command to its completion seeks the focus rule."""
        env = self.env
        if aim_all:
            self.aim_all = True
            await env.cycles(AIM_LEAD)
        self.writes = []
        record = await env.command(beats)
        self.aim_all = False
        self.monitor.flush()
        if record.seen.status != Status.OK:
            env.error(f"{what}: {record.seen.describe()}")
        seen = [(write.bank, write.row, write.rule_id) for write in self.writes]
        wrong_width = [write for write in self.writes if write.rows != WIDTH]
        if wrong_width:
            env.error(f"{what}: bank writes of {sorted({write.rows for write in wrong_width})} rows in an A6 table")
        if seen != expected:
            env.error(f"{what}: bank writes {seen}, the placement gives {expected}")
        step = Step(what, record, expected, seen, self.focus, aim_all)
        self.steps.append(step)
        return step

    async def insert(self, rule_class, what):
        rule_id = self.new_rule(rule_class)
        rule = self.rules.live[rule_id]
        self.predicted = []
        self.placer.insert(PlacedRule(rule_id, rule_class, rule.value, rule.mask, rule.action))
        expected = [(*self.slot(op.dst), owner) for op, owner in self.predicted]
        beats = acl_insert(self.rules.next_tag(), TABLE, rule_class, rule_id, rule.action, rule.value, rule.mask)
        step = await self.run(beats, what, expected, self.moves_focus())
        step.ops = list(self.predicted)
        return rule_id, step

    async def delete(self, rule_id, what):
        self.predicted = []
        self.placer.delete(rule_id)
        expected = [(*self.slot(op.dst), owner) for op, owner in self.predicted]
        del self.rules.live[rule_id]
        step = await self.run(acl_delete(self.rules.next_tag(), TABLE, rule_id), what, expected, self.moves_focus())
        step.ops = list(self.predicted)
        return step

    def join(self, bank):
        """The placement after a bank joins past the pool: every position from pool_end on moves one bank on."""
        placer = self.placer
        per_bank = self.per_bank
        end = placer.pool_end
        slots = placer.array.slots[:end] + [None] * per_bank + placer.array.slots[end:]
        start = [bound + (per_bank if index >= placer.half else 0) for index, bound in enumerate(placer.start)]
        stop = [bound + (per_bank if index >= placer.half else 0) for index, bound in enumerate(placer.end)]
        self.placer = AclTable.from_state(NUM_CLASSES, slots, start, stop)
        self.placer.array.observer = self._placed
        self.banks.append(bank)

    def moved_into(self, step, destination, source=None):
        """True when the placement moves the focus rule into the position in this step and the banks saw that write."""
        found = [op for op, owner in step.ops if op.kind == MOVE and owner == self.focus and op.dst == destination
                 and (source is None or op.src == source)]
        bank, row = self.slot(destination)
        return bool(found) and (bank, row, self.focus) in step.seen

    # CHECKS

    def check_answers(self):
        """Every lookup aimed at a focus rule got that rule's action, and how many ran during each step."""
        env = self.env
        wrong = 0
        for record in env.lookups:
            rule_id = self.aimed.get(record.header)
            if rule_id is None or record.result is None:
                continue
            action = self.rules.live[rule_id].action
            if (record.result >> ACTION_SHIFT) & ones(24) != action or not record.result >> ACL_HIT_BIT & 1:
                wrong += 1
                if wrong <= 5:
                    env.error(f"lookup {record.seq} aimed at rule {rule_id} gave 0x{record.result:016x}, "
                              f"expected action 0x{action:06x}")
        for step in self.steps:
            if step.focus is None:
                continue
            first, last = step.record.accept_cycle, step.record.cpl_cycle
            during = sum(1 for record in env.lookups if first <= record.cycle <= last and record.header in self.aimed)
            env.log.info("%s: %d moves, %d lookups aimed at the moving rule while it ran", step.what,
                         step.record.seen.moves, during)
            if step.kinds and not during:
                env.error(f"{step.what}: no lookup was aimed at the moving rule while the command ran")
            if step.kinds and not step.aim_all:
                env.error(f"{step.what}: the placement did not predict the move, so not every lookup sought the rule")
            if step.aim_all:
                self.check_every_sequence(step)

    def check_every_sequence(self, step):
        """A request in every cycle that can see the command's writes, each one aimed at the moving rule."""
        env = self.env
        first = step.record.accept_cycle - SEARCH_STAGE
        window = [record for record in env.lookups if first <= record.cycle <= step.record.cpl_cycle]
        cycles = step.record.cpl_cycle - first + 1
        if len(window) != cycles:
            env.error(f"{step.what}: {len(window)} requests in the {cycles} cycles from {first}, one per cycle needed")
        other = [record.seq for record in window if self.aimed.get(record.header) != step.focus]
        if other:
            env.error(f"{step.what}: lookups {other[:5]} sought another rule while rule {step.focus} moved")
        elif window:
            env.log.info("%s: lookups %d to %d all sought rule %d", step.what, window[0].seq, window[-1].seq,
                         step.focus)


async def manage(wide, banks):
    env = wide.env
    record = await env.command(table_mode(wide.rules.next_tag(), TABLE, True))
    if record.seen.status != Status.OK:
        env.error(f"TABLE_MODE managed on A6: {record.seen.describe()}")
    for rank, bank in enumerate(banks):
        await env.command(bank_move(wide.rules.next_tag(), bank, TABLE, rank))
        if rank:
            wide.join(bank)
        else:
            wide.banks.append(bank)
    wide.rules.banks[TABLE] = len(banks)
    env.cpl_sink.set_pause_generator(random_pause(wide.rng, CPL_PAUSE))
    wide.traffic()


async def finish(wide):
    env = wide.env
    env.stop_traffic()
    await env.quiet()
    wide.check_answers()
    for word in range(env.config.bank_map_words):
        await env.check_read(Reg.BANK_MAP + 4 * word)
    await wide.bench.check_valid_counts(TABLE, wide.banks)
    env.cpl_sink.clear_pause_generator()
    env.cpl_sink.pause = False
    await env.finish()


async def prepare(dut, seed):
    """A6 in one bank: a head class of half a bank, one shifted rule behind it and lower rules at the bank end."""
    wide = await WideBench.start(dut, seed)
    await manage(wide, [0])
    for _ in range(LOWER_RULES):
        await wide.insert(LOWER_CLASS, "lower rule")
    for _ in range(wide.per_bank // 2):
        await wide.insert(HEAD_CLASS, "head rule")
    wide.shifted, _ = await wide.insert(SHIFTED_CLASS, "shifted rule")
    return wide


async def slide_into_last_quad(wide, bank):
    """A bank joins after the pool's bank, so the entries past the pool slide down, the last one first."""
    env = wide.env
    placer = wide.placer
    per_bank = wide.per_bank
    down = per_bank - placer.pool_end
    if not placer.pool_end - placer.pool_first or placer.pool_first <= down:
        env.error(f"pool {placer.pool_first} to {placer.pool_end} gives no down slide")
    wide.focus = placer.array.slots[wide.last].rule_id
    source = wide.banks[0]
    expected = []
    for index in range(wide.last, wide.last - down, -1):
        rule_id = placer.array.slots[index].rule_id
        expected += [(bank, index * WIDTH, rule_id), (source, index * WIDTH, None)]
    await env.cycles(32)
    step = await wide.run(bank_move(wide.rules.next_tag(), bank, TABLE, 0), "BANK_MOVE with a down slide", expected,
                          aim_all=True)
    wide.join(bank)
    wide.rules.banks[TABLE] = len(wide.banks)
    if step.seen[:1] == [(bank, wide.last * WIDTH, wide.focus)]:
        step.kinds.append("slide_in")
        coverage.wide_last_quad("slide_in")
    else:
        env.error(f"the first slide wrote {step.seen[:1]}, expected rule {wide.focus} into bank {bank} rows "
                  f"{wide.last * WIDTH} to {wide.last * WIDTH + WIDTH - 1}")
    if step.record.seen.moves != down:
        env.error(f"BANK_MOVE reported {step.record.seen.moves} slides, expected {down}")
    return step


async def shift_through_last_quad(wide):
    """Head-class inserts push the shifted rule into the last quad of bank rank 0 and on into rank 1."""
    env = wide.env
    wide.focus = wide.shifted
    await env.cycles(32)
    wanted = {"shift_in": (wide.last, None), "shift_across": (wide.last + 1, wide.last)}
    for _ in range(wide.per_bank):
        position = wide.position_of(wide.focus)
        _, step = await wide.insert(HEAD_CLASS, f"head-class insert, shifted rule at position {position}")
        for kind, (destination, source) in wanted.items():
            if kind in step.kinds:
                continue
            if wide.moved_into(step, destination, source):
                step.kinds.append(kind)
                coverage.wide_last_quad(kind)
        if wide.position_of(wide.focus) > wide.last:
            break
    reached = {kind for step in wide.steps for kind in step.kinds}
    for kind in wanted:
        if kind not in reached:
            env.error(f"the head-class inserts never gave the move {kind} of rule {wide.focus}")

    # A delete in the head class ripples the shifted rule back into the last quad
    victim = wide.placer.array.slots[2].rule_id
    step = await wide.delete(victim, "head-class delete, ripple back across the bank boundary")
    if wide.moved_into(step, wide.last, wide.last + 1):
        step.kinds.append("ripple_in")
        coverage.wide_last_quad("ripple_in")
    else:
        env.error(f"the delete of rule {victim} did not move rule {wide.focus} back into the last quad")


@cocotb.test(timeout_time=1000, timeout_unit="us")
async def wide_last_quad(dut):
    """A6 rules moved into the last quad of a bank by a down slide, by class shifts and by a delete ripple."""
    wide = await prepare(dut, 71)
    await slide_into_last_quad(wide, 1)
    await shift_through_last_quad(wide)
    await finish(wide)


@cocotb.test(timeout_time=500, timeout_unit="us")
async def wide_last_quad_lower(dut):
    """A lower class that fills bank rank 1 hands its last rule across into the last quad of rank 0."""
    wide = await WideBench.start(dut, 72)
    env = wide.env
    await manage(wide, [1, 0])
    for _ in range(wide.per_bank):
        await wide.insert(LOWER_CLASS, "lower rule")
    wide.focus = wide.placer.array.slots[-1].rule_id
    await env.cycles(32)
    _, step = await wide.insert(LATER_CLASS, "insert behind a lower class that fills rank 1")
    if wide.moved_into(step, wide.last, 2 * wide.per_bank - 1):
        step.kinds.append("lower_shift_in")
        coverage.wide_last_quad("lower_shift_in")
    else:
        env.error(f"the insert into class {LATER_CLASS} did not move rule {wide.focus} from the last quad of "
                  "rank 1 into the last quad of rank 0")
    await finish(wide)
