import cocotb

from tcam_env import TcamEnv, random_pause
from solmodel import Reg, Table


async def random_run(dut, seed, lookups, config=None):
    """Random SLOT_WRITE, BANK_MOVE and HIT_QUERY streams under a lookup every cycle."""
    env = TcamEnv(dut, seed=seed, config=config)
    await env.reset()
    await env.wait_init()
    tables, ranges = await env.setup_standard()
    rng = env.rng
    for _ in range(2 * env.config.num_banks):
        await env.command(tables.random_command())

    env.cpl_sink.set_pause_generator(random_pause(rng, 0.5))
    env.req_source.set_pause_generator(random_pause(rng, 0.05))
    remaining = [lookups]

    def next_request():
        if remaining[0] == 0:
            return None
        remaining[0] -= 1
        return tables.lookup(ranges)

    env.start_traffic(next_request)
    sent = []
    while remaining[0] > 0:
        if env.cmd_source.count() < 2:
            sent.append(env.send_command(tables.random_command()))
        await env.cycles(1)
    for record in sent:
        await env.wait_command(record)
    env.cpl_sink.clear_pause_generator()
    env.cpl_sink.pause = False
    env.req_source.clear_pause_generator()
    env.req_source.pause = False
    await env.quiet()

    for word in range(env.config.bank_map_words):
        await env.check_read(Reg.BANK_MAP + 4 * word)
    for bank in range(env.config.num_banks):
        await env.check_read(Reg.VALID_COUNT + 4 * bank)
    for table in Table:
        for base in (Reg.LOOKUP_CNT, Reg.HIT_CNT, Reg.UPDATE_CNT):
            await env.check_read(base + 16 * table)
    for addr in (Reg.CMD_ERR_CNT, Reg.SEQ):
        await env.check_read(addr)
    for word in range(0, env.config.hit_words, 3):
        await env.check_read(Reg.HIT + 4 * word)
    await env.finish()


@cocotb.test(timeout_time=800, timeout_unit="us")
async def random_seed1(dut):
    await random_run(dut, seed=1001, lookups=3000)


@cocotb.test(timeout_time=800, timeout_unit="us")
async def random_seed2(dut):
    await random_run(dut, seed=2002, lookups=3000)
