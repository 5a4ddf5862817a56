import cocotb

from tcam_env import TcamEnv
from solgen import HeaderBuilder, prefix_mask, prefix_value, standard_profiles, standard_ranges
from solmodel import RELEASE, Reg, Table, bank_move, slot_write, table_mode


async def run_smoke(dut, config):
    env = TcamEnv(dut, seed=11, config=config)
    profiles = standard_profiles()
    ranges = standard_ranges()
    await env.reset()
    await env.wait_init()

    # IDENTITY AND RESET STATE
    for addr in (Reg.ID, Reg.CONFIG, Reg.STATUS, Reg.SEQ, Reg.TABLE_MODES, Reg.IRQ_STATUS):
        await env.check_read(addr)
    for word in range(env.config.bank_map_words):
        await env.check_read(Reg.BANK_MAP + 4 * word)

    # ONE PROFILE
    await env.write_profile(0, profiles[0])
    for index, port_range in enumerate(ranges):
        await env.write(Reg.RANGE + 4 * index, port_range.to_word())
    for word in range(4):
        await env.check_read(Reg.PROFILE + 4 * word)

    # BANKS AND ENTRIES
    await env.command(bank_move(1, 0, Table.R4, 0))
    await env.command(bank_move(2, 1, Table.A4, 0))
    routes = [(1, 0x0A000000, 8, 0x00A08), (1, 0x0A010000, 16, 0x00A16), (2, 0x0A000000, 8, 0x02A08)]
    for row, (vrf, address, length, hop) in enumerate(routes):
        value = prefix_value(Table.R4, vrf, address, length)
        await env.command(slot_write(0x10 + row, Table.R4, 0, row, value, prefix_mask(Table.R4, length), hop))
    acl_value, acl_mask = 0x06 << 144, 0xFF << 144
    await env.command(slot_write(0x20, Table.A4, 1, 0, acl_value, acl_mask, 0xAC0001))
    await env.check_read(Reg.VALID_COUNT + 0)
    await env.check_read(Reg.VALID_COUNT + 4)
    await env.check_read(Reg.BANK_MAP)

    # HITS, MISSES AND DEFAULTS
    builder = HeaderBuilder(env.rng)
    for vrf, address, length, hop in routes:
        value = prefix_value(Table.R4, vrf, address, length)
        header = builder.route_header(profiles[0], Table.R4, value, prefix_mask(Table.R4, length))
        header = builder.acl_header(profiles[0], ranges, Table.A4, acl_value, acl_mask, header)
        env.lookup(header, 0 | (hop << 4) & 0xFFFF0)
    for _ in range(8):
        env.lookup(builder.random_header(), 0 | 0x1230)
        env.lookup(builder.random_header(), 6 | 0x4560)
    await env.quiet()
    assert sum(1 for record in env.lookups if record.answer.route) == len(routes)
    assert sum(1 for record in env.lookups if record.answer.acl) >= len(routes)
    for table in Table:
        await env.check_read(Reg.LOOKUP_CNT + 16 * table)
        await env.check_read(Reg.HIT_CNT + 16 * table)
        await env.check_read(Reg.UPDATE_CNT + 16 * table)
    await env.check_read(Reg.SEQ)

    # MANAGED MODE ON AN ACL TABLE WITHOUT BANKS
    await env.command(table_mode(0x30, Table.A6, True))
    await env.check_read(Reg.TABLE_MODES)
    await env.command(table_mode(0x31, Table.A6, False))
    await env.check_read(Reg.TABLE_MODES)
    await env.finish()


@cocotb.test(timeout_time=200, timeout_unit="us")
async def smoke(dut):
    """Reset, identity, one profile, a bank per table, hits, misses and defaults."""
    await run_smoke(dut, RELEASE)
