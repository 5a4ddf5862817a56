import cocotb

from tcam_env import TcamEnv, random_pause
from solgen import HeaderBuilder, prefix_mask, prefix_value, standard_profile
from solmodel import (
    REFRESH_BOUND,
    PortRange,
    Reg,
    Table,
    acl_delete,
    acl_insert,
    bank_move,
    hit_query,
    route_delete,
    route_insert,
    slot_write,
    table_mode,
)
from solmodel.commands import beat0


def malformed_cases(config, r4, r6, a4, spare):
    """Commands that fail one or more checks, with the bank numbers of this build."""
    rows = config.bank_rows
    full80 = (1 << 80) - 1
    write_r4 = slot_write(0x100, Table.R4, r4, 3, 0, full80, 1)
    write_r6 = slot_write(0x101, Table.R6, r6, 2, 0, 0, 2)
    write_a6 = slot_write(0x102, Table.A6, a4, 4, 0, 0, 3)
    cases = [
        # unknown opcode
        [beat0(0x00, 0x200)],
        [beat0(0x09, 0x201)],
        [beat0(0xFF, 0x202), 0, 0],
        # TLAST early and late, over-long
        write_r4[:2],
        write_r4 + [0],
        write_r6[:4],
        write_r6 + [0],
        write_a6[:6],
        write_a6 + [0],
        bank_move(0x203, spare, Table.R4) + [0],
        table_mode(0x204, Table.A6, False) + [0, 0],
        hit_query(0x205, Table.R4, r4, 3)[:1],
        hit_query(0x206, Table.R4, r4, 3) + [0],
        route_insert(0x207, Table.R4, 8, 1, 0x0A000000, 5)[:1],
        acl_delete(0x208, Table.A4, 1) + [0],
        bank_move(0x209, spare, Table.R4) + [0] * 8,
        write_r4 + [0] * 9,
        # table id of the other kind
        route_insert(0x20A, Table.A4, 8, 1, 0x0A000000, 5),
        route_delete(0x20B, Table.A6, 8, 1, 0x0A000000),
        acl_delete(0x20C, Table.R4, 7),
        acl_delete(0x20D, Table.R6, 7),
        acl_insert(0x234, Table.R4, 0, 9, 7, 0, 0),
        acl_insert(0x235, Table.R6, 0, 9, 7, 0, 0)[:3],
        # prefix length and address past it
        route_insert(0x20E, Table.R4, 33, 1, 0, 5),
        route_delete(0x20F, Table.R6, 129, 1, 0),
        route_insert(0x210, Table.R6, 255, 1, 0, 5),
        route_insert(0x211, Table.R4, 8, 1, 0x0A000001, 5),
        route_delete(0x212, Table.R6, 64, 1, 1),
        # value under don't care
        slot_write(0x213, Table.R4, r4, 3, 1, 0, 1),
        slot_write(0x214, Table.A6, a4, 4, 1 << 300, 0, 1),
        acl_insert(0x215, Table.A4, 3, 9, 7, 1 << 100, 0),
        # class over 63
        acl_insert(0x216, Table.A4, 64, 9, 7, 0, 0),
        acl_insert(0x217, Table.A6, 255, 9, 7, 0, 0),
        # row alignment and range
        slot_write(0x218, Table.R6, r6, 1, 0, 0, 1),
        slot_write(0x219, Table.A4, a4, rows - 1, 0, 0, 1),
        hit_query(0x21A, Table.R6, r6, 3),
        # destination over 4
        bank_move(0x21B, spare, 5),
        bank_move(0x21C, spare, 7),
        # raw table
        route_insert(0x21D, Table.R4, 8, 1, 0x0A000000, 5),
        route_delete(0x21E, Table.R6, 0, 1, 0),
        acl_insert(0x21F, Table.A4, 3, 9, 7, 0, 0),
        acl_delete(0x220, Table.A6, 7),
        # bank of another table or of none
        slot_write(0x221, Table.R4, r6, 4, 0, 0, 1),
        slot_write(0x222, Table.A4, spare, 0, 0, 0, 1),
        hit_query(0x223, Table.R6, r4, 2),
        slot_write(0x224, Table.R4, r6, 4, 0, 0, 1, valid=False),
        # bank holds valid rows
        bank_move(0x225, r4, Table.A4),
        bank_move(0x226, r4, 4),
        bank_move(0x227, r4, Table.R4, 3),
        # table owns banks, managed mode
        table_mode(0x228, Table.R4, False),
        table_mode(0x229, Table.R6, True),
        # lowest reason wins
        [beat0(0x0C, 0x22B)] + [0] * 9,
        slot_write(0x22C, Table.R6, r4, 1, 1, 0, 1)[:3],
        slot_write(0x22D, Table.R6, r4, 1, 1, 0, 1),
        slot_write(0x22E, Table.R6, r4, 1, 0, 0, 1),
        route_insert(0x22F, Table.A4, 40, 1, 1, 5),
        route_insert(0x230, Table.R4, 40, 1, 1, 5),
        acl_insert(0x231, Table.A4, 70, 9, 7, 1, 0),
        bank_move(0x232, r4, 6),
        hit_query(0x233, Table.R6, r4, 1),
    ]
    if config.num_banks < 16:
        cases += [
            slot_write(0x240, Table.R4, config.num_banks, 0, 0, 0, 1),
            slot_write(0x241, Table.R4, r4, rows, 0, 0, 1),
            hit_query(0x242, Table.R4, 15, 0),
            bank_move(0x243, config.num_banks, Table.R4),
        ]
    return cases


@cocotb.test(timeout_time=600, timeout_unit="us")
async def malformed(dut):
    """Every MALFORMED reason, the lowest of several, and the two-command sequences."""
    env = TcamEnv(dut, seed=41)
    await env.reset()
    await env.wait_init()
    tables, ranges = await env.setup_standard(numbers=[0, 1, 2, 3])
    if env.config.num_banks >= 16:
        r4, r6, a4, spare, other = 0, 1, 2, 5, 6
    else:
        r4, r6, a4, spare, other = 0, 1, 1, 1, 1
    await env.command(tables.move(r4, Table.R4, 0))
    if r6 != r4:
        await env.command(tables.move(r6, Table.R6, 0))
    if a4 not in (r4, r6):
        await env.command(tables.move(a4, Table.A4, 0))
    for row in (0, 3, 10):
        value = prefix_value(Table.R4, 1, 0x0A000000 | row << 8, 24)
        await env.command(tables.write(Table.R4, r4, row, value, prefix_mask(Table.R4, 24), 0x100 + row))
    await env.command(tables.write(Table.R6, r6, 4, 0, 0, 0x600))
    await env.write(Reg.IRQ_ENABLE, 1 << 3)

    cases = malformed_cases(env.config, r4, r6, a4, spare)
    records = []
    for index, beats in enumerate(cases):
        records.append(env.send_command(beats))
        if index % 4 == 3:
            for header, tuser in [tables.lookup(ranges) for _ in range(6)]:
                env.lookup(header, tuser)
    for record in records:
        await env.wait_command(record)
    for record, beats in zip(records, cases):
        assert record.seen.status != 0, f"command {beats[0]:#x} was not refused"
    await env.command(table_mode(0x250, Table.A6, False))
    await env.check_read(Reg.CMD_ERR_CNT)
    await env.check_read(Reg.IRQ_STATUS)
    await env.check_irq()
    for table in Table:
        await env.check_read(Reg.UPDATE_CNT + 16 * table)
    for word in range(env.config.bank_map_words):
        await env.check_read(Reg.BANK_MAP + 4 * word)
    for bank in range(env.config.num_banks):
        await env.check_read(Reg.VALID_COUNT + 4 * bank)

    # SLOT_WRITE into an empty bank, then BANK_MOVE of it, in both orders
    if env.config.num_banks >= 16:
        await env.command(tables.move(other, Table.R4, 1))
        first = env.send_command(slot_write(0x300, Table.R4, other, 0, 0, 0, 0x31))
        second = env.send_command(bank_move(0x301, other, Table.A4))
        await env.wait_command(second)
        assert first.seen.status == 0 and second.seen.detail == 12
        await env.command(slot_write(0x302, Table.R4, other, 0, 0, 0, 0, valid=False))
        first = env.send_command(bank_move(0x303, other, Table.A4))
        second = env.send_command(slot_write(0x304, Table.R4, other, 0, 0, 0, 0x32))
        await env.wait_command(second)
        assert first.seen.status == 0 and second.seen.detail == 11
        third = env.send_command(slot_write(0x305, Table.A4, other, 0, 0, 0, 0x33))
        fourth = env.send_command(bank_move(0x306, other, 4))
        await env.wait_command(fourth)
        assert third.seen.status == 0 and fourth.seen.detail == 12
    await env.check_read(Reg.CMD_ERR_CNT)
    await env.finish()


@cocotb.test(timeout_time=600, timeout_unit="us")
async def hit_bits(dut):
    """HIT_QUERY against sparse hits, HIT registers and their clear."""
    env = TcamEnv(dut, seed=42)
    await env.reset()
    await env.wait_init()
    rng = env.rng
    profile = standard_profile(5)
    await env.write_profile(5, profile)
    a6 = 1
    await env.command(bank_move(1, 0, Table.R4))
    await env.command(bank_move(2, a6, Table.A6))
    slots = [(Table.R4, 0, 4), (Table.R4, 0, 5), (Table.A6, a6, 8), (Table.A6, a6, env.config.bank_rows - 4)]
    headers = []
    builder = HeaderBuilder(rng)
    for index, (table, bank, row) in enumerate(slots):
        if table == Table.R4:
            value = prefix_value(Table.R4, 3, 0x0A000000 | index << 16, 16)
            mask = prefix_mask(Table.R4, 16)
            header = builder.route_header(profile, table, value, mask)
        else:
            mask = 0xFFFF << (320 - 48)
            value = (0x1000 + index) << (320 - 48)
            header = builder.acl_header(profile, [PortRange()] * 32, table, value, mask)
        await env.command(slot_write(3, table, bank, row, value, mask, 0x10 + index))
        headers.append(header)
    miss = builder.random_header()

    def next_request():
        choice = rng.random()
        if choice < 0.97:
            return miss, 5
        return headers[rng.randrange(len(headers))], 5 | rng.getrandbits(16) << 4

    env.cpl_sink.set_pause_generator(random_pause(rng, 0.5))
    env.start_traffic(next_request)
    records = []
    for _ in range(160):
        table, bank, row = rng.choice(slots)
        records.append(env.send_command(hit_query(4, table, bank, row, clear=rng.random() < 0.7)))
        if rng.random() < 0.3:
            await env.cycles(rng.randrange(1, 20))
        while env.cmd_source.count() > 2:
            await env.cycles(1)
    for record in records:
        await env.wait_command(record)
    env.stop_traffic()
    env.cpl_sink.clear_pause_generator()
    env.cpl_sink.pause = False
    await env.quiet()
    ones = sum(record.seen.hit for record in records)
    assert 10 < ones < len(records) - 10, f"{ones} of {len(records)} queries saw the bit set"

    # HIT registers
    words = sorted({(bank * env.config.bank_rows + row) // 32 for _, bank, row in slots})
    for word in words:
        await env.check_read(Reg.HIT + 4 * word)
    for word in words:
        await env.write(Reg.HIT + 4 * word, 0)
        await env.check_read(Reg.HIT + 4 * word)
        await env.write(Reg.HIT + 4 * word, rng.getrandbits(32))
        await env.check_read(Reg.HIT + 4 * word)
        await env.write(Reg.HIT + 4 * word, 0xFFFFFFFF)
        await env.check_read(Reg.HIT + 4 * word)

    # A clear that meets hits: lookups after the clear set the bit again
    table, bank, row = slots[0]
    env.start_traffic(lambda: (headers[0], 5))
    await env.cycles(30)
    await env.write(Reg.HIT + 4 * (row // 32), 1 << (row % 32))
    await env.cycles(40)
    env.stop_traffic()
    await env.check_read(Reg.HIT + 4 * (row // 32))
    record = await env.command(hit_query(5, table, bank, row, clear=True))
    assert record.seen.hit == 1

    # SLOT_WRITE clears the bit of its entry
    env.lookup(headers[2], 5)
    await env.quiet()
    await env.command(slot_write(6, Table.A6, a6, 8, 0, 0, 0, valid=False))
    record = await env.command(hit_query(7, Table.A6, a6, 8))
    assert record.seen.hit == 0
    await env.finish()


async def inject_and_look(env, cases):
    """Arm ERR_INJECT, write the entry, look it up, then again after the refresh."""
    await env.reset()
    await env.wait_init()
    rng = env.rng
    profile = standard_profile(0)
    await env.write_profile(0, profile)
    builder = HeaderBuilder(rng)
    ranges = [PortRange()] * 32
    await env.command(bank_move(1, 0, Table.R4))
    await env.command(bank_move(2, 1, Table.A4))
    await env.write(Reg.IRQ_ENABLE, 0x3F)

    for index, (table, bank, row, code) in enumerate(cases):
        if table == Table.R4:
            value = prefix_value(table, 9, 0xC0A80000 | index << 8, 24)
            mask = prefix_mask(table, 24)
            header = builder.route_header(profile, table, value, mask)
        else:
            mask = 0xFFFFFF << 128
            value = (0xABC000 | index) << 128
            header = builder.acl_header(profile, ranges, table, value, mask)
        await env.write(Reg.ERR_INJECT, code)
        await env.check_read(Reg.ERR_INJECT)
        await env.command(slot_write(0x10 + index, table, bank, row, value, mask, 0x5A5A50 | index))
        await env.check_read(Reg.ERR_INJECT)

        env.lookup(header, 0 | 0x111 << 4)
        await env.quiet()
        for addr in (Reg.AD_CORR_CNT, Reg.AD_UNCORR_CNT, Reg.AD_ERR_SLOT, Reg.IRQ_STATUS):
            await env.check_read(addr)
        await env.check_irq()

        # Lookups inside the refresh window may see either value
        for _ in range(3):
            env.lookup(header, 0 | 0x222 << 4)
        await env.cycles(REFRESH_BOUND + 50)
        env.lookup(header, 0 | 0x333 << 4)
        await env.quiet()
        for addr in (Reg.AD_CORR_CNT, Reg.AD_UNCORR_CNT):
            await env.check_read(addr)
        await env.write(Reg.IRQ_STATUS, 0x3)
        await env.check_irq()
    await env.check_read(Reg.IRQ_STATUS)
    await env.finish()


@cocotb.test(timeout_time=600, timeout_unit="us")
async def ad_errors(dut):
    """Injected associated-data errors: corrected, flagged, then repaired from the shadow."""
    env = TcamEnv(dut, seed=43)
    cases = [
        (Table.R4, 0, 7, 0x1),
        (Table.R4, 0, 9, 0x3),
        (Table.A4, 1, 6, 0x1),
        (Table.A4, 1, 12, 0x3),
    ]
    await inject_and_look(env, cases)


@cocotb.test(timeout_time=300, timeout_unit="us")
async def ad_error_code_bit1(dut):
    """ERR_INJECT[1:0] = 2 inverts two code bits, so the error is uncorrectable."""
    env = TcamEnv(dut, seed=44)
    await inject_and_look(env, [(Table.R4, 0, 3, 0x2), (Table.A4, 1, 4, 0x2)])
