import cocotb

from tcam_env import TestbenchError
from test_top_bankmove_errors import INJECT_SHADOW_CORRECTABLE, VRF, Placer, expect_frozen, move_count, upset
from test_top_frozen_recovery import (
    MALFORMED_TABLE_MODE,
    RecoveryBench,
    empty_and_manage,
    modes,
    refused_mode_changes,
    set_raw,
)
from solmodel import Reg, Status, Table, bank_move, route_delete, route_insert

# R6 FROZEN BY A FAILED SLIDE, HOLDING MANY ROUTES

R6_BANKS = [8, 9, 10]
R6_JOINING = 11
R4_FILL_BANKS = [1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14]
R6_REFILL_BANK = 15

def r6_parent(index):
    return 0x20010DB8 << 96 | (index + 1) << 80


def r6_child(index):
    return r6_parent(index) | 1 << 64


def r6_single(index):
    return 0x20010DB9 << 96 | (index + 1) << 80


@cocotb.test(timeout_time=30000, timeout_unit="us")
async def slide_frozen_recovery(dut):
    """R6 frozen by a slide while holding most of three banks is forgotten, so that R4 can fill fifteen banks."""
    bench = await RecoveryBench.start(dut, seed=95)
    await bench.manage(Table.R4, [0])
    await bench.manage(Table.R6, R6_BANKS)
    for index in range(3):
        await bench.route_add(Table.R4, 0x0A010000 + (index << 16), 16, 0x400 | index, moves=0)

    # Children before the pool and parents after it, then singles up to the second entry of the third bank.
    # The pairs take 60 of 128 entries in a release bank, and the same share of a smaller one.
    per_bank = bench.config.entries_per_bank(Table.R6)
    pairs = 15 * per_bank // 32
    singles = 2 * per_bank + 2 - pairs
    placer = Placer(Table.R6, R6_BANKS, bench.config)
    routes = []
    for index in range(pairs):
        routes.append((r6_child(index), 64, 0x10000 | index))
        routes.append((r6_parent(index), 48, 0x20000 | index))
    routes += [(r6_single(index), 48, 0x30000 | index) for index in range(singles)]
    jobs = [bench.route_job(Table.R6, address, length, hop, moves=move_count(placer.insert(address, length)))
            for address, length, hop in routes[:-1]]
    await bench.run(jobs)
    address, length, hop = routes[-1]
    last = await bench.route_add(Table.R6, address, length, hop, moves=move_count(placer.insert(address, length)),
                                 inject=INJECT_SHADOW_CORRECTABLE)
    source = (R6_BANKS[2], 2)
    if placer.slot(address, length) != source:
        raise TestbenchError(f"the placement rules put the last single at {placer.slot(address, length)}")
    bench.expect_at(Table.R6, *source, last, "the last single")
    bench.expect_at(Table.R6, *placer.slot(r6_parent(0), 48), bench.contents.items[Table.R6][r6_parent(0), 48],
                    "the first parent")
    pool = sorted(set(range(3 * per_bank)) - set(placer.engine.entries().values()))
    bench.log.info("R6 holds %d routes, free entries %d to %d", len(routes), pool[0], pool[-1])

    # The joining bank goes before the third bank and its first two entries slide up; the second fails
    await upset(bench, bank_move(bench.next_tag(), R6_JOINING, Table.R6, 0), source, 1, "BANK_MOVE")
    bench.map[R6_JOINING] = (Table.R6, 2)
    bench.map[R6_BANKS[2]] = (Table.R6, 3)
    owned = R6_BANKS + [R6_JOINING]
    for (address, length), item in bench.contents.items[Table.R6].items():
        bench.expect_places(Table.R6, owned, item, 1, f"{address:x}/{length}")
    refusals = [
        (route_insert(bench.next_tag(), Table.R6, 48, VRF, 0x20010DBA << 96, 0x5A), "new route"),
        (route_delete(bench.next_tag(), Table.R6, 48, VRF, r6_single(0)), "ROUTE_DELETE"),
        (bench.route_query(Table.R6, r6_parent(3), 48), "HIT_QUERY"),
        (bank_move(bench.next_tag(), 12, Table.R6, 0), "BANK_MOVE joining"),
    ]
    await expect_frozen(bench, Table.R6, refusals, (Table.R4, Table.R6), "the BANK_MOVE")
    await refused_mode_changes(bench, Table.R6, Table.R4, (Table.R4, Table.R6), "of frozen R6 ")

    # R4 keeps working beside the frozen table
    bench.traffic()
    await bench.route_add(Table.R4, 0x0A040000, 16, 0x404, moves=0)
    await bench.route_remove(Table.R4, 0x0A020000, 16)
    bench.stop_traffic()
    await bench.quiet()

    await set_raw(bench, Table.R6, (Table.R4,), "TABLE_MODE raw of R6")
    bench.traffic()
    await bench.expect(route_delete(bench.next_tag(), Table.R6, 48, VRF, r6_single(0)), Status.MALFORMED,
                       MALFORMED_TABLE_MODE, 0, what="ROUTE_DELETE in raw R6")
    await bench.expect(bench.route_query(Table.R4, 0x0A040000, 16), hit=None,
                       what="HIT_QUERY of an R4 route after R6 was forgotten")
    await bench.route_add(Table.R4, 0x0A050000, 16, 0x405, moves=0)
    bench.stop_traffic()
    await bench.quiet()
    await empty_and_manage(bench, Table.R6, (Table.R4, Table.R6))

    # R4 takes fifteen banks and fills every entry. The trie needs the nodes of the forgotten R6 routes for it,
    # because the R4 routes and one bank of R6 routes take up to two nodes each, which leaves fewer free than
    # R6 held (3,840 and 128 routes in 7,934 of 8,192 nodes at the release size, 480 and 16 in 990 of 1,024
    # in the compact build).
    bench.traffic()
    for bank in R4_FILL_BANKS:
        await bench.join(Table.R4, bank, len(bench.banks_of(Table.R4)))
    await bench.expect_bank_map("after R4 took fifteen banks ")
    entries = len(bench.banks_of(Table.R4)) * bench.config.entries_per_bank(Table.R4)
    present = len(bench.contents.items[Table.R4])
    jobs = [bench.route_job(Table.R4, 0x0B000000 | index << 8, 24, 0x50000 | index, moves=0)
            for index in range(entries - present)]

    # The bulk fill runs without lookups to keep the set inside its run time
    bench.stop_traffic()
    await bench.quiet()
    await bench.run(jobs)
    bench.traffic()
    await bench.expect(route_insert(bench.next_tag(), Table.R4, 24, VRF, 0x0C000000, 0x5C), Status.TABLE_FULL, 0, 0,
                       what="ROUTE_INSERT into full R4")

    # R6 gets one bank back and the same routes up to every entry
    await bench.join(Table.R6, R6_REFILL_BANK, 0)
    placer = Placer(Table.R6, [R6_REFILL_BANK], bench.config)
    jobs = [bench.route_job(Table.R6, address, length, hop | 0x80000,
                            moves=move_count(placer.insert(address, length)))
            for address, length, hop in routes[:per_bank]]
    await bench.run(jobs)
    await bench.expect(route_insert(bench.next_tag(), Table.R6, 48, VRF, 0x20010DBA << 96, 0x5A), Status.TABLE_FULL,
                       0, 0, what="ROUTE_INSERT into full R6")
    await bench.cycles(40)
    bench.stop_traffic()
    await bench.quiet()
    await bench.expect_register(Reg.TABLE_MODES, modes(Table.R4, Table.R6), "after the refills ")
    await bench.expect_bank_map("after the refills ")
    await bench.expect_valid_counts("after the refills ")
    await bench.close()
