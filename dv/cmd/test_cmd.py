from collections import Counter

import cocotb
from cocotb.triggers import RisingEdge

import cmd_model as cm
from bankmap.bankmap_model import DEST_NONE
from cmd_bench import CPL_DEPTH, CmdBench, EngineScript, new_bench, random_pause


# DIRECTED TESTS
@cocotb.test()
async def test_every_opcode(dut):
    bench = await new_bench(dut, 11)
    nb = bench.num_banks
    rng = bench.rng
    bench.send(cm.table_mode(bench.next_tag(), cm.R4, 0), "TABLE_MODE raw")
    tables = [cm.R4, cm.R6, cm.A4, cm.A6] if nb >= 4 else [cm.R4, cm.A6]
    for index, table in enumerate(tables):
        bench.move(index, table, 0)
    for index, table in enumerate(tables):
        bench.write(table, index, 0)
        bench.query(table, index, 0, clear=1)
        bench.write(table, index, 0, valid=0, name="SLOT_WRITE invalidate")
    bench.send(cm.route_command(cm.OP_ROUTE_INSERT, bench.next_tag(), cm.R4, 24, 5,
                                0x0A000100, 77), "ROUTE_INSERT")
    bench.send(cm.route_command(cm.OP_ROUTE_DELETE, bench.next_tag(), cm.R6, 64, 5,
                                0x2001_0db8 << 96), "ROUTE_DELETE")
    value, mask = cm.clean_ternary(cm.A4, rng)
    bench.send(cm.acl_insert(bench.next_tag(), cm.A4, 3, 7, 0x123456, value, mask), "ACL_INSERT")
    bench.send(cm.acl_delete(bench.next_tag(), cm.A6, 7), "ACL_DELETE")
    bench.move(0, DEST_NONE, 0)
    await bench.drain()
    assert bench.reasons == Counter({10: 4}), bench.reasons


@cocotb.test()
async def test_every_reason(dut):
    bench = await new_bench(dut, 12)
    nb, rows = bench.num_banks, bench.bank_rows
    tag = bench.next_tag
    a4_bank = 1 % nb
    bench.move(0, cm.R4, 0)
    bench.move(a4_bank, cm.A4, 0)
    v4, m4 = cm.clean_ternary(cm.A4, bench.rng)
    bench.send([cm.beat0(0x00, tag())], "opcode 0")
    bench.send([cm.beat0(0x09, tag()), 0], "opcode 9")
    bench.send([cm.beat0(0xFF, tag())] * 9, "opcode 255, nine beats")
    bench.send(cm.slot_write(tag(), cm.R4, 0, 0, 1, 0, 0, 0)[:2], "SLOT_WRITE short")
    bench.send(cm.route_command(cm.OP_ROUTE_INSERT, tag(), cm.A4, 8, 0, 0), "ROUTE on A4")
    bench.send(cm.acl_delete(tag(), cm.R6, 1), "ACL_DELETE on R6")
    bench.send(cm.route_command(cm.OP_ROUTE_INSERT, tag(), cm.R4, 33, 0, 0), "prefix 33")
    bench.send(cm.route_command(cm.OP_ROUTE_DELETE, tag(), cm.R6, 129, 0, 0), "prefix 129")
    bench.send(cm.route_command(cm.OP_ROUTE_INSERT, tag(), cm.R4, 24, 0, 0x0A0000FF),
               "address past prefix")
    bench.send(cm.route_command(cm.OP_ROUTE_DELETE, tag(), cm.R6, 0, 0, 1 << 127),
               "address past /0")
    bench.send(cm.acl_insert(tag(), cm.A4, 1, 2, 3, v4 | 1, m4 & ~1), "ACL value under dc")
    bench.send(cm.slot_write(tag(), cm.R4, 0, 0, 1, 0, 1 << 79, 0), "SLOT_WRITE value under dc")
    bench.send(cm.acl_insert(tag(), cm.A4, 64, 2, 3, v4, m4), "class 64")
    bench.send(cm.slot_write(tag(), cm.A6, 0, 2, 1, 0, 0, 0), "A6 row 2")
    bench.send(cm.hit_query(tag(), cm.R6, 0, 1, 0), "R6 odd row")
    if nb < 16:
        bench.send(cm.bank_move(tag(), nb, cm.R4, 0), "bank outside the array")
        bench.send(cm.hit_query(tag(), cm.R4, nb, 0, 0), "HIT_QUERY bank outside")
    if rows < 256:
        bench.send(cm.slot_write(tag(), cm.R4, 0, rows, 1, 0, 0, 0), "row outside the bank")
    bench.send(cm.bank_move(tag(), 0, 5, 0), "destination 5")
    bench.send(cm.bank_move(tag(), 0, 7, 0), "destination 7")
    bench.send(cm.route_command(cm.OP_ROUTE_INSERT, tag(), cm.R4, 8, 1, 0x0A000000), "raw R4")
    bench.send(cm.acl_insert(tag(), cm.A6, 1, 2, 3, 0, 0), "raw A6")
    bench.send(cm.slot_write(tag(), cm.R6, 0, 0, 1, 0, 0, 0), "R6 write to an R4 bank")
    bench.send(cm.hit_query(tag(), cm.A6, a4_bank, 0, 0), "A6 query to an A4 bank")
    spare = nb - 1 if nb > 2 else None
    if spare is not None:
        bench.send(cm.slot_write(tag(), cm.R4, spare, 0, 1, 0, 0, 0), "write to an unassigned bank")
    bench.write(cm.R4, 0, 3)
    bench.send(cm.bank_move(tag(), 0, cm.R6, 0), "move a bank with a valid row")
    bench.send(cm.bank_move(tag(), 0, DEST_NONE, 0), "move a bank with a valid row to none")
    bench.send(cm.table_mode(tag(), cm.R4, 0), "TABLE_MODE on a table with banks")
    bench.send(cm.table_mode(tag(), cm.R6, 1), "TABLE_MODE managed")
    bench.send(cm.route_query(tag(), cm.R6, 129, 1, 0, 0), "route query prefix 129")
    bench.send(cm.route_query(tag(), cm.R6, 8, 1, 1, 0), "route query address past prefix")
    bench.write(cm.R4, 0, 3, valid=0)
    bench.move(0, DEST_NONE, 0, name="move after the invalidate")
    bench.mode(cm.A6, 1)
    await bench.drain()
    bench.set_used(cm.A6, True)
    bench.move(a4_bank, cm.A6, 0, name="move into an A6 that holds rules")
    await bench.drain()
    # Reasons 15 and 16 are reserved and never reported.
    expected = set(range(1, 14))
    assert set(bench.reasons) == expected, f"reasons seen {sorted(bench.reasons)}"
    assert bench.reasons[4] == 3 and bench.reasons[5] == 3, bench.reasons


@cocotb.test()
async def test_lowest_reason_wins(dut):
    bench = await new_bench(dut, 13)
    tag = bench.next_tag
    bench.move(0, cm.R4, 0)
    bench.write(cm.R4, 0, 0)
    cases = [
        (cm.slot_write(tag(), cm.R6, 0, 1, 1, 0, 1, 0)[:3], 2),   # beats, row, dc, owner
        (cm.route_command(cm.OP_ROUTE_INSERT, tag(), cm.A6, 200, 0, 1)[:1], 2),
        (cm.route_command(cm.OP_ROUTE_INSERT, tag(), cm.A6, 200, 0, 1), 3),
        (cm.route_command(cm.OP_ROUTE_DELETE, tag(), cm.R4, 40, 0, 0xFF), 4),
        (cm.route_command(cm.OP_ROUTE_INSERT, tag(), cm.R4, 16, 0, 0xFF), 5),
        (cm.acl_insert(tag(), cm.A4, 99, 0, 0, 1, 0), 6),
        (cm.acl_insert(tag(), cm.A4, 99, 0, 0, 0, 0), 7),
        (cm.slot_write(tag(), cm.R6, 0, 1, 1, 0, 1, 0), 6),
        (cm.slot_write(tag(), cm.R6, 0, 1, 0, 0, 1, 0), 8),
        (cm.hit_query(tag(), cm.A6, 0, 2, 1), 8),
        (cm.bank_move(tag(), 0, 6, 0), 9),
        (cm.acl_delete(tag(), cm.A4, 0), 10),
        (cm.hit_query(tag(), cm.A4, 0, 0, 1), 11),
        (cm.table_mode(tag(), cm.R4, 1), 13),
        (cm.table_mode(tag(), cm.R6, 1), 0),
        (cm.route_query(tag(), cm.R6, 200, 0, 1, 1)[:1], 2),
        (cm.route_query(tag(), cm.R6, 200, 0, 1, 1), 4),
        (cm.route_query(tag(), cm.R6, 127, 0, 3, 1), 5),
        (cm.route_query(tag(), cm.R6, 128, 0, 3, 1), None),  # to the route engine
        (cm.route_command(cm.OP_ROUTE_INSERT, tag(), cm.R6, 129, 0, 1), 4),
        (cm.route_command(cm.OP_ROUTE_DELETE, tag(), cm.R6, 0, 0, 1), 5),
        (cm.table_mode(tag(), cm.R6, 0), 0),
    ]
    for beats, reason in cases:
        script = EngineScript(status=cm.ST_KEY_MISSING) if reason is None else None
        command = bench.send(beats, f"reason {reason} case", script=script)
        assert command.expect.detail == reason, (command, command.expect)
    bench.send(cm.bank_move(tag(), 0, DEST_NONE, 0), "move with a valid row")
    await bench.drain()


@cocotb.test()
async def test_beat_counts(dut):
    bench = await new_bench(dut, 14)
    tag = bench.next_tag
    bench.move(0, cm.A6, 0)
    good = {
        "ROUTE_INSERT": cm.route_command(cm.OP_ROUTE_INSERT, tag(), cm.R4, 8, 0, 0x0A000000),
        "ACL_INSERT A4": cm.acl_insert(tag(), cm.A4, 0, 0, 0, 0, 0),
        "ACL_INSERT A6": cm.acl_insert(tag(), cm.A6, 0, 0, 0, 0, 0),
        "ACL_DELETE": cm.acl_delete(tag(), cm.A4, 0),
        "SLOT_WRITE R4": cm.slot_write(tag(), cm.R4, 0, 0, 1, 0, 0, 0),
        "SLOT_WRITE R6": cm.slot_write(tag(), cm.R6, 0, 0, 1, 0, 0, 0),
        "SLOT_WRITE A6": cm.slot_write(tag(), cm.A6, 0, 0, 0, 0, 0, 0),
        "BANK_MOVE": cm.bank_move(tag(), 1 % bench.num_banks, DEST_NONE, 0),
        "TABLE_MODE": cm.table_mode(tag(), cm.R6, 0),
        "HIT_QUERY": cm.hit_query(tag(), cm.A6, 0, 0, 0),
    }
    for name, beats in good.items():
        bench.send(beats[:-1] if len(beats) > 1 else beats + [0], f"{name} early or late")
        bench.send(beats + [0], f"{name} late")
        bench.send(beats, name)
    for length in (8, 9, 15, 40):
        bench.send(good["SLOT_WRITE A6"] + [0] * (length - 7), f"{length} beats")
        bench.send(good["TABLE_MODE"], "TABLE_MODE after an over-long command")
    await bench.drain()
    assert bench.reasons[2] == 2 * len(good) + 4, bench.reasons


@cocotb.test()
async def test_completion_backpressure(dut):
    bench = await new_bench(dut, 15)
    bench.sink.pause = True
    await bench.wait_cycles(bench.init_cycles + 10)
    for index in range(6):
        bench.send(cm.table_mode(bench.next_tag(), index % 4, 0), "TABLE_MODE")
    await bench.wait_cycles(100)
    assert bench.accepted == CPL_DEPTH, f"{bench.accepted} accepted with the queue full"
    assert int(dut.s_axis_cmd_tvalid.value) and int(dut.s_axis_cmd_tlast.value)
    assert not int(dut.s_axis_cmd_tready.value), "last beat taken with the queue full"
    bench.sink.pause = False
    await bench.wait_cycles(1)
    bench.sink.set_pause_generator(random_pause(bench.rng, 0.7))
    await bench.drain()
    bench.sink.clear_pause_generator()


@cocotb.test()
async def test_busy_holds_last_beat(dut):
    bench = await new_bench(dut, 16)
    bench.resp_delay = (40, 40)
    bench.move(0, cm.A6, 0)
    first = bench.write(cm.A6, 0, 0)
    second = bench.write(cm.A6, 0, 4)
    third = bench.query(cm.A6, 0, 4, 0)
    await bench.drain()
    assert second.first_beat_cycle > first.accept_cycle + 40, "beats taken while busy"
    assert second.accept_cycle > first.accept_cycle + 40, "last beat taken while busy"
    assert third.accept_cycle > second.accept_cycle + 40


@cocotb.test()
async def test_init_done_holds_commands(dut):
    bench = CmdBench(dut, 17)
    bench.init_cycles = 300
    await bench.start()
    command = bench.send(cm.table_mode(bench.next_tag(), cm.R4, 0), "TABLE_MODE")
    await bench.drain()
    assert command.accept_cycle >= bench.init_at, "command accepted before init done"


@cocotb.test()
async def test_move_ranks(dut):
    bench = await new_bench(dut, 22)
    nb = bench.num_banks
    for rank in (0, 2, 15, 1, 3, 14, 0, 7):
        for bank in range(nb):
            bench.move(bank, cm.A4, rank, name=f"BANK_MOVE rank {rank}")
        bench.move(rank % nb, cm.A6, rank, name=f"BANK_MOVE to A6 rank {rank}")
    for bank in range(nb):
        bench.move(bank, DEST_NONE, 9)
    await bench.drain()
    assert bench.statuses[cm.ST_OK] == 9 * nb + 8, bench.statuses


@cocotb.test()
async def test_hit_query_clear(dut):
    bench = await new_bench(dut, 18)
    bench.move(0, cm.R6, 0)
    bench.write(cm.R6, 0, 6)
    for clear in (0, 1, 0, 1, 1, 0):
        for hit_rate in (0.0, 1.0):
            bench.hit_rate = hit_rate
            bench.query(cm.R6, 0, 6, clear, name=f"HIT_QUERY clear {clear}")
            await bench.drain()
    assert bench.statuses[cm.ST_OK] == 14


@cocotb.test()
async def test_slot_write_encoding(dut):
    bench = await new_bench(dut, 19)
    nb, rows = bench.num_banks, bench.bank_rows
    for table in (cm.R4, cm.R6, cm.A4, cm.A6):
        bank = table % nb
        bench.move(bank, table, 0)
        width = cm.ROW_W * cm.ROWS_PER_ENTRY[table]
        step = cm.ROWS_PER_ENTRY[table]
        last = rows - step
        patterns = [((1 << width) - 1, (1 << width) - 1), (0, (1 << width) - 1), (0, 0)]
        patterns += [cm.clean_ternary(table, bench.rng, care) for care in (0.1, 0.5, 0.9)]
        for index, (value, mask) in enumerate(patterns):
            # Value bits past the entry width are ignored, even under a clear mask.
            pad = ((1 << (cm.BEAT_W * cm.value_beat_count(table))) - 1) ^ ((1 << width) - 1)
            bench.write(table, bank, (index * step) % rows, value=value | pad, mask=mask,
                        name=f"SLOT_WRITE {cm.TABLE_NAMES[table]} pattern {index}")
        bench.write(table, bank, last, name=f"SLOT_WRITE {cm.TABLE_NAMES[table]} last entry")
        bench.write(table, bank, last, valid=0, value=1, mask=0, name="invalidate ignores data")
        await bench.drain()
        for row in range(0, len(patterns) * step, step):
            bench.write(table, bank, row % rows, valid=0)
        bench.move(bank, DEST_NONE, 0)
        await bench.drain()
    assert bench.statuses[cm.ST_MALFORMED] == 0, bench.reasons


@cocotb.test()
async def test_shadow_error_response(dut):
    bench = await new_bench(dut, 20)
    bench.move(0, cm.A4, 0)
    value, mask = cm.clean_ternary(cm.A4, bench.rng)
    beats = cm.slot_write(bench.next_tag(), cm.A4, 0, 2, 1, 5, value, mask)
    bench.send(beats, "SLOT_WRITE with a shadow error", shadow_error=True)
    bench.write(cm.A4, 0, 2)
    await bench.drain()
    assert bench.statuses[cm.ST_SHADOW_ERROR] == 1


@cocotb.test()
async def test_reset_mid_command(dut):
    bench = await new_bench(dut, 21)
    bench.resp_delay = (30, 30)
    bench.move(0, cm.R4, 0)
    bench.write(cm.R4, 0, 1)
    for _ in range(2000):
        await RisingEdge(dut.clk)
        if bench.writer_jobs:
            break
    await bench.wait_cycles(5)
    assert int(dut.cmd_csr_busy.value), "write not executing"
    bench.sent = bench.sent[:bench.popped]
    await bench.reset()
    await bench.wait_cycles(3)
    assert not int(dut.m_axis_cpl_tvalid.value), "completion after reset"
    assert not int(dut.cmd_csr_busy.value)
    bench.resp_delay = (1, 3)
    bench.move(0, cm.R4, 0)
    bench.write(cm.R4, 0, 1)
    bench.move(0, DEST_NONE, 0)
    await bench.drain()
    assert bench.reasons[12] == 1


# ACL ENGINE TESTS
BEAT_MASK = (1 << cm.BEAT_W) - 1


def named_bits(opcode, managed_query=False, route=False):
    # Beat 0 bits that the command names
    fields = [(0, 8), (16, 16), (32, 2)]
    route_query = [(40, 8), (48, 12), (63, 1)] if route else [(48, 12), (63, 1)]
    fields += {cm.OP_ROUTE_INSERT: [(40, 8), (48, 12), (64, 20), (96, 12)],
               cm.OP_ROUTE_DELETE: [(40, 8), (48, 12)],
               cm.OP_ACL_INSERT: [(40, 8), (48, 12), (64, 24)],
               cm.OP_ACL_DELETE: [(48, 12)],
               cm.OP_HIT_QUERY: route_query if managed_query else []}[opcode]
    return sum(((1 << width) - 1) << lo for lo, width in fields)


def with_reserved(beats, rng, managed_query=False):
    # Sets random reserved bits of beat 0, which the engine must never see,
    # and the ignored bits of an R4 address beat.
    opcode = cm.bits(beats[0], 0, 8)
    table = cm.bits(beats[0], 32, 2)
    route = table in cm.ROUTE_TABLES
    reserved = BEAT_MASK & ~named_bits(opcode, managed_query, route)
    beats = [beats[0] | (rng.getrandbits(cm.BEAT_W) & reserved)] + beats[1:]
    if route and table == cm.R4 and len(beats) == 2:
        beats[1] |= rng.getrandbits(cm.BEAT_W - cm.V4_ADDR_W) << cm.V4_ADDR_W
    return beats


async def managed_bench(dut, seed):
    # A4 and A6 managed, with bank 0 in A4 and bank 1 in A6
    bench = await new_bench(dut, seed)
    bench.mode(cm.A4, 1)
    bench.mode(cm.A6, 1)
    bench.move(0, cm.A4, 0)
    bench.move(1, cm.A6, 0)
    await bench.drain()
    assert int(dut.cmd_csr_table_managed.value) == 0b1100
    return bench


@cocotb.test()
async def test_table_mode_managed(dut):
    bench = await new_bench(dut, 30)
    checks = [
        (bench.mode(cm.A4, 1), cm.ST_OK, 0, 0b0100),
        (bench.mode(cm.A6, 1), cm.ST_OK, 0, 0b1100),
        (bench.mode(cm.R4, 1), cm.ST_OK, 0, 0b1101),
        (bench.mode(cm.R6, 1), cm.ST_OK, 0, 0b1111),
        (bench.mode(cm.R4, 0), cm.ST_OK, 0, 0b1110),
        (bench.mode(cm.A4, 0), cm.ST_OK, 0, 0b1010),
        (bench.mode(cm.A4, 1), cm.ST_OK, 0, 0b1110),
    ]
    await bench.drain()
    for command, status, detail, modes in checks:
        assert (command.cpl["status"], command.cpl["detail"]) == (status, detail), command
        assert command.expect.modes == modes, command

    # A table that owns banks keeps its mode.
    bench.move(0, cm.A4, 0)
    bench.move(1, cm.R6, 0)
    refused = [bench.mode(cm.A4, 0), bench.mode(cm.A4, 1), bench.mode(cm.R6, 0),
               bench.mode(cm.R6, 1)]
    await bench.drain()
    assert [c.cpl["detail"] for c in refused] == [13, 13, 13, 13]
    assert int(dut.cmd_csr_table_managed.value) == 0b1110

    # Raw forms on a managed table and managed forms on a raw one
    value, mask = cm.clean_ternary(cm.A6, bench.rng)
    managed_delete = bench.delete(cm.A6, 1)
    slot = bench.write(cm.A4, 0, 0, name="SLOT_WRITE to a managed table")
    await bench.drain()
    assert managed_delete.engine_req is not None and slot.cpl["detail"] == 10
    bench.move(0, DEST_NONE, 0)
    bench.mode(cm.A6, 0)
    await bench.drain()
    raw = [bench.send(cm.acl_insert(bench.next_tag(), cm.A6, 1, 2, 3, value, mask), "raw A6"),
           bench.send(cm.acl_delete(bench.next_tag(), cm.A6, 2), "raw A6 delete"),
           bench.send(cm.acl_delete(bench.next_tag(), cm.R4, 2), "ACL_DELETE on R4")]
    await bench.drain()
    assert [c.cpl["detail"] for c in raw] == [10, 10, 3]
    assert int(dut.cmd_csr_table_managed.value) == 0b0110


@cocotb.test()
async def test_engine_request_fields(dut):
    # Walks a one through every key, mask and field bit of ACL_INSERT, so
    # each bit of the request is checked on its own.
    bench = await managed_bench(dut, 31)
    rng = bench.rng
    for table in (cm.A4, cm.A6):
        width = cm.ROW_W * cm.ROWS_PER_ENTRY[table]
        pad = ((1 << (cm.BEAT_W * cm.value_beat_count(table))) - 1) ^ ((1 << width) - 1)
        for bit in range(width):
            value = 1 << bit
            mask = value | 1 << (width - 1 - bit)
            if bit % 7 == 0:
                value |= pad
            beats = cm.acl_insert(bench.next_tag(), table, 1 << (bit % 6), 1 << (bit % 12),
                                  1 << (bit % 24), value, mask)
            if bit % 3 == 0:
                beats = with_reserved(beats, rng)
            bench.send(beats, f"ACL_INSERT {cm.TABLE_NAMES[table]} bit {bit}",
                       script=EngineScript(status=cm.ST_TABLE_FULL, done_delay=(1, 1)))
            if bit % 40 == 39:
                await bench.drain()
        for class_value in (0, 63):
            value, mask = cm.clean_ternary(table, rng)
            beats = with_reserved(cm.acl_insert(bench.next_tag(), table, class_value, 0xFFF,
                                                0xFFFFFF, value, mask), rng)
            bench.send(beats, f"ACL_INSERT class {class_value}",
                       script=EngineScript(status=cm.ST_TABLE_FULL))
        for rule_id in (0, 0xFFF, 0xA5A, 0x5A5):
            beats = with_reserved(cm.acl_delete(bench.next_tag(), table, rule_id), rng)
            bench.send(beats, f"ACL_DELETE {rule_id:#x}",
                       script=EngineScript(status=cm.ST_KEY_MISSING))
        await bench.drain()
    requests = [c for c in bench.sent if c.expect.kind == "engine"]
    assert requests and all(c.engine_req is not None for c in requests)
    # Every bit of x and y was seen set in some request.
    for table in (cm.A4, cm.A6):
        seen_x = seen_y = 0
        for c in requests:
            if c.engine_req["table_id"] == table:
                seen_x |= c.engine_req["x"]
                seen_y |= c.engine_req["y"]
        rows = cm.ROWS_PER_ENTRY[table]
        full = (1 << (cm.ROW_W * rows)) - 1
        assert seen_x == full and seen_y == full, cm.TABLE_NAMES[table]


@cocotb.test()
async def test_acl_dispatch(dut):
    bench = await managed_bench(dut, 32)
    rng = bench.rng
    for index in range(40):
        table = rng.choice((cm.A4, cm.A6))
        rule_id = rng.getrandbits(12)
        if index % 3 == 2:
            bench.delete(table, rule_id)
        else:
            value, mask = cm.clean_ternary(table, rng, rng.choice((0.1, 0.5, 0.9)))
            beats = cm.acl_insert(bench.next_tag(), table, rng.randrange(64), rule_id,
                                  rng.getrandbits(24), value, mask)
            bench.send(with_reserved(beats, rng), f"ACL_INSERT {cm.TABLE_NAMES[table]}")
    await bench.drain()

    # Format reasons stay ahead of the engine, and a route table id is reason 3.
    v4, m4 = cm.clean_ternary(cm.A4, rng)
    refused = [
        (cm.acl_insert(bench.next_tag(), cm.A4, 64, 1, 0, v4, m4), 7),
        (cm.acl_insert(bench.next_tag(), cm.A4, 1, 1, 0, v4 | 1 << 5, m4 & ~(1 << 5)), 6),
        (cm.acl_insert(bench.next_tag(), cm.A6, 1, 1, 0, v4, m4)[:5], 2),
        (cm.acl_delete(bench.next_tag(), cm.A4, 1) + [0], 2),
        (cm.acl_delete(bench.next_tag(), cm.R6, 1), 3),
        (cm.acl_insert(bench.next_tag(), cm.R4, 1, 1, 0, 0, 0), 3),
    ]
    sent = [bench.send(beats, f"refused {reason}") for beats, reason in refused]
    await bench.drain()
    assert [c.cpl["detail"] for c in sent] == [reason for _, reason in refused]
    assert all(c.engine_req is None for c in sent)
    assert bench.expected_updates[cm.A4] + bench.expected_updates[cm.A6] > 0


@cocotb.test()
async def test_rule_query(dut):
    # The managed form names a rule, so bank and row checks do not apply.
    bench = await managed_bench(dut, 33)
    bench.set_used(cm.A4, True)
    bench.set_used(cm.A6, True)
    queries = []
    for rule_id in (0x001, 0x0FF, 0xFFF, 0x803, 0x7FE):
        for table in (cm.A4, cm.A6):
            for clear in (0, 1):
                beats = cm.rule_query(bench.next_tag(), table, rule_id, clear,
                                      bench.rng.getrandbits(128))
                beats = with_reserved(beats, bench.rng, managed_query=True)
                hit_op = bench.random_op()
                hit_op.update(op=cm.SOP_HIT_QUERY, hit_clear=clear)
                script = EngineScript(ops=[hit_op], hit_op=0)
                queries.append(bench.send(beats, f"rule query {rule_id:#x}", script=script))
    # The hit bit of a failed query reads 0 whatever the result carries.
    missing = bench.send(cm.rule_query(bench.next_tag(), cm.A4, 0x123, 1), "dead rule",
                         script=EngineScript(status=cm.ST_KEY_MISSING, hit=1))
    await bench.drain()
    for command in queries:
        assert command.cpl["status"] == cm.ST_OK
        assert command.cpl["hit"] == command.engine_resps[0]["hit"]
        assert command.cpl["commit_seq"] == command.engine_resps[0]["stamp"]
    assert (missing.cpl["status"], missing.cpl["hit"]) == (cm.ST_KEY_MISSING, 0)
    hits = Counter(c.cpl["hit"] for c in queries)
    assert hits[0] and hits[1], hits

    # Raw forms keep their checks on the raw tables.
    bench.set_used(cm.A4, False)
    bench.set_used(cm.A6, False)
    bench.move(0, DEST_NONE, 0)
    bench.move(1, DEST_NONE, 0)
    bench.mode(cm.A6, 0)
    bench.move(0, cm.A6, 0)
    raw = [bench.query(cm.A6, 0, 2, 0, name="raw A6 row 2"),
           bench.query(cm.A6, 0, 4, 1, name="raw A6 row 4"),
           bench.send(cm.rule_query(bench.next_tag(), cm.A6, 0x001, 0), "raw A6 row 1 bank 0"),
           bench.send(cm.hit_query(bench.next_tag(), cm.A4, 0, 1, 0)[:1],
                      "managed query, one beat")]
    await bench.drain()
    assert [c.cpl["detail"] for c in raw] == [8, 0, 8, 2]
    assert raw[1].expect.kind == "op"


@cocotb.test()
async def test_renumber_pulses(dut):
    # Each managed table that changes size is renumbered once, in the cycle
    # after the switch, and the move completes after the engine's busy flag
    # falls. A rank change within one table renumbers nothing.
    bench = await new_bench(dut, 35)
    bench.renumber_busy = (12, 12)
    bench.mode(cm.A4, 1)
    bench.mode(cm.A6, 1)
    bench.mode(cm.R6, 1)
    steps = [
        (cm.A4, 0b0100),     # join
        (cm.A4, 0b0000),     # new rank in its own table
        (cm.A6, 0b1100),     # leave one managed table for the other
        (cm.R4, 0b1000),     # leave for a raw table
        (DEST_NONE, 0b0000),
        (cm.A6, 0b1000),
        (cm.R6, 0b1010),     # from an ACL table to a route table
        (cm.R6, 0b0000),
        (cm.R4, 0b0010),
        (DEST_NONE, 0b0000),
    ]
    moves = [bench.move(0, dest, 1, name=f"move to {dest}") for dest, _ in steps]
    bench.mode(cm.A4, 0)
    bench.mode(cm.R4, 1)
    raw = [bench.move(0, cm.A4, 0), bench.move(0, cm.A6, 0), bench.move(0, cm.R4, 0),
           bench.move(0, DEST_NONE, 0)]
    await bench.drain()
    expected = [(mask, command) for (_, mask), command in zip(steps, moves) if mask]
    expected += [(0b1000, raw[1]), (0b1001, raw[2]), (0b0001, raw[3])]
    assert bench.renumber_pulses == expected, [(m, c.name) for m, c in bench.renumber_pulses]
    for mask, command in bench.renumber_pulses:
        assert command.cpl["status"] == cm.ST_OK
        assert command.cpl_cycle > command.renumber_cycle + 12, f"{command}: renumber skipped"
    grows = [c.expect.plan.renumber for c in (moves[2], moves[6], raw[2])]
    assert grows == [{"plo": (0b11, 0b10)}, {"plo": (0b10, 0), "cao": (0b10, 0b10)},
                     {"plo": (0b10, 0), "cao": (0b01, 0b01)}], grows

    # A table with entries renumbers too, and an empty one takes the whole
    # new size as its pool.
    bench.move(1, cm.A6, 0)
    await bench.drain()
    per_bank = bench.model.entries_per_bank(cm.A6)
    bench.set_pool(cm.A6, 0, per_bank - 1)
    bench.move(0, cm.A6, 0, name="join an A6 with entries")
    await bench.drain()
    assert bench.pool[cm.A6] == (0, 2 * per_bank - 1), bench.pool
    bench.move(0, DEST_NONE, 0, name="leave an A6 with entries")
    bench.move(0, cm.A4, 0, name="join the raw A4")
    await bench.drain()
    assert bench.pool[cm.A6] == (0, per_bank - 1), bench.pool
    assert bench.renumber_pulses[-2:] == [(0b1000, bench.sent[-3]), (0b1000, bench.sent[-2])]


def slide_case(per_bank, first, end, rank):
    # Rank, slide count and direction of a bank joining a one-bank table
    # with pool [first, end): the reference for the hand-picked cases below
    low, high = -(-first // per_bank), end // per_bank
    if low <= high:
        return min(max(rank, low), high), 0
    up, down = first, per_bank - end
    return (0, up) if up <= down else (1, down)


async def clear_pool(bench, table, bank):
    # Empties the table and takes the joined bank out again
    bench.set_pool(table, 0, len(bench.model.bankmap.order[table])
                   * bench.model.entries_per_bank(table))
    bench.move(bank, DEST_NONE, 0, name="take the bank out")
    await bench.drain()


@cocotb.test()
async def test_move_rank_clamp(dut):
    # A bank joins a managed A4 that holds entries: at a boundary that
    # touches the pool, clamped, or with the entries of the pool's bank on
    # the shorter side sliding across it.
    bench = await new_bench(dut, 34)
    bench.mode(cm.A4, 1)
    bench.move(0, cm.A4, 0)
    await bench.drain()
    e = bench.model.entries_per_bank(cm.A4)
    width = cm.WIDTH_LOG2[cm.A4]
    cases = [
        (0, e, 1, 1, 0),              # empty table: min(rank, n)
        (0, e // 2, 1, 0, 0),         # pool touches boundary 0 only
        (e // 2, e, 0, 1, 0),         # pool touches boundary 1 only
        (e, e, 0, 1, 0),              # full, pool at the end
        (0, 0, 1, 0, 0),              # full, pool at the start
        (e // 4, e // 2, 1, 0, e // 4),      # up slide
        (e // 2, 3 * e // 4, 0, 1, e // 4),  # down slide
        (e // 4, 3 * e // 4, 1, 0, e // 4),  # a tie slides up
        (1, e - 1, 1, 0, 1),
        (e - 1, e - 1, 0, 1, 1),      # full, pool inside the bank: one down slide
    ]
    for first, end, rank, want_rank, want_slides in cases:
        assert slide_case(e, first, end, rank) == (want_rank, want_slides)
        bench.set_pool(cm.A4, first, end)
        command = bench.move(1, cm.A4, rank, name=f"join pool [{first}, {end}) rank {rank}")
        await bench.drain()
        entry = bench.map.entries()[1]
        assert (command.cpl["status"], command.cpl["moves"]) == (cm.ST_OK, want_slides), command
        assert entry.assigned and entry.rank == want_rank, (command, entry)
        ops = [op for op, _ in command.move_ops]
        assert len(ops) == 3 * want_slides
        if want_slides:
            rows = [op["dst"] & ((1 << bench.layout.row_w) - 1) for op in ops[:want_slides]]
            if want_rank == 0:
                assert rows == [i << width for i in range(want_slides)], rows
            else:
                assert rows == [(e - 1 - i) << width for i in range(want_slides)], rows
            kinds = [op["op"] for op in ops[want_slides:]]
            assert kinds == [cm.SOP_MOVE, cm.SOP_INVALIDATE] * want_slides
            # Every slide waits for its MOVE's answer before the INVALIDATE.
            cycles = [cycle for _, cycle in command.move_ops[want_slides:]]
            assert all(b > a + 1 for a, b in zip(cycles, cycles[1:]))
        await clear_pool(bench, cm.A4, 1)

    # A rank change within one table that holds entries: the freed boundary
    # touches the pool, so nothing slides and nothing is renumbered.
    bench.set_pool(cm.A4, e // 2, e)
    bench.move(1, cm.A4, 1)
    await bench.drain()
    bench.set_pool(cm.A4, e // 2, 2 * e)
    pulses = len(bench.renumber_pulses)
    command = bench.move(1, cm.A4, 0, name="rank change in a table with entries")
    await bench.drain()
    assert command.cpl["moves"] == 0 and bench.map.entries()[1].rank == 1
    assert len(bench.renumber_pulses) == pulses
    await clear_pool(bench, cm.A4, 1)

    if bench.num_banks >= 4:
        # Three banks with the pool over the last two: ranks 1 to 3 touch it.
        bench.move(1, cm.A4, 1)
        bench.move(2, cm.A4, 2)
        await bench.drain()
        for rank, want in ((0, 1), (2, 2), (3, 3), (9, 3)):
            bench.set_pool(cm.A4, e, 3 * e)
            bench.move(3, cm.A4, rank, name=f"clamp rank {rank}")
            await bench.drain()
            assert bench.map.entries()[3].rank == want, (rank, bench.map.entries()[3])
            await clear_pool(bench, cm.A4, 3)


@cocotb.test()
async def test_slide_check_failure(dut):
    # An uncorrectable slide source fails the move before the switch: every
    # source is still checked, nothing is written and nothing renumbered.
    bench = await new_bench(dut, 44)
    bench.mode(cm.A6, 1)
    bench.move(0, cm.A6, 0)
    await bench.drain()
    e = bench.model.entries_per_bank(cm.A6)
    bench.set_pool(cm.A6, e // 4, e // 2)
    pulses = len(bench.renumber_pulses)
    failed = bench.send(cm.bank_move(bench.next_tag(), 1, cm.A6, 1), "failed check",
                        faults={"check_error": 2})
    await bench.drain()
    row = 2 << cm.WIDTH_LOG2[cm.A6]
    assert (failed.cpl["status"], failed.cpl["detail"], failed.cpl["moves"]) == (
        cm.ST_SHADOW_ERROR, row, 0), failed.cpl
    assert len(failed.move_ops) == e // 4 and not failed.move_taken
    assert not bench.map.entries()[1].assigned and len(bench.renumber_pulses) == pulses
    assert int(dut.cmd_csr_table_frozen.value) == 0
    again = bench.move(1, cm.A6, 1, name="the same move again")
    await bench.drain()
    assert (again.cpl["status"], again.cpl["moves"]) == (cm.ST_OK, e // 4)


@cocotb.test()
async def test_slide_failure_freezes(dut):
    # A slide MOVE that fails leaves the switch in place, stops the slides,
    # still renumbers, and freezes the joined table until reset.
    bench = await new_bench(dut, 45)
    for table in (cm.A4, cm.A6, cm.R4):
        bench.mode(table, 1)
    bench.move(0, cm.A4, 0)
    await bench.drain()
    e = bench.model.entries_per_bank(cm.A4)
    width = cm.WIDTH_LOG2[cm.A4]
    bench.set_pool(cm.A4, e // 2, 3 * e // 4)
    failed = bench.send(cm.bank_move(bench.next_tag(), 1, cm.A4, 0), "failed slide",
                        faults={"slide_error": 3})
    await bench.drain()
    src_row = (e - 4) << width
    assert (failed.cpl["status"], failed.cpl["detail"], failed.cpl["moves"]) == (
        cm.ST_SHADOW_ERROR, cm.DETAIL_FREEZES | src_row, 3), failed.cpl
    assert failed.cpl["commit_seq"] == failed.move_stamp and failed.squash_cleared
    assert bench.map.entries()[1].rank == 1 and bench.renumber_pulses[-1] == (0b0100, failed)
    assert int(dut.cmd_csr_table_frozen.value) == 0b0100

    # Refusals of the frozen table, after every MALFORMED check. The banks
    # are emptied first, so that reason 12 does not hide the refusal.
    bench.set_pool(cm.A4, 0, 2 * e)
    rng = bench.rng
    value, mask = cm.clean_ternary(cm.A4, rng)
    refused = [
        bench.insert(cm.A4, 1, 2, name="insert into a frozen table"),
        bench.delete(cm.A4, 2, name="delete from a frozen table"),
        bench.send(cm.rule_query(bench.next_tag(), cm.A4, 2, 1), "query of a frozen table"),
        bench.move(1, DEST_NONE, 0, name="leave a frozen table"),
        bench.move(2 % bench.num_banks, cm.A4, 0, name="join a frozen table"),
    ]
    format_first = [
        (bench.send(cm.acl_insert(bench.next_tag(), cm.A4, 64, 1, 0, value, mask), "class 64"), 7),
        (bench.write(cm.A4, 0, 0, name="SLOT_WRITE to the frozen table"), 10),
        (bench.send(cm.bank_move(bench.next_tag(), 0, 6, 0), "destination 6"), 9),
    ]
    others = [bench.insert(cm.A6, 1, 2, script=EngineScript(status=cm.ST_TABLE_FULL))]
    if bench.num_banks > 2:
        others.append(bench.move(2, cm.R4, 0, name="a move elsewhere"))
    await bench.drain()
    for command in refused:
        assert (command.cpl["status"], command.cpl["detail"]) == (
            cm.ST_SHADOW_ERROR, cm.DETAIL_FROZEN), command
        assert command.engine_req is None and not command.move_taken
    for command, reason in format_first:
        assert (command.cpl["status"], command.cpl["detail"]) == (cm.ST_MALFORMED, reason)
    assert others[0].cpl["status"] == cm.ST_TABLE_FULL
    assert all(c.cpl["status"] == cm.ST_OK for c in others[1:])
    assert bench.map.entries()[1].rank == 1
    assert int(dut.cmd_csr_table_frozen.value) == 0b0100

    # A reset clears the freeze.
    await bench.reset()
    await bench.wait_cycles(bench.init_cycles + 10)
    assert int(dut.cmd_csr_table_frozen.value) == 0
    bench.mode(cm.A4, 1)
    bench.move(0, cm.A4, 0)
    bench.insert(cm.A4, 1, 2, script=EngineScript(status=cm.ST_TABLE_FULL))
    await bench.drain()
    assert bench.sent[-1].cpl["status"] == cm.ST_TABLE_FULL

    # A failed down slide, from the first slide on
    bench.set_pool(cm.A4, 3 * e // 4 - 1, 3 * e // 4)
    failed = bench.send(cm.bank_move(bench.next_tag(), 1, cm.A4, 0), "failed first slide",
                        faults={"slide_error": 0})
    await bench.drain()
    assert (failed.cpl["status"], failed.cpl["detail"], failed.cpl["moves"]) == (
        cm.ST_SHADOW_ERROR, cm.DETAIL_FREEZES | (e - 1) << width, 0), failed.cpl
    assert len(failed.move_ops) == e // 4 + 1


@cocotb.test()
async def test_engine_squash(dut):
    # A chain MOVE that fails squashes the rest of the engine's command: it
    # completes with SHADOW_ERROR and the moves written before, whatever the
    # engine reports, and its table freezes.
    bench = await managed_bench(dut, 46)
    bench.mode(cm.R6, 1)
    if bench.num_banks > 2:
        bench.move(2, cm.R6, 0)
    await bench.drain()
    bench.set_used(cm.A4, True)
    bench.set_used(cm.A6, True)

    def chain(count, fail):
        ops = []
        for index in range(count):
            op = bench.random_op()
            op["op"] = cm.SOP_MOVE if index else cm.SOP_CHECK
            ops.append(op)
        ops.append(dict(bench.random_op(), op=cm.SOP_WRITE))
        return EngineScript(ops=ops, moves=count, squash_op=fail, pipelined=True)

    squashed = bench.insert(cm.A4, 5, 9, script=chain(6, 3), name="insert with a failed move")
    refused = bench.delete(cm.A4, 9, name="delete after the freeze")
    fine = bench.insert(cm.A6, 5, 9, script=EngineScript(ops=[bench.random_op()]))
    first = bench.delete(cm.A6, 1, script=chain(4, 1), name="delete whose first move fails")
    await bench.drain()
    assert (squashed.cpl["status"], squashed.cpl["moves"]) == (cm.ST_SHADOW_ERROR, 2)
    bank, row = bench.layout.slot_fields(squashed.script.ops[3]["src"])
    assert squashed.cpl["detail"] == cm.DETAIL_FREEZES | bank << 8 | row
    statuses = [resp["status"] for resp in squashed.engine_resps]
    assert statuses[3:] == [cm.SOP_SHADOW_ERR, cm.SOP_SKIPPED, cm.SOP_SKIPPED, cm.SOP_SKIPPED]
    assert [resp["moved"] for resp in squashed.engine_resps] == [0, 1, 1, 0, 0, 0, 0]
    assert (refused.cpl["status"], refused.cpl["detail"]) == (cm.ST_SHADOW_ERROR,
                                                              cm.DETAIL_FROZEN)
    assert fine.cpl["status"] == cm.ST_OK
    assert (first.cpl["status"], first.cpl["moves"]) == (cm.ST_SHADOW_ERROR, 0)
    assert int(dut.cmd_csr_table_frozen.value) == 0b1100

    # The route engine's tables freeze the same way.
    if bench.num_banks > 2:
        route = bench.route(cm.OP_ROUTE_INSERT, cm.R6, 64, 3, 0x2001 << 112, 5,
                            script=chain(3, 2))
        after = bench.route_query(cm.R6, 64, 3, 0x2001 << 112, 0, name="query after the freeze")
        await bench.drain()
        assert (route.cpl["status"], route.cpl["moves"]) == (cm.ST_SHADOW_ERROR, 1)
        assert after.cpl["detail"] == cm.DETAIL_FROZEN
        assert int(dut.cmd_csr_table_frozen.value) == 0b1110


def failing_chain(bench, count, fail):
    # A CHECK, count - 1 chain MOVEs and a WRITE, with MOVE fail squashed
    ops = []
    for index in range(count):
        op = bench.random_op()
        op["op"] = cm.SOP_MOVE if index else cm.SOP_CHECK
        ops.append(op)
    ops.append(dict(bench.random_op(), op=cm.SOP_WRITE))
    return EngineScript(ops=ops, moves=count, squash_op=fail, pipelined=True)


@cocotb.test()
async def test_frozen_table_raw(dut):
    # TABLE_MODE raw leaves a freeze: the engine forgets the table through a
    # drop request, and the table keeps its banks and rows as a raw table.
    # Every other TABLE_MODE of a table that owns banks stays reason 13.
    bench = await managed_bench(dut, 47)
    bench.renumber_busy = (12, 12)
    e = bench.model.entries_per_bank(cm.A4)
    width = cm.ROWS_PER_ENTRY[cm.A4]
    not_frozen = [bench.mode(cm.A4, 0, name="TABLE_MODE raw of a managed A4 with banks"),
                  bench.mode(cm.A6, 0, name="TABLE_MODE raw of a managed A6 with banks")]
    await bench.drain()
    assert [c.cpl["detail"] for c in not_frozen] == [13, 13]
    assert not bench.drop_pulses

    # Freeze both ACL tables, A4 with entries in its first rows
    bench.set_pool(cm.A4, e // 4, e)
    bench.set_used(cm.A6, True)
    bench.insert(cm.A4, 5, 9, script=failing_chain(bench, 4, 2), name="freeze A4")
    bench.delete(cm.A6, 3, script=failing_chain(bench, 3, 1), name="freeze A6")
    await bench.drain()
    assert int(dut.cmd_csr_table_frozen.value) == 0b1100

    # Refusals before the way out
    tag = bench.next_tag
    refused = [
        (bench.insert(cm.A4, 1, 2, name="insert into the frozen A4"),
         cm.ST_SHADOW_ERROR, cm.DETAIL_FROZEN),
        (bench.send(cm.rule_query(tag(), cm.A4, 2, 1), "query of the frozen A4"),
         cm.ST_SHADOW_ERROR, cm.DETAIL_FROZEN),
        (bench.move(1, DEST_NONE, 0, name="leave the frozen A6"),
         cm.ST_SHADOW_ERROR, cm.DETAIL_FROZEN),
        (bench.mode(cm.A4, 1, name="TABLE_MODE managed of the frozen A4"), cm.ST_MALFORMED, 13),
        (bench.send(cm.table_mode(tag(), cm.A4, 0) + [0], "TABLE_MODE raw, two beats"),
         cm.ST_MALFORMED, 2),
    ]
    await bench.drain()
    for command, status, detail in refused:
        assert (command.cpl["status"], command.cpl["detail"]) == (status, detail), command
    assert not bench.drop_pulses and int(dut.cmd_csr_table_frozen.value) == 0b1100

    # The way out for A4 alone: one drop request to the ACL engine, and the
    # completion once its busy flag has fallen
    raw = bench.mode(cm.A4, 0, name="TABLE_MODE raw of the frozen A4")
    still = bench.insert(cm.A6, 1, 2, name="insert into the frozen A6")
    await bench.drain()
    assert (raw.cpl["status"], raw.cpl["detail"], raw.cpl["moves"]) == (cm.ST_OK, 0, 0)
    assert bench.drop_pulses == [("plo", cm.A4, raw)]
    assert raw.cpl_cycle > raw.drop_busy_end + 1 and raw.drop_busy_end == raw.drop_cycle + 12
    assert raw.accept_seq <= raw.cpl["commit_seq"] <= bench.search_seq
    assert (still.cpl["status"], still.cpl["detail"]) == (cm.ST_SHADOW_ERROR, cm.DETAIL_FROZEN)
    assert int(dut.cmd_csr_table_frozen.value) == 0b1000
    assert int(dut.cmd_csr_table_managed.value) == 0b1000
    assert bench.pool[cm.A4] == (0, 0) and not bench.table_used[cm.A4]
    entry = bench.map.entries()[0]
    assert entry.assigned and entry.table == cm.A4, "the raw A4 lost its bank"

    # A raw table with rows: slot commands work, its mode is held by its
    # banks, and once emptied and moved away it can be managed again.
    rows = sorted(bench.valid_rows[0])
    assert rows == list(range((e // 4) * width)), rows
    after = [bench.mode(cm.A4, 0, name="TABLE_MODE raw again"),
             bench.query(cm.A4, 0, 0, 1, name="raw query of the former frozen A4"),
             bench.write(cm.A4, 0, rows[-1] + 1, name="SLOT_WRITE to the raw A4")]
    for row in range(0, rows[-1] + 2, width):
        bench.write(cm.A4, 0, row, valid=0, name=f"invalidate row {row}")
    await bench.drain()
    assert [c.cpl["detail"] for c in after] == [13, 0, 0]
    assert all(c.cpl["status"] == cm.ST_OK for c in bench.sent[-(e // 4) - 1:])
    assert not bench.valid_rows[0]
    pulses = len(bench.renumber_pulses)
    again = [bench.move(0, DEST_NONE, 0, name="move the emptied bank away"),
             bench.mode(cm.A4, 1, name="TABLE_MODE managed without banks"),
             bench.move(0, cm.A4, 0, name="join the managed A4 again"),
             bench.insert(cm.A4, 3, 7, script=EngineScript(ops=[bench.random_op()],
                                                           used_after={cm.A4: True}))]
    await bench.drain()
    assert [c.cpl["status"] for c in again] == [cm.ST_OK] * 4
    assert bench.renumber_pulses[pulses:] == [(0b0100, again[2])]
    assert again[2].expect.plan.renumber == {"plo": (0b01, 0b01)}
    assert bench.pool[cm.A4] == (0, e), bench.pool
    assert int(dut.cmd_csr_table_managed.value) == 0b1100
    assert len(bench.drop_pulses) == 1

    # A6 leaves its freeze the same way, through the other drop bit.
    raw_a6 = bench.mode(cm.A6, 0, name="TABLE_MODE raw of the frozen A6")
    await bench.drain()
    assert raw_a6.cpl["status"] == cm.ST_OK
    assert bench.drop_pulses[1:] == [("plo", cm.A6, raw_a6)]
    assert int(dut.cmd_csr_table_frozen.value) == 0
    assert int(dut.cmd_csr_table_managed.value) == 0b0100

    # The route engine's tables, behind a route command with long
    # bookkeeping so the drop waits for the engine's idle flag
    if bench.num_banks > 2:
        bench.mode(cm.R6, 1)
        bench.mode(cm.R4, 1)
        bench.move(2, cm.R6, 0)
        await bench.drain()
        bench.set_used(cm.R6, True)
        frozen = bench.route(cm.OP_ROUTE_INSERT, cm.R6, 64, 3, 0x2001 << 112, 5,
                             script=failing_chain(bench, 3, 2))
        busy = bench.route(cm.OP_ROUTE_DELETE, cm.R4, 8, 0, 0x0A000000,
                           script=EngineScript(status=cm.ST_KEY_MISSING, bookkeeping=(40, 40)))
        raw_r6 = bench.mode(cm.R6, 0, name="TABLE_MODE raw of the frozen R6")
        query = bench.query(cm.R6, 2, 0, 0, name="raw query of the former frozen R6")
        await bench.drain()
        assert frozen.cpl["detail"] & cm.DETAIL_FREEZES
        assert raw_r6.cpl["status"] == cm.ST_OK and query.cpl["status"] == cm.ST_OK
        assert bench.drop_pulses[2:] == [("cao", cm.R6, raw_r6)]
        assert raw_r6.drop_cycle > busy.idle_cycle
        assert int(dut.cmd_csr_table_frozen.value) == 0
        assert int(dut.cmd_csr_table_managed.value) == 0b0101


@cocotb.test()
async def test_frozen_before_state_checks(dut):
    # A frozen ACL table refuses a command that would also fail a state
    # check, while a format fault still gives its MALFORMED reason.
    bench = await new_bench(dut, 48)
    nb = bench.num_banks
    tag = bench.next_tag
    bench.mode(cm.A4, 1)
    bench.move(0, cm.A4, 0)
    bench.move(1, cm.R4, 0)
    bench.write(cm.R4, 1, 0, name="a valid row in the raw R4")
    live = bench.insert(cm.A4, 3, 7, script=EngineScript(ops=[bench.random_op()],
                                                         used_after={cm.A4: True}),
                        name="rule 7 of class 3")
    await bench.drain()
    assert live.cpl["status"] == cm.ST_OK
    e = bench.model.entries_per_bank(cm.A4)
    bench.set_pool(cm.A4, e // 4, e)
    bench.insert(cm.A4, 5, 9, script=failing_chain(bench, 4, 2), name="freeze A4")
    await bench.drain()
    assert int(dut.cmd_csr_table_frozen.value) == 0b0100
    assert bench.valid_rows[0] and bench.valid_rows[1]

    # Both banks hold valid rows, so either move would fail reason 12.
    out_beats = cm.bank_move(0, 0, DEST_NONE, 0)
    in_beats = cm.bank_move(0, 1, cm.A4, 0)
    assert 12 in bench.model.state_reasons(out_beats)
    assert 12 in bench.model.state_reasons(in_beats)
    value, mask = cm.clean_ternary(cm.A4, bench.rng)
    refused = [
        bench.insert(cm.A4, 5, 7, name="rule 7 again with class 5"),
        bench.move(0, DEST_NONE, 0, name="a bank with valid rows out of the frozen A4"),
        bench.move(1, cm.A4, 1, name="a bank with valid rows into the frozen A4"),
    ]
    checked = [
        (bench.send(cm.acl_insert(tag(), cm.A4, 64, 7, 0, value, mask), "class 64"), 7),
        (bench.send(cm.acl_insert(tag(), cm.A4, 5, 7, 0, value, mask)[:-1], "one beat short"), 2),
        (bench.send(cm.route_command(cm.OP_ROUTE_DELETE, tag(), cm.A4, 8, 0, 0), "ROUTE on A4"), 3),
        (bench.send(cm.bank_move(tag(), 0, 6, 0), "destination 6 from the frozen A4"), 9),
        (bench.write(cm.A4, 0, 0, name="SLOT_WRITE to the frozen A4"), 10),
        (bench.mode(cm.A4, 1, name="TABLE_MODE managed of the frozen A4"), 13),
        (bench.move(1, DEST_NONE, 0, name="a bank with valid rows out of the raw R4"), 12),
    ]
    if nb < 16:
        checked.append((bench.send(cm.bank_move(tag(), nb, cm.A4, 0), "bank outside the array"),
                        8))
    await bench.drain()
    for command in refused:
        assert (command.cpl["status"], command.cpl["detail"]) == (
            cm.ST_SHADOW_ERROR, cm.DETAIL_FROZEN), command
        assert command.engine_req is None and not command.move_taken, command
    for command, reason in checked:
        assert (command.cpl["status"], command.cpl["detail"]) == (cm.ST_MALFORMED, reason), (
            command, command.cpl)
    assert bench.map.entries()[0].table == cm.A4 and bench.map.entries()[1].table == cm.R4
    assert int(dut.cmd_csr_table_frozen.value) == 0b0100


@cocotb.test()
async def test_frozen_route_query(dut):
    # HIT_QUERY of a frozen managed route table is refused ahead of its
    # prefix checks, which are state checks there. The same prefixes in
    # ROUTE_* are format faults and stay MALFORMED.
    bench = await route_bench(dut, 49)
    tag = bench.next_tag
    bench.set_used(cm.R4, True)
    bench.route(cm.OP_ROUTE_INSERT, cm.R4, 24, 1, 0x0A000100, 5,
                script=failing_chain(bench, 3, 2), name="freeze R4")
    await bench.drain()
    assert int(dut.cmd_csr_table_frozen.value) == 0b0001

    long_query = cm.route_query(0, cm.R4, 33, 1, 0, 0)
    bits_query = cm.route_query(0, cm.R4, 24, 1, 0x0A0001FF, 1)
    assert bench.model.state_reasons(long_query) == {4}
    assert bench.model.state_reasons(bits_query) == {5}
    refused = [
        bench.route_query(cm.R4, 33, 1, 0, 0, name="query of /33 in the frozen R4"),
        bench.route_query(cm.R4, 24, 1, 0x0A0001FF, 1, name="query past /24 in the frozen R4"),
        bench.route_query(cm.R4, 200, 0, 0xFFFFFFFF, 0, name="query of /200 in the frozen R4"),
        bench.route(cm.OP_ROUTE_DELETE, cm.R4, 24, 1, 0x0A000100, name="delete from the frozen R4"),
    ]
    checked = [
        (bench.route(cm.OP_ROUTE_INSERT, cm.R4, 33, 0, 0, name="insert of /33"), 4),
        (bench.route(cm.OP_ROUTE_DELETE, cm.R4, 24, 0, 0x0A0000FF, name="delete past /24"), 5),
        (bench.send(cm.route_query(tag(), cm.R4, 24, 1, 0, 0)[:1], "query one beat short"), 2),
        (bench.send(cm.acl_delete(tag(), cm.R4, 1), "ACL_DELETE on R4"), 3),
        (bench.route_query(cm.R6, 129, 0, 0, 0, name="query of /129 in R6"), 4),
        (bench.route_query(cm.R6, 8, 0, 1, 0, name="query past /8 in R6"), 5),
    ]
    await bench.drain()
    for command in refused:
        assert (command.cpl["status"], command.cpl["detail"]) == (
            cm.ST_SHADOW_ERROR, cm.DETAIL_FROZEN), command
        assert command.engine_req is None, command
    for command, reason in checked:
        assert (command.cpl["status"], command.cpl["detail"]) == (cm.ST_MALFORMED, reason), (
            command, command.cpl)
    assert int(dut.cmd_csr_table_frozen.value) == 0b0001


@cocotb.test()
async def test_engine_stamps(dut):
    bench = await managed_bench(dut, 36)
    bench.set_used(cm.A4, True)
    ops = [bench.random_op() for _ in range(6)]
    cases = [
        ("insert stamped by its last write", bench.insert, (cm.A4, 3, 10),
         EngineScript(ops=ops[:3], moves=2, used_after={cm.A4: True})),
        ("delete stamped by its first write", bench.delete, (cm.A4, 10),
         EngineScript(ops=ops[:4], moves=3, commit_op=0, done_delay=(20, 30))),
        ("insert TABLE_FULL unstamped", bench.insert, (cm.A6, 3, 11),
         EngineScript(status=cm.ST_TABLE_FULL, done_delay=(30, 40))),
        ("delete KEY_MISSING unstamped", bench.delete, (cm.A6, 12),
         EngineScript(status=cm.ST_KEY_MISSING, unstamped_seq=0, done_delay=(30, 40))),
        ("insert SHADOW_ERROR after checks", bench.insert, (cm.A4, 5, 13),
         EngineScript(ops=ops[:2], status=cm.ST_SHADOW_ERROR, detail=0x0106, stamped=False,
                      pipelined=False, done_delay=(10, 20))),
        ("query stamped", bench.send, (cm.rule_query(bench.next_tag(), cm.A4, 10, 1), "query"),
         EngineScript(ops=ops[5:6], hit_op=0)),
    ]
    commands = []
    for name, method, args, script in cases:
        commands.append(method(*args, script=script))
        commands[-1].name = name
    await bench.drain()
    for command in commands:
        cpl, script = command.cpl, command.script
        if script.stamped:
            stamp = command.engine_resps[script.commit_op]["stamp"]
            assert cpl["commit_seq"] == stamp, command
        else:
            assert cpl["commit_seq"] == command.done_seq != script.unstamped_seq, command
            assert command.done_seq > command.accept_seq, command
    assert commands[1].cpl["commit_seq"] < commands[1].engine_resps[-1]["stamp"]


@cocotb.test()
async def test_engine_results(dut):
    bench = await managed_bench(dut, 37)
    bench.set_used(cm.A4, True)
    bench.set_used(cm.A6, True)
    op = bench.random_op
    results = [
        (bench.insert, (cm.A4, 0, 1), dict(ops=[op()], moves=0)),
        (bench.insert, (cm.A6, 63, 2), dict(ops=[op() for _ in range(4)], moves=31)),
        (bench.delete, (cm.A4, 1), dict(ops=[op(), op()], moves=32, hit=1)),
        (bench.insert, (cm.A4, 7, 3), dict(status=cm.ST_TABLE_FULL, hit=1, detail=0)),
        (bench.delete, (cm.A6, 9), dict(status=cm.ST_KEY_MISSING)),
        (bench.insert, (cm.A6, 7, 2), dict(status=cm.ST_MALFORMED, detail=14)),
        (bench.insert, (cm.A4, 7, 4), dict(ops=[op(), op()], status=cm.ST_SHADOW_ERROR,
                                           detail=0x0F3C, stamped=False)),
        (bench.insert, (cm.A6, 1, 5), dict(ops=[op()], moves=0xFFFF, detail=0xFFFFFFFF)),
    ]
    commands = [method(*args, script=EngineScript(**fields)) for method, args, fields in results]
    query = bench.send(cm.rule_query(bench.next_tag(), cm.A6, 5, 0), "query",
                       script=EngineScript(ops=[op()], hit=1, moves=4))
    await bench.drain()
    for command in commands + [query]:
        script = command.script
        hit = script.hit if command is query else 0
        want = (script.status, script.detail, script.moves, hit)
        seen = tuple(command.cpl[name] for name in ("status", "detail", "moves", "hit"))
        assert seen == want, (command, seen, want)
    # One update for each OK insert or delete, and one error for each other status
    assert bench.update_pulses == Counter({cm.A4: 2, cm.A6: 2}), bench.update_pulses
    assert bench.error_pulses == 4


@cocotb.test()
async def test_engine_writer_path(dut):
    # Long operation lists through a slow writer, with and without pipelining
    bench = await managed_bench(dut, 38)
    bench.op_ready_rate = 0.3
    bench.resp_delay = (1, 12)
    bench.engine_issue_rate = 0.5
    bench.sink.set_pause_generator(random_pause(bench.rng, 0.4))
    raw_bank = 1
    commands = []
    for index in range(24):
        ops = [bench.random_op() for _ in range(bench.rng.randrange(1, 40))]
        script = EngineScript(ops=ops, moves=len(ops), pipelined=index % 2 == 0,
                              used_after={cm.A4: True})
        commands.append(bench.insert(cm.A4, index % 64, index, script=script))
        if index == 11:
            bench.move(raw_bank, cm.R4, 0)
            bench.write(cm.R4, raw_bank, 3, name="SLOT_WRITE between engine commands")
            bench.query(cm.R4, raw_bank, 3, 1)
            bench.write(cm.R4, raw_bank, 3, valid=0)
    await bench.drain(limit=60_000)
    bench.sink.clear_pause_generator()
    for command in commands:
        packed = [bench.layout.pack_op(op) for op in command.script.ops]
        assert command.engine_ops == packed, f"{command}: operations differ at the writer"
        assert len(command.engine_resps) == len(packed)
    # The next command waits for the engine's result.
    for first, second in zip(commands, commands[1:]):
        assert second.accept_cycle > first.done_cycle, second


@cocotb.test()
async def test_reset_mid_engine(dut):
    bench = await managed_bench(dut, 39)
    ops = [bench.random_op() for _ in range(8)]
    bench.resp_delay = (10, 10)
    command = bench.insert(cm.A4, 2, 7, script=EngineScript(ops=ops, pipelined=False))
    for _ in range(3000):
        await RisingEdge(dut.clk)
        if command.engine_resps:
            break
    assert bench.engine is command, "engine not working"
    bench.sent = bench.sent[:bench.popped]
    await bench.reset()
    await bench.wait_cycles(3)
    assert not int(dut.m_axis_cpl_tvalid.value), "completion after reset"
    assert not int(dut.cmd_csr_busy.value)
    assert int(dut.cmd_csr_table_managed.value) == 0, "modes survive reset"
    assert not int(dut.cmd_plo_req_valid.value) and not int(dut.cmd_cao_req_valid.value)
    bench.resp_delay = (1, 3)
    again = bench.insert(cm.A4, 2, 7, name="ACL_INSERT on the raw table after reset")
    bench.mode(cm.A4, 1)
    bench.move(0, cm.A4, 0)
    done = bench.insert(cm.A4, 2, 7, script=EngineScript(ops=ops[:2]))
    await bench.drain()
    assert again.cpl["detail"] == 10
    assert done.cpl["status"] == cm.ST_OK


# ROUTE ENGINE TESTS
async def route_bench(dut, seed):
    # R4 and R6 managed, with bank 0 in R4 and bank 1 in R6
    bench = await new_bench(dut, seed)
    bench.mode(cm.R4, 1)
    bench.mode(cm.R6, 1)
    bench.move(0, cm.R4, 0)
    bench.move(1, cm.R6, 0)
    await bench.drain()
    assert int(dut.cmd_csr_table_managed.value) == 0b0011
    return bench


@cocotb.test()
async def test_route_request_fields(dut):
    # Walks a one through every address and VRF bit with the prefix ending
    # on it, so each bit of the route key and of x and y is checked on its
    # own, then random prefixes with reserved bits set.
    bench = await route_bench(dut, 40)
    rng = bench.rng
    quick = dict(done_delay=(1, 1), bookkeeping=(0, 1))
    for table in cm.ROUTE_TABLES:
        width = cm.address_bits(table)
        cases = [(0, 0xFFF, 0)]
        cases += [(bit + 1, 1 << (bit % 12), 1 << (width - 1 - bit)) for bit in range(width)]
        cases += [(width, 0, 0)]
        cases += [bench.random_route(table) for _ in range(24)]
        for index, (length, vrf, address) in enumerate(cases):
            hop = 1 << (index % cm.NEXT_HOP_W)
            beats = cm.route_command(cm.OP_ROUTE_INSERT, bench.next_tag(), table, length, vrf,
                                     address, hop)
            if index % 3 == 0:
                beats = with_reserved(beats, rng)
            bench.send(beats, f"ROUTE_INSERT {cm.TABLE_NAMES[table]} /{length}",
                       script=EngineScript(status=cm.ST_TABLE_FULL, **quick))
            beats = cm.route_command(cm.OP_ROUTE_DELETE, bench.next_tag(), table, length, vrf,
                                     address)
            bench.send(with_reserved(beats, rng), f"ROUTE_DELETE /{length}",
                       script=EngineScript(status=cm.ST_KEY_MISSING, **quick))
            beats = cm.route_query(bench.next_tag(), table, length, vrf, address, index % 2)
            bench.send(with_reserved(beats, rng, managed_query=True), f"route query /{length}",
                       script=EngineScript(status=cm.ST_KEY_MISSING, **quick))
            if index % 16 == 15:
                await bench.drain()
        await bench.drain()
    requests = [c for c in bench.sent if c.expect.kind == "engine"]
    assert len(requests) == 3 * (1 + 32 + 1 + 24 + 1 + 128 + 1 + 24)
    assert all(c.engine_req is not None for c in requests)
    for table in cm.ROUTE_TABLES:
        seen_key = seen_x = seen_y = 0
        for c in requests:
            if c.engine_req["table_id"] == table:
                seen_key |= c.engine_req["route_key"]
                seen_x |= c.engine_req["x"]
                seen_y |= c.engine_req["y"]
        width = cm.address_bits(table)
        key_bits = ((1 << (cm.VRF_W + width)) - 1) << (cm.V6_ADDR_W - width)
        assert seen_key == key_bits, cm.TABLE_NAMES[table]
        # x and y cover exactly the VRF and address bits of the key layout.
        care = key_bits << (cm.ROUTE_KEY_W - cm.ROUTE_TRIE_W)
        care >>= cm.ROUTE_KEY_W - cm.ROW_W * cm.ROWS_PER_ENTRY[table]
        rows = [cm.bits(care, cm.ROW_W * (cm.ROWS_PER_ENTRY[table] - 1 - i), cm.ROW_W)
                for i in range(cm.ROWS_PER_ENTRY[table])]
        packed = sum(row << (cm.ROW_W * i) for i, row in enumerate(rows))
        assert seen_x == packed and seen_y == packed, cm.TABLE_NAMES[table]


@cocotb.test()
async def test_route_counter_ids(dut):
    # A one walks through the counter id of ROUTE_INSERT (beat 0 [107:96]),
    # with reserved bits set around it.
    bench = await route_bench(dut, 43)
    rng = bench.rng
    quick = dict(done_delay=(1, 1), bookkeeping=(0, 1))
    ids = [1 << bit for bit in range(cm.CNT_ID_W)] + [0, (1 << cm.CNT_ID_W) - 1]
    routes = []
    for index, counter_id in enumerate(ids):
        table = cm.ROUTE_TABLES[index % 2]
        length, vrf, address = bench.random_route(table)
        hop = rng.getrandbits(cm.NEXT_HOP_W)
        beats = cm.route_command(cm.OP_ROUTE_INSERT, bench.next_tag(), table, length, vrf,
                                 address, hop, counter_id)
        command = bench.send(with_reserved(beats, rng), f"ROUTE_INSERT id {counter_id:#x}",
                             script=EngineScript(status=cm.ST_TABLE_FULL, **quick))
        routes.append((command, counter_id << cm.AD_DATA_W | hop))
    await bench.drain()
    for command, ad in routes:
        assert command.engine_req["ad"] == ad, f"{command}: ad {command.engine_req['ad']:#x}"


@cocotb.test()
async def test_write_and_rule_counter_ids(dut):
    # SLOT_WRITE takes beat 0 [107:96] as the counter id. ACL_INSERT takes
    # its rule id and ignores [107:96].
    bench = await new_bench(dut, 44)
    rng = bench.rng
    quick = dict(done_delay=(1, 1), bookkeeping=(0, 1))
    ids = [1 << bit for bit in range(cm.CNT_ID_W)] + [0, (1 << cm.CNT_ID_W) - 1]
    bench.mode(cm.A4, 1)
    bench.move(0, cm.R4, 0)
    bench.move(1, cm.A4, 0)
    await bench.drain()
    writes = []
    inserts = []
    for counter_id in ids:
        data = rng.getrandbits(cm.AD_DATA_W)
        writes.append((bench.write(cm.R4, 0, rng.randrange(bench.bank_rows), ad=data,
                                   counter_id=counter_id), counter_id << cm.AD_DATA_W | data))
        action = rng.getrandbits(cm.AD_DATA_W)
        value, mask = cm.clean_ternary(cm.A4, rng)
        beats = cm.acl_insert(bench.next_tag(), cm.A4, rng.randrange(cm.NUM_CLASSES), counter_id,
                              action, value, mask, reserved_id=counter_id ^ 0xFFF)
        command = bench.send(beats, f"ACL_INSERT rule {counter_id:#x}",
                             script=EngineScript(status=cm.ST_TABLE_FULL, **quick))
        inserts.append((command, counter_id << cm.AD_DATA_W | action))
    await bench.drain()
    for command, ad in writes:
        assert command.op["ad"] == ad, f"{command}: ad {command.op['ad']:#x}"
    for command, ad in inserts:
        assert command.engine_req["ad"] == ad, f"{command}: ad {command.engine_req['ad']:#x}"


@cocotb.test()
async def test_route_dispatch(dut):
    # Route and ACL commands with long operation lists through a slow
    # writer. Each operation reaches the writer unchanged from the engine of
    # the command, and each response goes back to that engine only.
    bench = await route_bench(dut, 41)
    bench.mode(cm.A4, 1)
    bench.op_ready_rate = 0.4
    bench.resp_delay = (1, 10)
    bench.engine_issue_rate = 0.5
    bench.sink.set_pause_generator(random_pause(bench.rng, 0.3))
    rng = bench.rng
    commands = []
    for index in range(40):
        ops = [bench.random_op() for _ in range(rng.randrange(1, 24))]
        script = EngineScript(ops=ops, moves=len(ops), pipelined=index % 3 != 0,
                              bookkeeping=(0, 30))
        pick = index % 5
        if pick == 4:
            script.used_after = {cm.A4: True}
            commands.append(bench.insert(cm.A4, index % 64, index, script=script))
            continue
        table = cm.ROUTE_TABLES[index % 2]
        length, vrf, address = bench.random_route(table)
        if pick == 0:
            script.used_after = {table: True}
            commands.append(bench.route(cm.OP_ROUTE_INSERT, table, length, vrf, address,
                                        rng.getrandbits(20), script=script))
        elif pick == 1:
            commands.append(bench.route(cm.OP_ROUTE_DELETE, table, length, vrf, address,
                                        script=script))
        elif pick == 2:
            script.moves = 0
            script.hit_op = len(ops) - 1
            commands.append(bench.route_query(table, length, vrf, address, rng.getrandbits(1),
                                              script=script))
        else:
            bench.write(cm.A6, 0, 0, name="SLOT_WRITE to a raw table without banks")
            commands.append(bench.route(cm.OP_ROUTE_INSERT, table, length, vrf, address,
                                        rng.getrandbits(20), script=script))
    await bench.drain(limit=80_000)
    bench.sink.clear_pause_generator()
    for command in commands:
        packed = [bench.layout.pack_op(op) for op in command.script.ops]
        assert command.engine_ops == packed, f"{command}: operations differ at the writer"
        assert len(command.engine_resps) == len(packed)
        assert command.cpl["moves"] == command.script.moves
    route = [c for c in commands if c.expect.engine["table_id"] in cm.ROUTE_TABLES]
    assert len(route) == 32
    queries = [c for c in route if c.expect.opcode == cm.OP_HIT_QUERY]
    assert all(c.cpl["hit"] == c.engine_resps[-1]["hit"] for c in queries)
    # The next command waits for the route engine's bookkeeping.
    for first, second in zip(bench.sent, bench.sent[1:]):
        if first.idle_cycle is not None:
            assert second.first_beat_cycle > first.idle_cycle, second


@cocotb.test()
async def test_route_bookkeeping(dut):
    # A long trie update after the result: the completion leaves at once,
    # the next command waits for the engine's idle flag, whatever it is.
    bench = await route_bench(dut, 42)
    long = dict(bookkeeping=(80, 80), used_after={cm.R4: True})
    first = bench.route(cm.OP_ROUTE_INSERT, cm.R4, 24, 7, 0x0A0B0C00, 0x12345,
                        script=EngineScript(ops=[bench.random_op()], **long))
    mode = bench.mode(cm.A6, 1, name="TABLE_MODE after a route insert")
    second = bench.route(cm.OP_ROUTE_DELETE, cm.R4, 24, 7, 0x0A0B0C00,
                         script=EngineScript(ops=[bench.random_op()], **long))
    query = bench.route_query(cm.R4, 24, 7, 0x0A0B0C00, 1,
                              script=EngineScript(status=cm.ST_KEY_MISSING, bookkeeping=(0, 0)))
    last = bench.mode(cm.A6, 0)
    await bench.drain()
    assert first.cpl_cycle < first.idle_cycle, "completion held for the bookkeeping"
    assert mode.first_beat_cycle > first.idle_cycle
    assert mode.accept_cycle <= first.idle_cycle + 4, "command held after the engine went idle"
    assert query.first_beat_cycle > second.idle_cycle
    assert last.first_beat_cycle > query.idle_cycle
    assert [c.cpl["status"] for c in (first, mode, second, query, last)] == [
        cm.ST_OK, cm.ST_OK, cm.ST_OK, cm.ST_KEY_MISSING, cm.ST_OK]


@cocotb.test()
async def test_route_modes(dut):
    # Route commands need a managed route table; the query form follows the
    # mode, so a raw route table keeps the slot checks.
    bench = await new_bench(dut, 43)
    bench.move(0, cm.R4, 0)
    bench.write(cm.R4, 0, 2)
    raw = [bench.route(cm.OP_ROUTE_INSERT, cm.R4, 8, 1, 0x0A000000),
           bench.route(cm.OP_ROUTE_DELETE, cm.R6, 8, 1, 0x0A << 120),
           bench.query(cm.R4, 0, 2, 1, name="raw R4 query"),
           bench.send(cm.route_query(bench.next_tag(), cm.R4, 8, 0, 0x0A000000, 0),
                      "route form on raw R4 reads bank 8"),
           bench.send(cm.route_query(bench.next_tag(), cm.R4, 0, 1, 0, 0),
                      "route form on raw R4 reads bank 0 row 1")]
    await bench.drain()
    slot_reason = 8 if bench.num_banks <= 8 else 11
    assert [c.cpl["detail"] for c in raw] == [10, 10, 0, slot_reason, 0]
    bench.write(cm.R4, 0, 2, valid=0)
    bench.move(0, DEST_NONE, 0)
    bench.mode(cm.R4, 1)
    bench.move(0, cm.R4, 0)
    await bench.drain()
    managed = [bench.write(cm.R4, 0, 2, name="SLOT_WRITE to a managed route table"),
               bench.route(cm.OP_ROUTE_INSERT, cm.R4, 32, 0xFFF, 0xFFFFFFFF, 0xFFFFF,
                           script=EngineScript(ops=[bench.random_op()],
                                               used_after={cm.R4: True}),
                           counter_id=0xFFF),
               bench.route_query(cm.R4, 32, 0xFFF, 0xFFFFFFFF, 1,
                                 script=EngineScript(ops=[bench.random_op()], hit_op=0)),
               bench.route_query(cm.R4, 33, 0, 0, 1, name="route query /33"),
               bench.route_query(cm.R4, 31, 0, 1, 1, name="route query bit past /31"),
               bench.send(cm.route_query(bench.next_tag(), cm.R4, 31, 0, 1, 1)[:1],
                          "route query, one beat"),
               bench.move(0, DEST_NONE, 0, name="leave a table that holds a route")]
    await bench.drain()
    assert [c.cpl["detail"] for c in managed] == [10, 0, 0, 4, 5, 2, 0]
    assert managed[2].cpl["hit"] == managed[2].engine_resps[0]["hit"]
    assert managed[1].engine_req["ad"] == 0xFFF << cm.AD_DATA_W | 0xFFFFF


# RANDOM TEST
def random_route_command(bench, tag):
    # Commands of the managed R6 table, mostly well formed
    rng = bench.rng
    length, vrf, address = bench.random_route(cm.R6)
    if rng.random() < 0.1:
        length = rng.randrange(256)
    if rng.random() < 0.1:
        address = rng.getrandbits(128)
    pick = rng.random()
    if pick < 0.45:
        beats = cm.route_command(cm.OP_ROUTE_INSERT, tag, cm.R6, length, vrf, address,
                                 rng.getrandbits(20))
        return with_reserved(beats, rng), "ROUTE_INSERT R6"
    if pick < 0.75:
        beats = cm.route_command(cm.OP_ROUTE_DELETE, tag, cm.R6, length, vrf, address)
        return with_reserved(beats, rng), "ROUTE_DELETE R6"
    beats = cm.route_query(tag, cm.R6, length, vrf, address, rng.randrange(2))
    return with_reserved(beats, rng, managed_query=True), "HIT_QUERY by route"


def random_acl_command(bench, tag):
    rng = bench.rng
    if rng.random() < 0.4:
        return random_route_command(bench, tag)
    table = rng.choice(cm.ACL_TABLES)
    rule_id = rng.randrange(8) if rng.random() < 0.8 else rng.getrandbits(12)
    pick = rng.random()
    if pick < 0.5:
        value, mask = cm.clean_ternary(table, rng, rng.choice([0.2, 0.6, 0.95]))
        beats = cm.acl_insert(tag, table, rng.randrange(64), rule_id, rng.getrandbits(24),
                              value, mask)
        return with_reserved(beats, rng), "ACL_INSERT"
    if pick < 0.8:
        return with_reserved(cm.acl_delete(tag, table, rule_id), rng), "ACL_DELETE"
    beats = cm.rule_query(tag, table, rule_id, rng.randrange(2), rng.getrandbits(128))
    return with_reserved(beats, rng, managed_query=True), "HIT_QUERY by rule"


def random_command(bench, acl_rate=0.0):
    rng = bench.rng
    model = bench.model
    nb, rows = bench.num_banks, bench.bank_rows
    tag = bench.next_tag()
    if rng.random() < acl_rate:
        return random_acl_command(bench, tag)
    tables = [t for t in range(4) if model.bankmap.owns_banks(t)]
    table = rng.choice(tables) if tables and rng.random() < 0.85 else rng.randrange(4)
    owned = [b for b in range(nb) if model.owner(b) == table]
    bank = rng.choice(owned) if owned and rng.random() < 0.9 else rng.randrange(16 if rng.random() < 0.05 else nb)
    step = cm.ROWS_PER_ENTRY[table]
    row = rng.randrange(0, rows, step) if rng.random() < 0.95 else rng.randrange(256)
    pick = rng.random()
    if pick < 0.35:
        value, mask = cm.clean_ternary(table, rng, rng.choice([0.2, 0.6, 0.95]))
        if rng.random() < 0.05:
            value |= ~mask & (1 << rng.randrange(cm.ROW_W * step))
        valid = int(rng.random() < 0.75)
        return cm.slot_write(tag, table, bank, row, valid, rng.getrandbits(24), value, mask), "SLOT_WRITE"
    if pick < 0.55:
        empty = [b for b in range(nb) if not model.valid_rows[b]]
        bank = rng.choice(empty) if empty and rng.random() < 0.85 else rng.randrange(nb)
        dest = rng.randrange(5) if rng.random() < 0.95 else rng.randrange(8)
        return cm.bank_move(tag, bank, dest, rng.randrange(16)), "BANK_MOVE"
    if pick < 0.70:
        return cm.hit_query(tag, table, bank, row, rng.randrange(2), rng.getrandbits(128)), "HIT_QUERY"
    if pick < 0.76:
        # With the engines in the mix a managed table stays managed, since
        # bank moves may now empty it of banks.
        managed = int(rng.random() < 0.3 or (acl_rate > 0 and model.managed[table]))
        return cm.table_mode(tag, table, managed), "TABLE_MODE"
    if pick < 0.84:
        op = rng.choice(cm.ROUTE_OPS)
        length = rng.randrange(34) if table != cm.R6 else rng.randrange(130)
        address = rng.getrandbits(128 if table == cm.R6 else 32)
        if rng.random() < 0.7:
            keep = 128 if table == cm.R6 else 32
            address &= ~((1 << max(0, keep - length)) - 1)
        return cm.route_command(op, tag, table, length, rng.getrandbits(12), address,
                                rng.getrandbits(20)), "ROUTE"
    if pick < 0.90:
        if rng.random() < 0.5:
            value, mask = cm.clean_ternary(table, rng)
            return cm.acl_insert(tag, table, rng.randrange(70), rng.getrandbits(12),
                                 rng.getrandbits(24), value, mask), "ACL_INSERT"
        return cm.acl_delete(tag, table, rng.getrandbits(12)), "ACL_DELETE"
    if pick < 0.94:
        opcode = rng.choice([0, 9, 0x10, 0x85, 0xFF])
        return [cm.beat0(opcode, tag, table)] + [rng.getrandbits(128)] * rng.randrange(3), "unknown"
    beats, name = random_command(bench)
    length = rng.choice([1, 2, 3, 5, 7, 8, 12])
    beats = (beats + [rng.getrandbits(128) for _ in range(12)])[:length]
    return beats, f"{name} with {length} beats"


async def run_random(dut, seed, count, acl_rate=0.0, ok_share=3, seq_start=0):
    bench = await new_bench(dut, seed, seq_start)
    bench.source.set_pause_generator(random_pause(bench.rng, 0.2))
    bench.sink.set_pause_generator(random_pause(bench.rng, 0.3))
    if acl_rate:
        bench.mode(cm.A4, 1)
        bench.mode(cm.A6, 1)
        bench.mode(cm.R6, 1)
    for table in range(min(4, bench.num_banks)):
        bench.move(table, table, 0)
    for _ in range(count):
        beats, name = random_command(bench, acl_rate)
        bench.send(beats, name)
        if bench.rng.random() < 0.05:
            await bench.drain()
    await bench.drain(limit=100_000)
    bench.source.clear_pause_generator()
    bench.sink.clear_pause_generator()
    dut._log.info("statuses %s, reasons %s", dict(bench.statuses), dict(bench.reasons))
    assert bench.statuses[cm.ST_OK] > count // ok_share, "too few commands succeeded"
    return bench


@cocotb.test()
async def test_random_commands(dut):
    await run_random(dut, 500, 500)


@cocotb.test()
async def test_random_engine(dut):
    # Engine results fail often by design, and raw commands to the managed R6
    # fail with reason 10, so fewer commands succeed.
    bench = await run_random(dut, 501, 600, acl_rate=0.4, ok_share=5)
    engine = [c for c in bench.sent if c.expect.kind == "engine"]
    route = [c for c in engine if c.expect.engine["table_id"] in cm.ROUTE_TABLES]
    dut._log.info("engine commands %d (route %d), renumber requests %d", len(engine),
                  len(route), len(bench.renumber_pulses))
    assert len(engine) > 150, "too few engine commands"
    assert len(route) > 50, "too few route engine commands"
    assert bench.renumber_pulses, "no bank move met a managed table"


@cocotb.test()
async def test_commit_order_wrap(dut):
    # The lookup count starts just below 2^32, so commands commit on both
    # sides of the wrap under the checker's commit order assertion.
    start = (1 << 32) - 600
    bench = await run_random(dut, 502, 200, acl_rate=0.4, ok_share=5, seq_start=start)
    commits = [command.cpl["commit_seq"] for command in bench.sent]
    before = sum(1 for seq in commits if seq >= start)
    after = sum(1 for seq in commits if seq < start)
    dut._log.info("commits %d before the wrap, %d after it", before, after)
    assert bench.search_seq < start, "the lookup count did not wrap"
    assert before >= 10 and after >= 10, (before, after)
