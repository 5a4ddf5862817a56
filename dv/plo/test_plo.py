import cocotb
from cocotb.triggers import ClockCycles

import plo_model as pm
from plo_bench import PloBench

A4 = pm.TBL_A4
A6 = pm.TBL_A6
LATENCY_TARGET = 384
OP_CYCLES = 4  # writer responder of the latency test


async def new_bench(dut, seed):
    bench = PloBench(dut, seed)
    await bench.start()
    return bench


def expect(record, status, detail=None):
    result = record.result
    assert result["status"] == status, f"{record.command}: status {result['status']}"
    if detail is not None:
        assert result["detail"] == detail, f"{record.command}: detail {result['detail']}"


async def fill(bench, table, classes):
    return [await bench.execute(bench.insert(table, acl_class)) for acl_class in classes]


def enough_banks(bench, table, rules, first=0):
    """Banks from the first one on, in rank order, that hold the given number of rules."""
    count = max(1, -(-rules // bench.per_bank(table)))
    return {first + rank: (table, rank) for rank in range(count)}


# Classes the renumber test fills; the others stay empty
SHAPE_UPPER = (0, 4, 5, 17, 31)
SHAPE_LOWER = (32, 40, 41, 63)


async def shape(bench, table, upper, lower):
    """Delete and insert until the table holds upper and lower rules in a few classes."""
    rng = bench.rng
    halves = []
    for lower_half, target, classes in ((False, upper, SHAPE_UPPER), (True, lower, SHAPE_LOWER)):
        rules = [rule_id for rule_id, rule in bench.model.table_rules(table).items()
                 if (rule.acl_class >= pm.HALF_CLASSES) == lower_half]
        rng.shuffle(rules)
        for rule_id in rules[target:]:
            expect(await bench.execute(bench.delete(table, rule_id)), pm.ST_OK)
        halves.append((target - len(rules), classes))
    for missing, classes in halves:
        for _ in range(missing):
            expect(await bench.execute(bench.insert(table, rng.choice(classes))), pm.ST_OK)
    assert bench.pool_of(table)[0] == upper


def top_heavy(entries):
    """Upper and lower rule counts that leave more entries above the pool than below it, and a pool."""
    lower = max(1, entries // 2 - 7)
    return min(entries // 2 + 3, entries - lower - 1), lower


async def exercise(bench, table):
    """Updates and queries after a renumber, then the table filled to its last slot."""
    rng = bench.rng
    ids = list(bench.model.table_rules(table))
    for _ in range(4):
        expect(await bench.execute(bench.insert(table, rng.randrange(pm.NUM_CLASSES))), pm.ST_OK)
    for rule_id in rng.sample(ids, min(3, len(ids))):
        bench.hit_rule(rule_id)
        record = await bench.execute(bench.query(table, rule_id, hit_clear=1))
        assert record.result["hit"] == 1, f"rule {rule_id} lost its hit"
        expect(await bench.execute(bench.delete(table, rule_id)), pm.ST_OK)
    capacity = bench.geometry[table].capacity
    while bench.model.live_count(table) < capacity:
        expect(await bench.execute(bench.insert(table, rng.randrange(pm.NUM_CLASSES))), pm.ST_OK)
    expect(await bench.execute(bench.insert(table, rng.randrange(pm.NUM_CLASSES))),
           pm.ST_TABLE_FULL)
    bench.check_pool(f"{pm.TABLE_NAMES[table]} full")


@cocotb.test()
async def test_edge_classes(dut):
    """Inserts into an empty table and into classes 0, 31, 32 and 63"""
    bench = await new_bench(dut, 1)
    await bench.assign_banks({0: (A4, 0)})

    first = await bench.execute(bench.insert(A4, 0))
    expect(first, pm.ST_OK)
    assert first.result["moves"] == 0
    assert bench.position_of_rule(first.command.rule_id) == 0

    for acl_class in (31, 32, 63, 0, 31, 32, 63, 17, 45, 0, 63, 31, 32):
        expect(await bench.execute(bench.insert(A4, acl_class)), pm.ST_OK)

    # The lowest class lands at the table's last position
    capacity = bench.geometry[A4].capacity
    lowest = bench.class_by_position(A4, 63)
    assert bench.position_of_rule(lowest[-1]) == capacity - 1


@cocotb.test()
async def test_full_table(dut):
    """TABLE_FULL with no operation, replace when full, reason 14, pool refilled"""
    bench = await new_bench(dut, 2)

    # No bank at all
    expect(await bench.execute(bench.insert(A6, 5)), pm.ST_TABLE_FULL)

    await bench.assign_banks({0: (A6, 0)})
    capacity = bench.geometry[A6].capacity
    records = await fill(bench, A6, [bench.rng.randrange(pm.NUM_CLASSES)
                                     for _ in range(capacity)])
    assert all(record.result["status"] == pm.ST_OK for record in records)

    full = await bench.execute(bench.insert(A6, 3))
    expect(full, pm.ST_TABLE_FULL, 0)
    assert not full.ops

    victim = records[capacity // 2].command
    replace = await bench.execute(bench.insert(A6, victim.acl_class, victim.rule_id))
    expect(replace, pm.ST_OK)
    assert replace.ops == [pm.SOP_WRITE] and replace.result["moves"] == 0

    other_class = (victim.acl_class + 1) % pm.NUM_CLASSES
    refused = await bench.execute(bench.insert(A6, other_class, victim.rule_id))
    expect(refused, pm.ST_MALFORMED, pm.REASON_OTHER_CLASS)
    assert not refused.ops
    refused = await bench.execute(bench.insert(A4, victim.acl_class, victim.rule_id))
    expect(refused, pm.ST_MALFORMED, pm.REASON_OTHER_CLASS)

    # Pool empty, then refilled from both ends
    for index in (0, capacity - 1, 3):
        expect(await bench.execute(bench.delete(A6, records[index].command.rule_id)), pm.ST_OK)
    for acl_class in (0, 63, 40):
        expect(await bench.execute(bench.insert(A6, acl_class)), pm.ST_OK)
    expect(await bench.execute(bench.insert(A6, 20)), pm.ST_TABLE_FULL)


@cocotb.test()
async def test_delete_positions(dut):
    """Deletes at the first, middle, last and only entry of a class and next to the pool"""
    bench = await new_bench(dut, 3)
    layout = [3, 3, 3, 3, 10, 20, 20, 20, 31, 31, 32, 32, 40, 40, 40, 50, 63, 63]
    await bench.assign_banks(enough_banks(bench, A4, len(layout)))
    await fill(bench, A4, layout)

    for acl_class, pick in ((3, 0), (3, 1), (3, -1), (10, 0), (40, -1), (40, 0), (50, 0)):
        victim = bench.class_by_position(A4, acl_class)[pick]
        expect(await bench.execute(bench.delete(A4, victim)), pm.ST_OK)

    # Next to the pool on both sides
    victim = bench.class_by_position(A4, 31)[-1]
    record = await bench.execute(bench.delete(A4, victim))
    assert record.result["moves"] == 0 and len(record.ops) == 1
    victim = bench.class_by_position(A4, 32)[0]
    record = await bench.execute(bench.delete(A4, victim))
    assert record.result["moves"] == 0

    # Missing and foreign ids
    expect(await bench.execute(bench.delete(A4, victim)), pm.ST_KEY_MISSING, 0)
    expect(await bench.execute(bench.insert(A6, 1)), pm.ST_TABLE_FULL)
    keep = bench.class_by_position(A4, 63)[0]
    expect(await bench.execute(bench.delete(A6, keep)), pm.ST_KEY_MISSING)

    # Empty the table class by class
    for rule_id in list(bench.model.table_rules(A4)):
        expect(await bench.execute(bench.delete(A4, rule_id)), pm.ST_OK)
    assert bench.model.live_count(A4) == 0


@cocotb.test()
async def test_empty_classes_between(dut):
    """Ripples that skip empty classes between the class and the pool"""
    bench = await new_bench(dut, 4)
    await bench.assign_banks({0: (A4, 0)})
    await fill(bench, A4, [0, 15, 31, 33, 50, 63])
    for acl_class in (0, 5, 16, 30, 31, 32, 34, 49, 63):
        record = await bench.execute(bench.insert(A4, acl_class))
        expect(record, pm.ST_OK)
    for acl_class in (15, 5, 0, 50, 63, 33):
        victim = bench.class_by_position(A4, acl_class)[0]
        expect(await bench.execute(bench.delete(A4, victim)), pm.ST_OK)


@cocotb.test()
async def test_hit_query(dut):
    """HIT_QUERY of live, dead and foreign ids, with hits carried by moves"""
    bench = await new_bench(dut, 5)
    bench.hit_rate = 0.0
    assignment = enough_banks(bench, A4, 24)
    assignment[bench.layout.num_banks - 1] = (A6, 0)
    await bench.assign_banks(assignment)
    records = await fill(bench, A4, [2, 4, 6, 8, 40, 44, 48])
    ids = [record.command.rule_id for record in records]

    record = await bench.execute(bench.query(A4, ids[0]))
    expect(record, pm.ST_OK)
    assert record.result["hit"] == 0

    bench.hit_rule(ids[0])
    record = await bench.execute(bench.query(A4, ids[0]))
    assert record.result["hit"] == 1
    record = await bench.execute(bench.query(A4, ids[0], hit_clear=1))
    assert record.result["hit"] == 1
    record = await bench.execute(bench.query(A4, ids[0]))
    assert record.result["hit"] == 0

    # Hits on rules that are about to move follow them
    for rule_id in ids[1:]:
        bench.hit_rule(rule_id)
    for acl_class in (0, 1, 63, 33):
        expect(await bench.execute(bench.insert(A4, acl_class)), pm.ST_OK)
    expect(await bench.execute(bench.delete(A4, ids[1])), pm.ST_OK)
    for rule_id in ids[2:]:
        record = await bench.execute(bench.query(A4, rule_id, hit_clear=1))
        assert record.result["hit"] == 1, f"rule {rule_id} lost its hit"

    # A replace clears the hit
    bench.hit_rule(ids[2])
    victim = bench.model.rules[ids[2]]
    expect(await bench.execute(bench.insert(A4, victim.acl_class, ids[2])), pm.ST_OK)
    record = await bench.execute(bench.query(A4, ids[2]))
    assert record.result["hit"] == 0

    # Dead and foreign ids
    expect(await bench.execute(bench.query(A4, ids[1])), pm.ST_KEY_MISSING, 0)
    expect(await bench.execute(bench.query(A6, ids[3])), pm.ST_KEY_MISSING)

    # Random hits while long ripples run
    bench.hit_rate = 0.3
    for _ in range(12):
        acl_class = bench.rng.choice([0, 1, 62, 63])
        expect(await bench.execute(bench.insert(A4, acl_class)), pm.ST_OK)
    for rule_id in list(bench.model.table_rules(A4))[:10]:
        await bench.execute(bench.query(A4, rule_id, hit_clear=bench.rng.getrandbits(1)))


@cocotb.test()
async def test_shadow_error(dut):
    """An uncorrectable CHECK fails the command with no write"""
    bench = await new_bench(dut, 6)
    await bench.assign_banks({0: (A4, 0)})
    await fill(bench, A4, [1, 3, 5, 7, 9, 40, 42, 44])

    # Third source of an insert into class 0
    victim = bench.class_by_position(A4, 5)[0]
    slot = next(iter(bench.where[victim]))
    bench.poisoned.add(slot)
    bank, row = bench.layout.slot_parts(slot)
    record = await bench.execute(bench.insert(A4, 0))
    expect(record, pm.ST_SHADOW_ERROR, (bank << 8) | row)
    assert len(record.ops) >= 3 and set(record.ops) == {pm.SOP_CHECK}, f"operations {record.ops}"
    assert bench.model.live_count(A4) == 8

    # Delete ripple through the same source
    first = bench.class_by_position(A4, 3)[0]
    record = await bench.execute(bench.delete(A4, first))
    expect(record, pm.ST_SHADOW_ERROR, (bank << 8) | row)
    assert record.writes == 0
    expect(await bench.execute(bench.query(A4, first)), pm.ST_OK)

    # First source of a lower insert
    lower = bench.class_by_position(A4, 40)[-1]
    lower_slot = next(iter(bench.where[lower]))
    bench.poisoned.add(lower_slot)
    record = await bench.execute(bench.insert(A4, 63))
    bank, row = bench.layout.slot_parts(lower_slot)
    expect(record, pm.ST_SHADOW_ERROR, (bank << 8) | row)
    assert set(record.ops) == {pm.SOP_CHECK}, f"operations {record.ops}"

    # A replace checks nothing
    rule = bench.model.rules[victim]
    expect(await bench.execute(bench.insert(A4, rule.acl_class, victim)), pm.ST_OK)

    bench.poisoned.clear()
    expect(await bench.execute(bench.insert(A4, 0)), pm.ST_OK)
    expect(await bench.execute(bench.delete(A4, first)), pm.ST_OK)
    expect(await bench.execute(bench.insert(A4, 63)), pm.ST_OK)


@cocotb.test()
async def test_empty_bank_changes(dut):
    """Bank joins and leaves of empty tables move only the bounds"""
    bench = await new_bench(dut, 7)
    num_banks = bench.layout.num_banks
    last = num_banks - 1

    await bench.assign_banks({last: (A4, 0)})
    records = await fill(bench, A4, [10, 50])
    bench.check_used()
    for record in records:
        await bench.execute(bench.delete(A4, record.command.rule_id))
    bench.check_used()

    # Grow to every bank with permuted ranks, map switched a cycle early
    ranks = list(reversed(range(num_banks)))
    if num_banks > 2:
        bench.rng.shuffle(ranks)
    await bench.assign_banks({bank: (A4, ranks[bank]) for bank in range(num_banks)},
                             same_cycle=False)
    capacity = bench.geometry[A4].capacity
    step = max(1, capacity // 48)
    for _ in range(0, capacity, step):
        await bench.execute(bench.insert(A4, bench.rng.randrange(pm.NUM_CLASSES)))
    for rule_id in list(bench.model.table_rules(A4)):
        await bench.execute(bench.delete(A4, rule_id))

    # Shrink to one bank and fill it to the last entry
    await bench.assign_banks({0: (A4, 0)})
    capacity = bench.geometry[A4].capacity
    await fill(bench, A4, [bench.rng.randrange(pm.NUM_CLASSES) for _ in range(capacity)])
    expect(await bench.execute(bench.insert(A4, 9)), pm.ST_TABLE_FULL)
    for rule_id in list(bench.model.table_rules(A4)):
        await bench.execute(bench.delete(A4, rule_id))

    # No bank left
    await bench.assign_banks({})
    expect(await bench.execute(bench.insert(A4, 9)), pm.ST_TABLE_FULL)


@cocotb.test()
async def test_two_tables(dut):
    """Both ACL tables at once, with rule ids shared between them"""
    bench = await new_bench(dut, 8)
    num_banks = bench.layout.num_banks
    half = max(1, num_banks // 2)
    assignment = {bank: (A4, bank) for bank in range(half)}
    assignment.update({bank: (A6, num_banks - 1 - bank) for bank in range(half, num_banks)})
    await bench.assign_banks(assignment)

    shared = bench.take_id()
    expect(await bench.execute(bench.insert(A4, 12, shared)), pm.ST_OK)
    expect(await bench.execute(bench.insert(A6, 12, shared)), pm.ST_MALFORMED,
           pm.REASON_OTHER_CLASS)
    expect(await bench.execute(bench.delete(A6, shared)), pm.ST_KEY_MISSING)
    expect(await bench.execute(bench.query(A6, shared)), pm.ST_KEY_MISSING)

    for _ in range(40):
        table = bench.rng.choice([A4, A6])
        rules = [rule for rule in bench.model.table_rules(table) if rule != shared]
        if rules and bench.rng.random() < 0.3:
            await bench.execute(bench.delete(table, bench.rng.choice(rules)))
        else:
            await bench.execute(bench.insert(table, bench.rng.randrange(pm.NUM_CLASSES)))

    expect(await bench.execute(bench.delete(A4, shared)), pm.ST_OK)
    expect(await bench.execute(bench.insert(A6, 12, shared)), pm.ST_OK)
    expect(await bench.execute(bench.query(A4, shared)), pm.ST_KEY_MISSING)


@cocotb.test()
async def test_reset_mid_command(dut):
    """A reset in a long ripple leaves every id dead"""
    bench = await new_bench(dut, 9)
    await bench.assign_banks(enough_banks(bench, A4, 20))
    records = await fill(bench, A4, list(range(1, 20)))
    ids = [record.command.rule_id for record in records]

    bench.begin(bench.insert(A4, 0))
    bench.request_state = "new"
    await ClockCycles(dut.clk, 40)
    assert bench.record.ops, "no operation before the reset"
    await bench.reset()

    await bench.assign_banks({0: (A4, 0)})
    for rule_id in ids[:4]:
        expect(await bench.execute(bench.delete(A4, rule_id)), pm.ST_KEY_MISSING)
        expect(await bench.execute(bench.insert(A4, 7, rule_id)), pm.ST_OK)
    expect(await bench.execute(bench.insert(A4, 0)), pm.ST_OK)


@cocotb.test()
async def test_worst_case_latency(dut):
    """Longest ripples with a writer that answers every operation in four cycles"""
    bench = await new_bench(dut, 10)
    bench.ready_rate = 1.0
    bench.resp_delay = (OP_CYCLES, OP_CYCLES)
    bench.answer_checks = False
    # Room for 64 rules at least, so that both ripples cross every class
    assignment = enough_banks(bench, A4, max(2 * bench.per_bank(A4), pm.NUM_CLASSES))
    await bench.assign_banks(assignment)

    for top, others in ((0, range(1, 32)), (63, range(32, 63))):
        await fill(bench, A4, list(others))
        first = await bench.execute(bench.insert(A4, top))
        second = await bench.execute(bench.insert(A4, top))
        assert first.result["moves"] == second.result["moves"] == pm.MAX_INSERT_MOVES
        peers = bench.class_by_position(A4, top)
        victim = peers[0] if top < pm.HALF_CLASSES else peers[-1]
        record = await bench.execute(bench.delete(A4, victim))
        assert record.result["moves"] == pm.MAX_DELETE_MOVES
        for rule_id in list(bench.model.table_rules(A4)):
            await bench.execute(bench.delete(A4, rule_id))

    for kind, (cycles, moves, text) in sorted(bench.worst.items()):
        dut._log.info("worst %s: %d cycles from request to commit, %d moves (%s)",
                      kind, cycles, moves, text)
        assert cycles <= LATENCY_TARGET, f"{kind} took {cycles} cycles"
    for kind, cycles in sorted(bench.worst_done.items()):
        dut._log.info("worst %s: %d cycles from request to done", kind, cycles)
    dut._log.info("at most %d operations in flight", bench.most_in_flight)
    assert bench.most_in_flight >= OP_CYCLES, "operations were not issued back to back"


@cocotb.test()
async def test_random_fill(dut):
    """2,000 random inserts and deletes that hold both tables at 95% and more"""
    bench = await new_bench(dut, 11)
    num_banks = bench.layout.num_banks
    if num_banks >= 8:
        assignment = {7: (A4, 1), 2: (A4, 2), 12: (A4, 0), 5: (A6, 1), 9: (A6, 0)}
    else:
        assignment = {1: (A4, 0), 0: (A6, 0)}
    await bench.assign_banks(assignment)
    bench.answer_checks = True
    rng = bench.rng
    capacity = {table: bench.geometry[table].capacity for table in (A4, A6)}
    peak = {A4: 0, A6: 0}
    above = 0
    updates = 0
    while updates < 2000:
        table = A4 if rng.random() < 0.6 else A6
        rules = list(bench.model.table_rules(table))
        fullness = len(rules) / capacity[table]
        roll = rng.random()
        if roll < 0.03 and rules:
            await bench.execute(bench.query(table, rng.choice(rules), rng.getrandbits(1)))
            continue
        if roll < 0.06 and rules:
            victim = rng.choice(rules)
            rule = bench.model.rules[victim]
            other = rng.randrange(pm.NUM_CLASSES) if rng.random() < 0.3 else rule.acl_class
            await bench.execute(bench.insert(table, other, victim))
        elif roll < 0.08:
            await bench.execute(bench.delete(table, rng.choice(bench.free_ids)))
        elif rules and rng.random() < (0.2 if fullness < 0.95 else 0.4):
            await bench.execute(bench.delete(table, rng.choice(rules)))
        else:
            await bench.execute(bench.insert(table, rng.randrange(pm.NUM_CLASSES)))
        updates += 1
        for other in (A4, A6):
            level = bench.model.live_count(other) / capacity[other]
            peak[other] = max(peak[other], level)
        if bench.model.live_count(table) >= 0.95 * capacity[table]:
            above += 1

    dut._log.info("peak fill A4 %.3f, A6 %.3f; %d updates at 95%% or more; %s",
                  peak[A4], peak[A6], above, dict(bench.stats))
    for kind, (cycles, moves, text) in sorted(bench.worst.items()):
        dut._log.info("worst %s: %d cycles, %d moves (%s)", kind, cycles, moves, text)
    assert peak[A4] == 1.0 and peak[A6] == 1.0
    assert above >= 1000, f"only {above} updates at 95% or more"
    assert bench.stats["status_1"] > 0, "no TABLE_FULL seen"


@cocotb.test()
async def test_renumber(dut):
    """Banks join and leave tables that hold rules, with slides, clamped ranks and both tables"""
    bench = await new_bench(dut, 14)
    bench.hit_rate = 0.0
    a4_entries = bench.per_bank(A4)
    a6_entries = bench.per_bank(A6)

    def free_bank():
        return next(bank for bank, item in enumerate(bench.banks) if not item.assigned)

    def bank_of(table, rank):
        return next(bank for bank, item in enumerate(bench.banks)
                    if item.assigned and item.table == table and item.rank == rank)

    async def move(bank, dest, rank, expected):
        kind, busy = await bench.move_bank(bank, dest, rank)
        assert kind == expected, f"bank {bank}: {kind}, expected {expected}"
        dut._log.info("bank %d to %s: %s, renumber busy %d cycles with %d rules", bank,
                      pm.TABLE_NAMES.get(dest, "none"), kind, busy, len(bench.model.rules))

    await bench.assign_banks({0: (A4, 0)})

    # Pool inside the only bank with more entries above it: the lower end slides down
    await shape(bench, A4, *top_heavy(a4_entries))
    await move(free_bank(), A4, 0, "slide down")
    await exercise(bench, A4)

    # Only lower rules, so the first bank lies in the pool and leaves
    await shape(bench, A4, 0, a4_entries // 2 + 2)
    await move(bank_of(A4, 0), None, 0, "leave")
    await exercise(bench, A4)

    # Fewer entries above the pool: the upper end slides up
    await shape(bench, A4, a4_entries // 2 - 3, a4_entries // 2 - 1)
    await move(free_bank(), A4, 5, "slide up")
    await exercise(bench, A4)

    # Pool at position 0: the rank is clamped and the lower rules renumbered
    await shape(bench, A4, 0, a4_entries // 2)
    await move(bank_of(A4, 0), None, 0, "leave")
    await move(free_bank(), A4, 3, "clamp")
    await exercise(bench, A4)

    # A bank from A4 to A6: one pulse shrinks A4 and grows A6
    await shape(bench, A4, 0, a4_entries // 2)
    await move(bank_of(A4, 0), A6, 0, "clamp")
    await shape(bench, A6, *top_heavy(a6_entries))
    await shape(bench, A4, 0, 0)
    await move(bank_of(A4, 0), A6, 0, "slide down")
    await exercise(bench, A6)
    for rule_id in list(bench.model.table_rules(A6))[::2]:
        expect(await bench.execute(bench.delete(A6, rule_id)), pm.ST_OK)
    bench.check_pool("A6 half emptied")


@cocotb.test()
async def test_skipped_answers(dut):
    """A MOVE whose source fails and the SKIPPED answers behind it leave the flow unchanged"""
    bench = await new_bench(dut, 15)
    await bench.assign_banks({0: (A4, 0)})
    await fill(bench, A4, [2, 4, 6, 8, 40, 44, 48])

    # Second move of an insert into class 0
    victim = bench.class_by_position(A4, 6)[0]
    bench.move_poisoned.add(next(iter(bench.where[victim])))
    record = await bench.execute(bench.insert(A4, 0))
    assert record.squashed_at is not None, "the poisoned source was never moved"
    assert record.result["moves"] == 4

    # A delete ripple through a failed source
    await bench.reset()
    await bench.assign_banks({0: (A4, 0)})
    records = await fill(bench, A4, [33, 40, 44, 50, 63])
    victim = bench.class_by_position(A4, 44)[0]
    bench.move_poisoned.add(next(iter(bench.where[victim])))
    record = await bench.execute(bench.delete(A4, records[-1].command.rule_id))
    assert record.squashed_at is not None
    assert record.result["moves"] == 4


@cocotb.test()
async def test_renumber_longest(dut):
    """Renumber with all but one bank full of A4 rules, the longest scan the array allows"""
    bench = await new_bench(dut, 16)
    bench.hit_rate = 0.0
    bench.answer_checks = False
    num_banks = bench.layout.num_banks
    await bench.assign_banks({bank: (A4, bank) for bank in range(num_banks - 1)})

    # Classes 0 and 63 only, so that no insert moves an entry
    capacity = bench.geometry[A4].capacity
    upper = capacity // 3 + 1
    await fill(bench, A4, [0] * upper + [63] * (capacity - upper))
    kind, busy = await bench.move_bank(num_banks - 1, A4, 0)
    assert busy == pm.NUM_RULES + 1 + capacity
    dut._log.info("longest renumber: %d cycles for %d rules (%s)", busy, capacity, kind)
    bench.answer_checks = True
    await exercise(bench, A4)


def banks_of(bench, table):
    return {bank: (item.table, item.rank) for bank, item in enumerate(bench.banks)
            if item.assigned and item.table == table}


async def check_forgotten(bench, table, ids, other):
    """Every id of the dropped table is dead, and some go to the other table."""
    rng = bench.rng
    for rule_id in rng.sample(ids, min(6, len(ids))):
        expect(await bench.execute(bench.delete(table, rule_id)), pm.ST_KEY_MISSING, 0)
        expect(await bench.execute(bench.query(table, rule_id)), pm.ST_KEY_MISSING, 0)
        expect(await bench.execute(bench.query(other, rule_id)), pm.ST_KEY_MISSING, 0)
    room = bench.geometry[other].capacity - bench.model.live_count(other)
    for rule_id in rng.sample(ids, min(4, len(ids), room)):
        expect(await bench.execute(bench.insert(other, rng.randrange(pm.NUM_CLASSES), rule_id)),
               pm.ST_OK)
    bench.free_ids.extend(rule_id for rule_id in ids if rule_id not in bench.model.rules)
    bench.rng.shuffle(bench.free_ids)


@cocotb.test()
async def test_drop_table(dut):
    """A dropped A4 forgets its rules and bounds, A6 keeps its own, and A4 comes back"""
    bench = await new_bench(dut, 17)
    bench.hit_rate = 0.0
    rng = bench.rng
    num_banks = bench.layout.num_banks
    if num_banks >= 8:
        assignment = {3: (A4, 0), 7: (A4, 1), 5: (A6, 0), 9: (A6, 1)}
    else:
        assignment = {0: (A4, 0), 1: (A6, 0)}
    await bench.assign_banks(assignment)
    for table, share in ((A4, 0.6), (A6, 0.5)):
        count = int(bench.geometry[table].capacity * share)
        await fill(bench, table, [rng.randrange(pm.NUM_CLASSES) for _ in range(count)])
    kept = dict(bench.model.table_rules(A6))
    marked = rng.sample(list(kept), 3)
    for rule_id in marked:
        bench.hit_rule(rule_id)

    ids, busy = await bench.drop_table(A4)
    dut._log.info("drop of %d A4 rules: busy %d cycles", len(ids), busy)
    assert bench.model.table_rules(A6) == kept
    await check_forgotten(bench, A4, ids, A6)

    # A6 as it was, then filled to every slot
    for rule_id in marked:
        record = await bench.execute(bench.query(A6, rule_id, hit_clear=1))
        assert record.result["hit"] == 1, f"rule {rule_id} lost its hit"
    await exercise(bench, A6)

    # A4 grows from an empty table again
    assignment = banks_of(bench, A6)
    free = [bank for bank in range(num_banks) if bank not in assignment]
    assignment.update({bank: (A4, rank) for rank, bank in enumerate(free[:2])})
    await bench.assign_banks(assignment)
    await exercise(bench, A4)

    # A drop of a table that holds nothing moves only its bounds
    for rule_id in list(bench.model.table_rules(A4)):
        expect(await bench.execute(bench.delete(A4, rule_id)), pm.ST_OK)
    _, busy = await bench.drop_table(A4)
    assert busy == 1, f"drop of an empty table busy {busy} cycles"


@cocotb.test()
async def test_drop_with_renumber(dut):
    """One pulse drops A4 and grows A6 by a bank"""
    bench = await new_bench(dut, 18)
    bench.hit_rate = 0.0
    rng = bench.rng
    num_banks = bench.layout.num_banks
    a6_entries = bench.per_bank(A6)
    assignment = {0: (A4, 0)}
    if num_banks >= 3:
        # Lower rules only, so the new bank takes rank 0 and every A6 rule moves on
        assignment[1] = (A6, 0)
    await bench.assign_banks(assignment)
    await fill(bench, A4, [rng.randrange(pm.NUM_CLASSES)
                           for _ in range(bench.geometry[A4].capacity // 2)])
    if num_banks >= 3:
        await fill(bench, A6, [rng.randrange(pm.HALF_CLASSES, pm.NUM_CLASSES)
                               for _ in range(a6_entries // 2)])
    kept = dict(bench.model.table_rules(A6))
    former = list(bench.model.table_rules(A4))

    free = next(bank for bank, item in enumerate(bench.banks) if not item.assigned)
    kind, busy = await bench.move_bank(free, A6, 0, drop=A4)
    assert kind == "clamp"
    dut._log.info("drop of %d A4 rules with an A6 grow: busy %d cycles", len(former), busy)
    assert bench.model.table_rules(A6) == kept
    if kept:
        assert bench.pool_of(A6)[0] == 0
        assert min(bench.position_of_rule(rule_id) for rule_id in kept) >= a6_entries
    await check_forgotten(bench, A4, former, A6)
    await exercise(bench, A6)

    # A4 back on a bank A6 gives up
    for rule_id in list(bench.model.table_rules(A6)):
        expect(await bench.execute(bench.delete(A6, rule_id)), pm.ST_OK)
    assignment = banks_of(bench, A6)
    bank, _ = max(assignment.items(), key=lambda item: item[1][1])
    del assignment[bank]
    assignment[bank] = (A4, 0)
    await bench.assign_banks(assignment)
    await exercise(bench, A4)
