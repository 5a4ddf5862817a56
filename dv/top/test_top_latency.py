import cocotb

from tcam_env import TcamEnv, random_pause
from solgen import HeaderBuilder, prefix_mask, prefix_value, standard_profile
from solmodel import ROWS_PER_ENTRY, PortRange, Table, bank_move, slot_write
from solmodel.spec import ROW_BITS

# Profile per table for the commit test: route tables alone, ACL tables alone
TABLE_PROFILE = {Table.R4: 2, Table.R6: 1, Table.A4: 3, Table.A6: 7}


def table_banks(config):
    """Bank, table and rank of the banks each traffic test starts with."""
    if config.num_banks < 4:
        return [(0, Table.R4, 0), (1, Table.A6, 0)]
    plan = []
    for index, table in enumerate(Table):
        plan.append((3 * index, table, 0))
        plan.append((3 * index + 1, table, 0))
    return plan


@cocotb.test(timeout_time=400, timeout_unit="us")
async def fixed_latency(dut):
    """One lookup per cycle for thousands of cycles while commands run."""
    env = TcamEnv(dut, seed=21)
    await env.reset()
    await env.wait_init()
    tables, ranges = await env.setup_standard()
    for bank, table, rank in table_banks(env.config):
        await env.command(tables.move(bank, table, rank))
    for _ in range(40):
        await env.command(tables.random_command())

    env.cpl_sink.set_pause_generator(random_pause(env.rng, 0.7))
    lookups = 4000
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
    await env.finish()
    assert env.req_count == lookups
    assert env.request_gaps() == 0
    assert len(sent) > 100


def acl_target(rng, profile, table):
    """Value and mask that care about four header-sourced key bytes."""
    width = ROWS_PER_ENTRY[table] * ROW_BITS
    value = mask = 0
    header_bytes = [k for k in range(width // 8) if profile.acl_byte_sel[k] <= 31]
    for k in rng.sample(header_bytes, 4):
        shift = width - 8 - 8 * k
        value |= rng.getrandbits(8) << shift
        mask |= 0xFF << shift
    return value, mask


@cocotb.test(timeout_time=600, timeout_unit="us")
async def commit_alignment(dut):
    """Lookups every cycle on one key while the entries that decide it change."""
    env = TcamEnv(dut, seed=22)
    await env.reset()
    await env.wait_init()
    profiles = {number: standard_profile(number) for number in set(TABLE_PROFILE.values())}
    for number, profile in profiles.items():
        await env.write_profile(number, profile)
    builder = HeaderBuilder(env.rng)
    release = env.config.num_banks >= 4
    bank_rows = env.config.bank_rows

    for table in Table:
        first, second, spare = (0, 1, 2) if release else (0, 1, None)
        entry_rows = ROWS_PER_ENTRY[table]
        slot = bank_rows - entry_rows
        profile = profiles[TABLE_PROFILE[table]]
        await env.command(bank_move(1, first, table, 0))
        await env.command(bank_move(2, second, table, 1))

        # One header; its key is matched by a background entry behind the slot
        if table in (Table.R4, Table.R6):
            value = prefix_value(table, 7, env.rng.getrandbits(128), 24)
            mask = prefix_mask(table, 24)
            header = builder.route_header(profile, table, value, mask)
        else:
            value, mask = acl_target(env.rng, profile, table)
            ranges = [PortRange.from_word(word) for word in env.model.ranges]
            header = builder.acl_header(profile, ranges, table, value, mask)
        await env.command(slot_write(3, table, second, 0, value, mask, 0x0B0B0B))

        tuser = TABLE_PROFILE[table]
        env.start_traffic(lambda: (header, tuser | env.rng.getrandbits(16) << 4))
        await env.cycles(24)

        sequence = [
            slot_write(0x10, table, first, slot, value, mask, 0x111111),
            slot_write(0x11, table, first, slot, value, mask, 0x222222),
            slot_write(0x12, table, first, slot, 0, 0, 0, valid=False),
            slot_write(0x13, table, first, slot, value ^ (mask & -mask), mask, 0x333333),
            slot_write(0x14, table, first, slot, value, mask, 0x444444),
            slot_write(0x15, table, first, slot - entry_rows, value, mask, 0x555555),
            slot_write(0x16, table, first, slot - entry_rows, 0, 0, 0, valid=False),
            slot_write(0x17, table, second, 0, 0, 0, 0, valid=False),
            slot_write(0x18, table, first, slot, 0, 0, 0, valid=False),
            slot_write(0x19, table, second, 0, value, mask, 0x666666),
        ]
        for gap in (0, 0, 3, 1, 7):
            records = [env.send_command(beats) for beats in sequence]
            for record in records:
                await env.wait_command(record)
            await env.cycles(gap)

        if spare is not None:
            # An empty bank placed ahead of the others takes over at the write's commit
            moves = [
                bank_move(0x20, spare, table, 0),
                slot_write(0x21, table, spare, 0, value, mask, 0x777777),
                slot_write(0x22, table, spare, 0, 0, 0, 0, valid=False),
                bank_move(0x23, spare, table, 2),
                slot_write(0x24, table, spare, 0, value, mask, 0x888888),
                slot_write(0x25, table, spare, 0, 0, 0, 0, valid=False),
                bank_move(0x26, spare, 4, 0),
            ]
            records = [env.send_command(beats) for beats in moves]
            for record in records:
                await env.wait_command(record)

        env.stop_traffic()
        await env.quiet()
        await env.command(slot_write(4, table, second, 0, 0, 0, 0, valid=False))
        await env.command(slot_write(5, table, first, slot, 0, 0, 0, valid=False))
        await env.command(bank_move(6, first, 4, 0))
        await env.command(bank_move(7, second, 4, 0))
    await env.finish()
