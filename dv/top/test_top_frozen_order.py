import cocotb

from test_top_bankmove_errors import (
    INJECT_SHADOW_CORRECTABLE,
    REFUSED,
    Bench,
    acl_tables,
    upset,
)
from solmodel import Status, Table, bank_move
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
