import cocotb

import tcam_coverage as coverage
from test_top_bankmove_errors import (
    INJECT_SHADOW_CORRECTABLE,
    REFUSED,
    Bench,
    acl_tables,
    upset,
)
from solmodel import Reg, Status, Table, bank_move
from solmodel.spec import DEST_NONE


@cocotb.test(timeout_time=1500, timeout_unit="us")
async def frozen_before_state_checks(dut):
    """Commands of frozen A4 that also fail a state check are refused as frozen, not MALFORMED."""
    bench = await Bench.start(dut, seed=83)
    await acl_tables(bench)
    await bench.acl_add(Table.A4, 0x101, 5, 0x111111, moves=0, inject=INJECT_SHADOW_CORRECTABLE)
    second = await bench.acl_add(Table.A4, 0x102, 10, 0x222222, moves=0)
    new = bench.acl_item(Table.A4, 0x103, 3, 0x333333)
    await upset(bench, bench.acl_command(Table.A4, 0x103, new), (3, 0), 1, "ACL insert")

    # Reason 14 twice and reason 12, each a state check
    cases = [
        (bench.acl_command(Table.A4, 0x102, bench.acl_item(Table.A4, 0x102, second.rank + 1, 0x777777)),
         "ACL_INSERT of live rule 0x102 with another class"),
        (bench.acl_command(Table.A4, 0x201, bench.acl_item(Table.A4, 0x201, 3, 0x444444)),
         "ACL_INSERT of rule 0x201, live in A6"),
        (bank_move(bench.next_tag(), 3, DEST_NONE), "BANK_MOVE of non-empty bank 3 out of A4"),
    ]
    for beats, what in cases:
        await bench.expect(beats, Status.SHADOW_ERROR, REFUSED, 0, what=f"{what} on frozen A4")
    await bench.cycles(40)
    await bench.close()


@cocotb.test(timeout_time=1500, timeout_unit="us")
async def frozen_rank_change(dut):
    """BANK_MOVEs of frozen A4 banks to A4 itself, rank changes inside the table, are refused and change nothing."""
    bench = await Bench.start(dut, seed=97)
    await acl_tables(bench)
    await bench.acl_add(Table.A4, 0x101, 5, 0x111111, moves=0, inject=INJECT_SHADOW_CORRECTABLE)
    await bench.acl_add(Table.A4, 0x102, 10, 0x222222, moves=0)
    new = bench.acl_item(Table.A4, 0x103, 3, 0x333333)
    await upset(bench, bench.acl_command(Table.A4, 0x103, new), (3, 0), 1, "ACL insert")
    modes = 1 << Table.A4 | 1 << Table.A6 | 1 << (4 + Table.A4)
    await bench.expect_register(Reg.TABLE_MODES, modes, "after the freeze ")
    await bench.expect_bank_map("after the freeze ")
    await bench.expect_valid_counts("after the freeze ")

    # Bank 3 holds the rules and bank 4 is empty, so one refusal also skips reason 12
    cases = [
        (4, 0, "empty bank 4 from rank 1 to rank 0"),
        (3, 1, "bank 3, which holds rules, from rank 0 to rank 1"),
        (4, 1, "empty bank 4 to its own rank 1"),
    ]
    writes = len(bench.mirror.writes)
    bench.traffic()
    await bench.cycles(40)
    for bank, rank, what in cases:
        await bench.expect(bank_move(bench.next_tag(), bank, Table.A4, rank), Status.SHADOW_ERROR, REFUSED, 0,
                           what=f"BANK_MOVE of {what} in frozen A4")
        coverage.frozen_refusal("BANK_MOVE")
        await bench.expect_bank_map(f"after the BANK_MOVE of {what} ")
        await bench.cycles(20)
    await bench.cycles(40)
    bench.stop_traffic()
    await bench.quiet()

    touched = [w for w in bench.mirror.writes[writes:] if w.bank in (3, 4)]
    if touched:
        bench.error(f"refused BANK_MOVEs of frozen A4 wrote {len(touched)} bank groups, first bank {touched[0].bank} "
                    f"row {touched[0].row} in cycle {touched[0].cycle}")
    await bench.expect_register(Reg.TABLE_MODES, modes, "after the refused moves ")
    await bench.expect_bank_map("after the refused moves ")
    await bench.expect_valid_counts("after the refused moves ")
    await bench.expect_register(Reg.CMD_ERR_CNT, 1 + len(cases), "after the refused moves ")
    await bench.expect_register(Reg.SHADOW_ERR_CNT, 1, "after the refused moves ")
    await bench.close()
