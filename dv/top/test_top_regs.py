import cocotb

from tcam_env import TcamEnv
from solgen import HeaderBuilder, prefix_mask, prefix_value, standard_profile
from solmodel import Reg, Table, bank_move, slot_write, table_mode
from solmodel.keys import PROFILE_WORD_MASKS
from solmodel.spec import VERSION_VALUE

COUNTERS = [Reg.AD_CORR_CNT, Reg.AD_UNCORR_CNT, Reg.CMD_ERR_CNT, Reg.SHADOW_ERR_CNT, Reg.REFRESH_DROP_CNT,
            Reg.SCRUB_PASSES, Reg.PARITY_ERR_CNT]
UNMAPPED = [0x0028, 0x002C, 0x00C0, 0x00FC, 0x015C, 0x01FC, 0x0280, 0x03FC, 0x0800, 0x0FFC, 0x1200, 0x8000, 0xFFFC]


def table_counters():
    return [base + 16 * table for table in Table for base in (Reg.LOOKUP_CNT, Reg.HIT_CNT, Reg.UPDATE_CNT)]


@cocotb.test(timeout_time=1200, timeout_unit="us")
async def registers(dut):
    """Read-back, counters, unmapped addresses, partial strobes and reads during traffic."""
    env = TcamEnv(dut, seed=51)
    await env.reset()
    await env.wait_init()
    rng = env.rng

    # RESET VALUES
    for addr in [Reg.ID, Reg.CONFIG, Reg.VERSION, Reg.STATUS, Reg.SEQ, Reg.IRQ_STATUS, Reg.IRQ_ENABLE, Reg.ERR_INJECT,
                 Reg.TABLE_MODES, Reg.SCRUB_CTRL, Reg.PARITY_ERR_SLOT, Reg.AD_ERR_SLOT,
                 Reg.SHADOW_ERR_SLOT] + COUNTERS + table_counters():
        await env.check_read(addr)
    for index in range(32):
        await env.check_read(Reg.RANGE + 4 * index)
    for word in range(env.config.hit_words):
        await env.check_read(Reg.HIT + 4 * word)

    # READ-WRITE REGISTERS
    for index in range(32):
        await env.write(Reg.RANGE + 4 * index, rng.getrandbits(32))
    for profile in range(16):
        for word in range(14):
            value = rng.getrandbits(32) | PROFILE_WORD_MASKS[word]
            await env.write(Reg.PROFILE + 64 * profile + 4 * word, value if profile % 2 else rng.getrandbits(32))
    for index in range(32):
        await env.check_read(Reg.RANGE + 4 * index)
    for profile in range(16):
        for word in range(14):
            await env.check_read(Reg.PROFILE + 64 * profile + 4 * word)
    for value in (0xFFFFFFFF, 0x15, 0x2A, 0):
        await env.write(Reg.IRQ_ENABLE, value)
        await env.check_read(Reg.IRQ_ENABLE)
    for value in (0xFFFFFFFF, 0x0C, 0x10, 0):
        await env.write(Reg.ERR_INJECT, value)
        await env.check_read(Reg.ERR_INJECT)
    for value in (0, 0xFFFFFFFE, 0x1, 0xFFFFFFFF):
        await env.write(Reg.SCRUB_CTRL, value)
        await env.check_read(Reg.SCRUB_CTRL)

    # READ-ONLY REGISTERS IGNORE WRITES
    for addr in (Reg.ID, Reg.CONFIG, Reg.VERSION, Reg.STATUS, Reg.SEQ, Reg.TABLE_MODES, Reg.BANK_MAP,
                 Reg.VALID_COUNT, Reg.AD_ERR_SLOT, Reg.PARITY_ERR_SLOT):
        await env.write(addr, 0xFFFFFFFF)
        await env.check_read(addr)

    # RELEASE 1.0
    for data in (0xFFFFFFFF, 0, 0x00000201):
        await env.write(Reg.VERSION, data)
        value, resp = await env.read(Reg.VERSION)
        if (value, resp) != (VERSION_VALUE, 0):
            env.error(f"VERSION after a write of 0x{data:08x} read 0x{value:08x} response {resp}")

    # PARTIAL STROBES CHANGE NOTHING
    for strobe in (0x1, 0x3, 0x7, 0xE, 0x8, 0x6):
        await env.write(Reg.IRQ_ENABLE, 0x3F, strb=strobe)
        await env.write(Reg.SCRUB_CTRL, 0, strb=strobe)
        await env.write(Reg.RANGE + 4 * rng.randrange(32), rng.getrandbits(32), strb=strobe)
        await env.write(Reg.PROFILE + 4 * rng.randrange(14), rng.getrandbits(32), strb=strobe)
    await env.check_read(Reg.IRQ_ENABLE)
    await env.check_read(Reg.SCRUB_CTRL)
    for index in range(32):
        await env.check_read(Reg.RANGE + 4 * index)
    for word in range(14):
        await env.check_read(Reg.PROFILE + 4 * word)

    # A WRITE AND A READ OFFERED IN ONE CYCLE
    for value in (0x2A, 0x15, 0x3F, 0x00):
        write = cocotb.start_soon(env.write(Reg.IRQ_ENABLE, value))
        seen, _ = await env.read(Reg.IRQ_ENABLE)
        await write
        if seen != value:
            env.error(f"read offered with a write of 0x{value:02x} returned 0x{seen:02x}")

    # UNMAPPED ADDRESSES
    for addr in UNMAPPED:
        await env.write(addr, 0xFFFFFFFF)
        await env.check_read(addr)

    # COUNTERS
    profile = standard_profile(0)
    await env.write_profile(0, profile)
    await env.command(bank_move(1, 0, Table.R4))
    await env.command(bank_move(2, 1, Table.A4))
    builder = HeaderBuilder(rng)
    value = prefix_value(Table.R4, 4, 0x0A000000, 8)
    mask = prefix_mask(Table.R4, 8)
    await env.command(slot_write(3, Table.R4, 0, 0, value, mask, 0x123))
    await env.command(slot_write(4, Table.A4, 1, 2, 0, 0, 0x456))
    await env.command(slot_write(5, Table.A4, 1, 3, 0, 0, 0x456))
    await env.command(table_mode(6, Table.R4, True))
    hit_header = builder.route_header(profile, Table.R4, value, mask)
    for _ in range(37):
        env.lookup(hit_header if rng.random() < 0.5 else builder.random_header(), 0)
    await env.quiet()
    for addr in COUNTERS + table_counters():
        await env.check_read(addr)
        await env.check_read(addr)
    for addr in COUNTERS + table_counters():
        await env.write(addr, rng.getrandbits(32))
        await env.check_read(addr)

    # READS DURING TRAFFIC
    await env.write(Reg.LOOKUP_CNT, 0)
    base = env.req_count
    env.start_traffic(lambda: (hit_header, 0))
    for _ in range(6):
        await env.cycles(rng.randrange(5, 40))
        for addr in (Reg.LOOKUP_CNT, Reg.SEQ):
            value, resp = await env.read(addr)
            read = env.reads[-1]
            low = sum(1 for r in env.lookups[base:] if r.result_cycle is not None and r.result_cycle <= read.ar_cycle)
            high = sum(1 for r in env.lookups[base:] if r.cycle <= read.r_cycle)
            counted, shown = value, (low, high)
            if addr == Reg.SEQ:
                low = sum(1 for r in env.lookups if r.cycle < read.ar_cycle)
                high = sum(1 for r in env.lookups if r.cycle <= read.r_cycle)
                counted, shown = env.index_of(value), (env.seq_of(low), env.seq_of(high))
            if resp != 0 or not low <= counted <= high:
                env.error(f"read of 0x{addr:04x} during traffic gave {value} response {resp}, "
                          f"expected {shown[0]} to {shown[1]}")
    env.stop_traffic()
    await env.check_read(Reg.LOOKUP_CNT)
    await env.check_read(Reg.SEQ)
    await env.finish()


@cocotb.test(timeout_time=300, timeout_unit="us")
async def interrupts(dut):
    """IRQ enable, test, status clear and the irq level."""
    env = TcamEnv(dut, seed=52)
    await env.reset()
    await env.wait_init()
    rng = env.rng
    await env.check_irq()
    for cause in range(6):
        await env.write(Reg.IRQ_TEST, 1 << cause)
        await env.check_read(Reg.IRQ_STATUS)
        await env.check_irq()
        await env.write(Reg.IRQ_ENABLE, 1 << cause)
        await env.check_irq()
        await env.write(Reg.IRQ_ENABLE, 0x3F ^ (1 << cause))
        await env.check_irq()
        await env.write(Reg.IRQ_STATUS, 1 << cause)
        await env.check_read(Reg.IRQ_STATUS)
        await env.check_irq()
    for _ in range(12):
        register = rng.choice([Reg.IRQ_TEST, Reg.IRQ_ENABLE, Reg.IRQ_STATUS])
        await env.write(register, rng.getrandbits(32))
        await env.check_read(Reg.IRQ_STATUS)
        await env.check_irq()

    # A refused command raises cause 3
    await env.write(Reg.IRQ_STATUS, 0x3F)
    await env.write(Reg.IRQ_ENABLE, 1 << 3)
    await env.check_irq()
    await env.command(table_mode(1, Table.R6, True))
    await env.check_read(Reg.IRQ_STATUS)
    await env.check_irq()

    await env.write(Reg.IRQ_STATUS, 1 << 3)
    await env.check_irq()
    await env.finish()
