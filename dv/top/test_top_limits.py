import cocotb

from tcam_env import TestbenchError
from test_top_bankmove_errors import (
    INJECT_SHADOW_CORRECTABLE,
    PROFILE_R4,
    VRF,
    Bench,
    Placer,
    a6_rules,
    chain_routes,
    expect_frozen,
    frozen_acl_checks,
    frozen_route_checks,
    move_count,
    upset,
)
from placement.cao import HARDWARE
from placement.cao import RouteTable as Placement
from placement.ops import MOVE
from solmodel import Reg, Table, acl_delete, bank_move, hit_query_rule, route_insert

# FIRST MOVE OF AN INSERT


def first_source(placer, outcome):
    moves = [op for op in outcome.ops if op.kind == MOVE]
    if not moves:
        raise TestbenchError(f"placement rules give no move: {[str(op) for op in outcome.ops]}")
    rank, index = divmod(moves[0].src, placer.per_bank)
    return placer.banks[rank], index * placer.rows, len(moves)


@cocotb.test(timeout_time=1500, timeout_unit="us")
async def first_move_acl_insert(dut):
    """An ACL insert whose first move source turns uncorrectable after its check freezes A4 with no move made."""
    bench = await Bench.start(dut, seed=91)
    await bench.manage(Table.A4, [3, 4])
    await bench.manage(Table.A6, [6])
    await bench.acl_add(Table.A6, 0x201, 3, 0x444444, moves=0)
    await bench.acl_add(Table.A6, 0x202, 40, 0x555555, moves=0)
    first = await bench.acl_add(Table.A4, 0x101, 5, 0x111111, moves=0)
    second = await bench.acl_add(Table.A4, 0x102, 10, 0x222222, moves=0, inject=INJECT_SHADOW_CORRECTABLE)
    bench.expect_at(Table.A4, 3, 0, first, "rule 0x101")
    bench.expect_at(Table.A4, 3, 2, second, "rule 0x102")

    # Rule 0x102 moves first, and its shadow word fails, so nothing is written
    new = bench.acl_item(Table.A4, 0x103, 3, 0x333333)
    bench.focus = [(Table.A4, new), (Table.A4, first), (Table.A4, second)]
    writes = len(bench.mirror.writes)
    await upset(bench, bench.acl_command(Table.A4, 0x103, new), (3, 2), 0, "ACL insert")
    touched = [w for w in bench.mirror.writes[writes:] if w.bank in (3, 4)]
    if touched:
        bench.error(f"the insert whose first move failed wrote {len(touched)} groups of A4, first bank "
                    f"{touched[0].bank} row {touched[0].row}")
    bench.expect_places(Table.A4, [3, 4], first, 1, "rule 0x101")
    bench.expect_places(Table.A4, [3, 4], second, 1, "rule 0x102")
    bench.expect_places(Table.A4, [3, 4], new, 0, "rule 0x103")
    await frozen_acl_checks(bench, "the ACL insert", 0x102, free_id=0x103)


@cocotb.test(timeout_time=1500, timeout_unit="us")
async def first_move_route_insert(dut):
    """A route insert whose first chain source turns uncorrectable after its check freezes R4 with no move made."""
    bench = await Bench.start(dut, seed=92)
    banks = [3, 4, 8]
    await bench.manage(Table.R4, banks)
    await bench.manage(Table.R6, [6])
    placer = Placer(Table.R4, banks, bench.config)
    items = {}
    for address, length, hop in chain_routes():
        items[length] = await bench.route_add(Table.R4, address, length, hop,
                                              moves=move_count(placer.insert(address, length)))
    await bench.route_add(Table.R6, 0x20010DB8 << 96, 32, 0x61, moves=0)
    await bench.route_add(Table.R6, 0x20010DB8ABCD << 80, 48, 0x62)

    # Plant one flip in the first chain source by rewriting its next hop
    trial = Placer(Table.R4, banks, bench.config)
    for address, length, _ in chain_routes():
        trial.insert(address, length)
    bank, row, count = first_source(trial, trial.insert(0x0A010180, 25))
    if count < 2:
        raise TestbenchError(f"placement rules give {count} moves for 10.1.1.128/25, the case needs two")
    address, length, _ = next(route for route in chain_routes() if placer.slot(*route[:2]) == (bank, row))
    items[length] = await bench.route_add(Table.R4, address, length, 0x3C, moves=0, inject=INJECT_SHADOW_CORRECTABLE)

    new = bench.route_item(Table.R4, 0x0A010180, 25, 0x4A)
    bench.focus = [(Table.R4, new)] + [(Table.R4, item) for item in items.values()]
    writes = len(bench.mirror.writes)
    await upset(bench, route_insert(bench.next_tag(), Table.R4, 25, VRF, 0x0A010180, 0x4A), (bank, row), 0,
                "route insert")
    touched = [w for w in bench.mirror.writes[writes:] if w.bank in banks]
    if touched:
        bench.error(f"the insert whose first move failed wrote {len(touched)} groups of R4, first bank "
                    f"{touched[0].bank} row {touched[0].row}")
    for length, item in items.items():
        bench.expect_places(Table.R4, banks, item, 1, f"route /{length}")
    bench.expect_places(Table.R4, banks, new, 0, "10.1.1.128/25")
    await frozen_route_checks(bench, "the route insert", (0x0A000000, 8), leave=4)


# FAILED SLIDE OF A BANK LEAVING A MANAGED TABLE

R4_BANKS = [7, 5, 8]
R4_LEAVING = 5


def pairs(count):
    for index in range(count):
        yield (0x14000100 | index << 16, 24, 0x10000 | index), (0x14000000 | index << 16, 16, 0x20000 | index)


def without_bank(placer, bank, config):
    """The placement state once the bank has left the table, positions behind it moved up by one bank."""
    per_bank = placer.per_bank
    rank = placer.banks.index(bank)
    engine = placer.engine
    cut = slice(rank * per_bank, (rank + 1) * per_bank)
    if any(entry is not None for entry in engine.array.slots[cut]):
        raise TestbenchError(f"bank {bank} holds entries by the placement rules")
    if not cut.start >= engine.pool_first or not cut.stop <= engine.pool_end:
        raise TestbenchError(f"bank {bank} is not inside the pool by the placement rules")
    slots = engine.array.slots[:cut.start] + engine.array.slots[cut.stop:]
    after = Placer(placer.table, [b for b in placer.banks if b != bank], config)
    after.engine = Placement.from_state(engine.width, slots, engine.pool_first, engine.pool_end - per_bank,
                                        **HARDWARE)
    return after


@cocotb.test(timeout_time=2000, timeout_unit="us")
async def upset_slide_of_leaving_bank(dut):
    """A bank leaves managed R4 for A6, its second slide source fails, A6 freezes and R4 keeps working."""
    bench = await Bench.start(dut, seed=93)
    await bench.manage(Table.R4, R4_BANKS)
    placer = Placer(Table.R4, R4_BANKS, bench.config)
    routes = {}
    for child, parent in pairs(3):
        for address, length, hop in (child, parent):
            routes[address, length] = await bench.route_add(Table.R4, address, length, hop,
                                                            moves=move_count(placer.insert(address, length)))
    for (address, length), item in routes.items():
        bench.expect_at(Table.R4, *placer.slot(address, length), item, f"{address:x}/{length}")
    rules = await a6_rules(bench, INJECT_SHADOW_CORRECTABLE)

    # Bank 5 goes first in A6 and rows 0 and 4 of bank 3 slide up, the second one failing
    bench.focus = [(Table.A6, rules[0x300]), (Table.A6, rules[0x301])]
    bench.focus += [(Table.R4, item) for item in routes.values()]
    await upset(bench, bank_move(bench.next_tag(), R4_LEAVING, Table.A6, 1), (3, 4), 1, "BANK_MOVE")
    bench.map.pop(R4_LEAVING)
    bench.map[8] = (Table.R4, 1)
    bench.map[5] = (Table.A6, 0)
    bench.map[3] = (Table.A6, 1)
    places = bench.expect_places(Table.A6, [3, 5], rules[0x300], 1, "rule 0x300")
    if places and places[0] != (5, 0):
        bench.error(f"rule 0x300 held at {places[0]} after its slide, expected bank 5 row 0")
    for rule_id in (0x301, 0x302, 0x303, 0x304):
        bench.expect_places(Table.A6, [3, 5], rules[rule_id], 1, f"rule 0x{rule_id:03x}")
    for (address, length), item in routes.items():
        bench.expect_places(Table.R4, [7, 8], item, 1, f"{address:x}/{length}")

    refusals = [
        (bench.acl_command(Table.A6, 0x305, bench.acl_item(Table.A6, 0x305, 9, 0x030005)), "new rule"),
        (acl_delete(bench.next_tag(), Table.A6, 0x302), "ACL_DELETE"),
        (hit_query_rule(bench.next_tag(), Table.A6, 0x300), "HIT_QUERY"),
        (bank_move(bench.next_tag(), 9, Table.A6, 0), "BANK_MOVE joining"),
    ]
    await expect_frozen(bench, Table.A6, refusals, (Table.R4, Table.A4, Table.A6), "the BANK_MOVE")

    # R4 was renumbered at the switch: its entries in bank 8 are now rank 1
    placer = without_bank(placer, R4_LEAVING, bench.config)
    bench.focus = []
    bench.traffic()
    child, parent = next(pairs(1))
    await bench.route_remove(Table.R4, parent[0], parent[1], moves=move_count(placer.delete(*parent[:2])))
    for address, length, hop in ((0x14000000, 12, 0x30001), (0x14000000, 16, 0x30002), (0x14000000, 20, 0x30003),
                                 (0x15000000, 8, 0x30004)):
        await bench.route_add(Table.R4, address, length, hop, moves=move_count(placer.insert(address, length)))
    await bench.route_remove(Table.R4, child[0], child[1], moves=move_count(placer.delete(*child[:2])))
    bench.stop_traffic()
    await bench.quiet()
    for (address, length), item in bench.contents.items[Table.R4].items():
        bench.expect_at(Table.R4, *placer.slot(address, length), item, f"{address:x}/{length} after the renumber")
    await bench.expect_bank_map("after the R4 commands ")
    await bench.expect_register(Reg.TABLE_MODES, 1 << Table.R4 | 1 << Table.A4 | 1 << Table.A6 | 1 << (4 + Table.A6),
                                "after the R4 commands ")
    bench.traffic()
    await bench.acl_add(Table.A4, 0x403, 2, 0x040003, moves=1)
    await bench.cycles(40)
    await bench.close()


# A BANK_MOVE OF E/2 SLIDES


@cocotb.test(timeout_time=3000, timeout_unit="us")
async def half_bank_of_slides(dut):
    """A full R4 bank, half before and half after the empty pool, slides E/2 routes into a joining bank."""
    bench = await Bench.start(dut, seed=94)
    await bench.manage(Table.R4, [3])
    placer = Placer(Table.R4, [3], bench.config)
    half = bench.config.entries_per_bank(Table.R4) // 2
    children = {}
    for index, (child, parent) in enumerate(pairs(half)):
        for address, length, hop in (child, parent):
            item = await bench.route_add(Table.R4, address, length, hop,
                                         moves=move_count(placer.insert(address, length)))
            if length == 24:
                children[index] = item
    engine = placer.engine
    if (engine.pool_first, engine.pool_end) != (half, half):
        raise TestbenchError(f"placement rules leave the pool at {engine.pool_first} to {engine.pool_end}")
    for index, item in children.items():
        bench.expect_at(Table.R4, 3, index, item, f"child route {index}")

    # Aim at the routes beside the slide last written
    def steer(write):
        if write.bank == 5:
            bench.focus = [(Table.R4, children[row]) for row in range(write.row - 2, write.row + 3) if row in children]

    bench.focus = [(Table.R4, item) for item in children.values()]
    bench.focus_share = 1.0
    bench.mirror.listeners.append(steer)
    bench.traffic()
    await bench.cycles(20)
    writes = len(bench.mirror.writes)
    record = await bench.expect(bank_move(bench.next_tag(), 5, Table.R4, 0), moves=half,
                                what=f"BANK_MOVE sliding {half} routes")
    bench.map[5] = (Table.R4, 0)
    bench.map[3] = (Table.R4, 1)
    await bench.cycles(40)
    bench.stop_traffic()
    bench.mirror.listeners.remove(steer)
    await bench.quiet()

    # A request every cycle from the last beat to the completion
    cycles = sorted(r.cycle for r in bench.lookups if record.accept_cycle <= r.cycle <= record.cpl_cycle)
    span = record.cpl_cycle - record.accept_cycle + 1
    if len(cycles) != span:
        bench.error(f"{len(cycles)} lookups accepted in the {span} cycles of the BANK_MOVE")
    slides = [w for w in bench.mirror.writes[writes:] if w.bank == 5]
    if sorted(w.row for w in slides) != list(range(half)):
        bench.error(f"slide writes of rows {sorted(w.row for w in slides)}, expected rows 0 to {half - 1}")
    aimed = sum(1 for r in bench.lookups if r.cycle >= record.accept_cycle and r.tuser & 0xF == PROFILE_R4)
    bench.log.info("%d slides from cycle %s to %s, completion in %d, %d aimed lookups", len(slides),
                   slides[0].cycle if slides else None, slides[-1].cycle if slides else None, record.cpl_cycle,
                   aimed)

    for index, item in children.items():
        places = bench.expect_places(Table.R4, [3, 5], item, 1, f"child route {index}")
        if places and places[0] != (5, index):
            bench.error(f"child route {index} held at {places[0]}, expected bank 5 row {index}")
    for (address, length), item in bench.contents.items[Table.R4].items():
        if length == 16:
            bench.expect_places(Table.R4, [3, 5], item, 1, f"{address:x}/{length}")
    await bench.expect_bank_map("after the BANK_MOVE ")
    await bench.expect_valid_counts("after the BANK_MOVE ")

    # The table keeps working with the pool now spanning the two banks
    slots = engine.array.slots
    after = Placer(Table.R4, [5, 3], bench.config)
    after.engine = Placement.from_state(engine.width, slots[:half] + [None] * (2 * half) + slots[half:], half,
                                        3 * half, **HARDWARE)
    bench.focus = []
    bench.traffic()
    for address, length, hop in ((0x15000000, 8, 0x30000), (0x14000000, 12, 0x30001)):
        await bench.route_add(Table.R4, address, length, hop, moves=move_count(after.insert(address, length)))
    await bench.route_remove(Table.R4, 0x14000000, 16, moves=move_count(after.delete(0x14000000, 16)))
    bench.stop_traffic()
    await bench.quiet()
    for (address, length), item in bench.contents.items[Table.R4].items():
        bench.expect_at(Table.R4, *after.slot(address, length), item, f"{address:x}/{length} after the slides")
    bench.traffic()
    await bench.cycles(40)
    await bench.close()


# RESTORE HOP REFUSED BY THE MOVE CAP

# Prefixes as address bits in VRF 1. The shared ancestors /0, 0/1 and 00/2 come late and are deleted
# first, which leaves a chain of four, the longest of the table, above the pool between 0000100/7 and
# the pool. Deleting 0000100/7 ripples that whole chain, so its restore hop would pass the cap of L moves.
CAP_BUILD = ("0000100", "000000", "0000000", "00001000", "000010", "00000000", "", "00001", "000011", "00000", "0",
             "0000110", "00001100", "00")
CAP_DELETES = ("0", "", "00", "0000100")


def bits_route(bits):
    length = len(bits)
    return (int(bits, 2) << (32 - length) if bits else 0), length


@cocotb.test(timeout_time=1500, timeout_unit="us")
async def restore_hop_over_cap(dut):
    """A route delete whose ripple takes the whole move cap, so its restore hop is refused."""
    bench = await Bench.start(dut, seed=95)
    banks = [3, 4]
    await bench.manage(Table.R4, banks)
    placer = Placer(Table.R4, banks, bench.config)
    bench.traffic()
    for bits in CAP_BUILD:
        address, length = bits_route(bits)
        await bench.route_add(Table.R4, address, length, 0x40000 | len(bench.contents.items[Table.R4]),
                              moves=move_count(placer.insert(address, length)))
        bench.focus = [(Table.R4, item) for item in bench.contents.items[Table.R4].values()]

    for bits in CAP_DELETES:
        address, length = bits_route(bits)
        longest = placer.engine.trie.longest_chain()
        outcome = placer.delete(address, length)
        moves = move_count(outcome)
        last = bits == CAP_DELETES[-1]
        if last and (placer.engine.lapse != "move cap" or moves != longest):
            raise TestbenchError(f"placement rules give {[str(op) for op in outcome.ops]} with lapse "
                                 f"{placer.engine.lapse} on a longest chain of {longest}, the case needs the cap")
        await bench.route_remove(Table.R4, address, length, moves=moves)
        bench.focus = [(Table.R4, item) for item in bench.contents.items[Table.R4].values()]
        if last:
            bench.log.info("delete of %s/%d: %d moves on a longest chain of %d, hop refused by the cap",
                           f"{address:x}", length, moves, longest)
    bench.stop_traffic()
    await bench.quiet()
    for (address, length), item in bench.contents.items[Table.R4].items():
        bench.expect_at(Table.R4, *placer.slot(address, length), item, f"{address:x}/{length}")
    await bench.expect_valid_counts("after the deletes ")

    # The next command still places by the rules
    bench.traffic()
    address, length = bits_route("0000101")
    await bench.route_add(Table.R4, address, length, 0x4FFFF, moves=move_count(placer.insert(address, length)))
    await bench.cycles(40)
    await bench.close()
