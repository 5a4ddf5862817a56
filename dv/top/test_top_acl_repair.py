import cocotb

from tcam_env import TcamEnv, build_config
from solgen import AclRules, standard_profiles, standard_ranges
from solmodel import Reg, Status, Table, bank_move, table_mode
from solmodel.scrub import REPAIR_MARGIN
from solmodel.spec import ROW_BITS

INJECT_PARITY = 0x10
ACL_BANK = 0
TOP_CLASS = 0
PLANTED_CLASS = 5
SHIFT_CLASS = 2  # above the pool and below the planted class, so its insert moves the planted rule
LOW_CLASS = 40
ATTEMPTS = 16
DELAY_STEP = 12


class AclRepairBench:
    """A managed A4 table of one bank, a lookup every cycle at its rules, and the bank writes followed."""

    def __init__(self, env, rules):
        self.env = env
        self.rules = rules
        self.monitor = env.watch_routes()

    @classmethod
    async def start(cls, dut, seed):
        config = build_config(dut)
        env = TcamEnv(dut, seed=seed, config=config)
        bench = cls(env, None)
        await env.reset()
        await env.wait_init()
        profiles = standard_profiles()
        ranges = standard_ranges()
        for number, profile in profiles.items():
            await env.write_profile(number, profile)
        for index, port_range in enumerate(ranges):
            await env.write(Reg.RANGE + 4 * index, port_range.to_word())
        # The bus carries no rule id, so the bench follows rules by their rows. A refresh that rewrites a rule
        # whose rows another live rule shares would look like a copy, so no two live rules share them.
        bench.rules = AclRules(config, env.rng, profiles, ranges, distinct=True)
        rules = bench.rules
        record = await env.command(table_mode(rules.next_tag(), Table.A4, True))
        if record.seen.status != Status.OK:
            env.error("TABLE_MODE managed on A4 was refused")
        await env.command(bank_move(rules.next_tag(), ACL_BANK, Table.A4, 0))
        rules.banks[Table.A4] = 1
        await env.write(Reg.IRQ_ENABLE, 0x3F)
        return bench

    async def insert(self, rule_class):
        """Insert a new rule and return its id and completion."""
        before = set(self.rules.live)
        record = await self.env.command(self.rules.insert(Table.A4, rule_class))
        (rule_id,) = set(self.rules.live) - before
        return rule_id, record

    async def delete(self, rule_id):
        await self.env.command(self.rules.delete(Table.A4, rule_id))

    def position_of(self, rule_id):
        """Positions at which the bank-write bus last wrote the rule's value and mask."""
        self.monitor.flush()
        rule = self.rules.live[rule_id]
        found = []
        for position, rows in self.monitor.positions[Table.A4].items():
            value = mask = 0
            for _, x, y in rows:
                value = (value << ROW_BITS) | x
                mask = (mask << ROW_BITS) | x | y
            if value == rule.value & rule.mask and mask == rule.mask:
                found.append(position)
        return found

    def above_pool(self, last_class):
        return sum(1 for rule in self.rules.live.values() if rule.rule_class <= last_class)


async def run_repair_of_moving_rule(dut, seed):
    """A parity error on an A4 rule that a class shift moves, found by the scrub before, during or never."""
    bench = await AclRepairBench.start(dut, seed)
    env = bench.env
    await bench.insert(TOP_CLASS)
    for _ in range(2):
        await bench.insert(LOW_CLASS)
    env.start_traffic(lambda: bench.rules.lookup(Table.A4, hit_ratio=0.9))

    outcomes = {}
    count = await env.check_read(Reg.PARITY_ERR_CNT, quiet=False)
    for attempt in range(ATTEMPTS):
        # Classes 6 to 31 are empty, so the planted rule is written at the end of class 5 with no move
        position = bench.above_pool(PLANTED_CLASS)
        slot = bench.monitor.slot_of(Table.A4, position)
        await env.wait_until(env.commands_idle, 20000, "end of the commands before the planted fault")
        await env.write(Reg.ERR_INJECT, INJECT_PARITY)
        env.model.planted_slot = slot
        planted, record = await bench.insert(PLANTED_CLASS)
        if bench.position_of(planted) != [position]:
            env.error(f"attempt {attempt}: rule {planted} of class {PLANTED_CLASS} was written at positions "
                      f"{bench.position_of(planted)}, the class rules place it at {position}")
        await env.cycles(attempt * DELAY_STEP)

        # The shift moves the planted rule down one position and writes the new rule over its old rows
        before = await env.check_read(Reg.PARITY_ERR_CNT, quiet=False)
        shifted, record = await bench.insert(SHIFT_CLASS)
        env.model.retire_slot_faults(*slot, record.cpl_cycle)
        if bench.position_of(planted) != [position + 1] or bench.position_of(shifted) != [position]:
            env.error(f"attempt {attempt}: after the class {SHIFT_CLASS} insert the planted rule is at "
                      f"{bench.position_of(planted)} and the new rule at {bench.position_of(shifted)}, "
                      f"the class rules give {position + 1} and {position}")
        await env.cycles(REPAIR_MARGIN + 16)
        after = await env.check_read(Reg.PARITY_ERR_CNT, quiet=False)
        if before > count:
            outcome = "found before the shift"
        elif after > before:
            await env.check_read(Reg.PARITY_ERR_SLOT, quiet=False)
            outcome = "found while the shift ran"
        else:
            outcome = "overwritten by the shift before the sweep reached it"
        outcomes[outcome] = outcomes.get(outcome, 0) + 1
        count = after
        env.log.info("attempt %d: parity error at bank %d row %d, shift %d cycles later: %s",
                     attempt, slot[0], slot[1], attempt * DELAY_STEP, outcome)

        # Both rules leave, so every attempt starts from the same table
        await bench.delete(shifted)
        await bench.delete(planted)
    env.log.info("outcomes over %d attempts: %s", ATTEMPTS, outcomes)

    # A repaired or rewritten row is not found again by the next full sweep
    await env.cycles(env.config.scrub_bound + REPAIR_MARGIN)
    await env.check_read(Reg.PARITY_ERR_CNT, quiet=False)
    env.stop_traffic()
    for addr in (Reg.PARITY_ERR_CNT, Reg.PARITY_ERR_SLOT, Reg.IRQ_STATUS, Reg.ERR_INJECT):
        await env.check_read(addr)
    await env.check_irq()
    await env.finish()


@cocotb.test(timeout_time=1500, timeout_unit="us")
async def scrub_repair_of_moving_rule(dut):
    await run_repair_of_moving_rule(dut, seed=821)
