import cocotb

from tcam_env import INIT_BOUND, TcamEnv, random_pause
from solmodel import Reg, Table, bank_move
from solmodel.spec import ID_VALUE


async def load(env, tables, ranges, commands=40):
    plan = [(0, Table.R4), (1, Table.A6)] if env.config.num_banks < 4 else [
        (0, Table.R4), (1, Table.R6), (2, Table.A4), (3, Table.A6)]
    for bank, table in plan:
        await env.command(tables.move(bank, table, 0))
    for _ in range(commands):
        await env.command(tables.random_command(tables=[t for _, t in plan]))
    await env.write(Reg.IRQ_ENABLE, 0x3F)
    await env.write(Reg.SCRUB_CTRL, 0x1)
    for _ in range(50):
        env.lookup(*tables.lookup(ranges))
    await env.quiet()
    return plan


async def check_empty(env, plan):
    """Everything the reset must clear, read back and looked up."""
    for addr in (Reg.SEQ, Reg.IRQ_STATUS, Reg.IRQ_ENABLE, Reg.ERR_INJECT, Reg.TABLE_MODES, Reg.AD_ERR_SLOT,
                 Reg.CMD_ERR_CNT, Reg.AD_CORR_CNT, Reg.AD_UNCORR_CNT, Reg.SCRUB_CTRL, Reg.PARITY_ERR_CNT,
                 Reg.PARITY_ERR_SLOT):
        await env.check_read(addr)
    for table in Table:
        for base in (Reg.LOOKUP_CNT, Reg.HIT_CNT, Reg.UPDATE_CNT):
            await env.check_read(base + 16 * table)
    for word in range(env.config.bank_map_words):
        await env.check_read(Reg.BANK_MAP + 4 * word)
    for bank in range(env.config.num_banks):
        await env.check_read(Reg.VALID_COUNT + 4 * bank)
    for word in range(0, env.config.hit_words, 7):
        await env.check_read(Reg.HIT + 4 * word)
    for index in (0, 5, 31):
        await env.check_read(Reg.RANGE + 4 * index)
    for addr in (Reg.PROFILE, Reg.PROFILE + 64 * 5 + 8):
        await env.check_read(addr)


@cocotb.test(timeout_time=1500, timeout_unit="us")
async def reset_in_traffic(dut):
    """Reset with lookups, commands and completions in flight, then the first access on each port."""
    env = TcamEnv(dut, seed=61)
    await env.reset()
    await env.wait_init()
    tables, ranges = await env.setup_standard()
    rng = env.rng
    plan = await load(env, tables, ranges)

    for hold, delay in ((3, 0.7), (1, 1.9), (6, 0.1)):
        # Traffic, a command burst and held completions
        env.cpl_sink.set_pause_generator(random_pause(rng, 0.9))
        env.start_traffic(lambda: tables.lookup(ranges))
        for _ in range(6):
            env.send_command(tables.random_command(tables=[t for _, t in plan]))
        await env.cycles(rng.randrange(20, 60))
        header, tuser = tables.lookup(ranges)
        env.cpl_sink.clear_pause_generator()
        env.cpl_sink.pause = False
        first = {}

        def offer_first_accesses():
            env.lookup(header, tuser)
            first["command"] = env.send_command(bank_move(0x77, 0, Table.R4, 0))
            first["read"] = cocotb.start_soon(env.read(Reg.ID))

        await env.reset(hold=hold, assert_delay_ns=delay, before_release=offer_first_accesses)
        command, read_task = first["command"], first["read"]

        # Request accepted at the edge after E3
        await env.wait_until(lambda: env.req_count > 0, 16, "first request")
        if env.lookups[0].cycle != env.e3_cycle:
            env.error(f"first request taken in cycle {env.lookups[0].cycle}, E3 cycle is {env.e3_cycle}")
        value, resp = await read_task
        if (value, resp) != (ID_VALUE, 0):
            env.error(f"first read of ID gave 0x{value:08x} response {resp}")
        first_read = next(read for read in env.reads if read.addr == Reg.ID)
        if first_read.ar_cycle < env.e3_cycle:
            env.error(f"first read taken in cycle {first_read.ar_cycle}, before E3 ({env.e3_cycle})")

        # Command held until the initialization has finished
        last_busy = None
        while not command.done.is_set():
            value, _ = await env.read(Reg.STATUS)
            if not value & 1:
                last_busy = env.reads[-1].ar_cycle
            if env.cycle - env.e3_cycle > INIT_BOUND + 200:
                break
        await env.wait_command(command)
        if last_busy is not None and command.accept_cycle <= last_busy:
            env.error(f"command accepted in cycle {command.accept_cycle} while STATUS showed init busy")
        if command.accept_cycle > env.e3_cycle + INIT_BOUND + 32:
            env.error(f"command accepted {command.accept_cycle - env.e3_cycle} cycles after E3")
        await env.wait_init()
        await check_empty(env, plan)

        # Tables stay empty when banks come back
        tables, ranges = await env.setup_standard()
        for bank, table in plan:
            if bank != 0:
                await env.command(tables.move(bank, table, 0))
            else:
                tables.owner[0] = Table.R4
        for _ in range(40):
            env.lookup(*tables.lookup(ranges))
        await env.quiet()
        await check_empty(env, plan)
        plan = await load(env, tables, ranges, commands=20)
    await env.finish()
