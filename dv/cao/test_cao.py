from types import SimpleNamespace

import cocotb
from cocotb.triggers import FallingEdge

import cao_model as cm
from cao_bench import CaoBench

R4 = cm.TBL_R4
R6 = cm.TBL_R6
A4 = 2  # an ACL table, to share the bank map
RELEASE_BANK_ROWS = 256

R8_CHAIN = ["0/1", "00/2", "000/3", "0000/4", "00000/5"]
T2_INSERTS = ["0/1", "000/3", "0000/4", "00000/5", "00/2"]


def route(table, text, vrf=0):
    return cm.RouteName.parse(table, text, vrf)


def bench_banks(dut):
    return cm.Layout(len(dut.bankmap_cao_map), len(dut.cao_cmd_op)).num_banks


def paired_banks(bench, first, second):
    """Banks for two tables from both ends of the array, each as many as hold the rows of a release bank.

    On banks of fewer rows the tables span several banks, so that tries and chains grow as deep as
    in one release bank.
    """
    num_banks = bench.layout.num_banks
    span = max(1, min(num_banks // 2, -(-RELEASE_BANK_ROWS // bench.layout.bank_rows)))
    assignment = {bank: (first, bank) for bank in range(span)}
    assignment.update({num_banks - span + rank: (second, rank) for rank in range(span)})
    return assignment


async def new_bench(dut, seed, assignment=None):
    bench = CaoBench(dut, seed)
    await bench.start()
    if assignment is not None:
        await bench.assign_banks(assignment)
    return bench


def expect(record, status, detail=0):
    result = record.result
    assert result["status"] == status, f"{record}: status {result['status']}"
    assert result["detail"] == detail, f"{record}: detail {result['detail']:#x}"


def kinds(record):
    return [op.kind for op in record.expected]


def ops_text(record):
    return [str(op) for op in record.expected]


async def insert_all(bench, table, texts, vrf=0):
    records = []
    for text in texts:
        record = await bench.execute(bench.insert(route(table, text, vrf)))
        expect(record, cm.ST_OK)
        records.append(record)
    return records


def small_route(bench, table, vrf_choices=(0, 1), stem_bits=8):
    """A prefix of an 8-bit address space, so that chains grow deep."""
    length = min(stem_bits, int(bench.rng.triangular(0, stem_bits + 1, stem_bits)))
    if table == R6 and bench.rng.random() < 0.15:
        length = bench.rng.choice([32, 64, 127, 128])
    stem = bench.rng.getrandbits(stem_bits)
    bits = stem >> (stem_bits - length) if length <= stem_bits else \
        (stem << (length - stem_bits)) | bench.rng.getrandbits(length - stem_bits)
    return cm.RouteName(table, bench.rng.choice(vrf_choices), bits, length)


def log_worst(dut, bench):
    for name, (cycles, moves, text) in sorted(bench.worst.items()):
        dut._log.info("worst %s: %d cycles from acceptance to the commit, %d moves (%s)",
                      name, cycles, moves, text)
    dut._log.info("stats %s, hop lapses %s", dict(bench.stats), dict(bench.lapses))


# DIRECTED


@cocotb.test()
async def test_insert_cases(dut):
    """Empty table insert, unforced on both sides, Case II and Case I"""
    bench = await new_bench(dut, 1, {0: (R4, 0)})
    capacity = bench.capacity(R4)

    first = await bench.execute(bench.insert(route(R4, "00/2")))
    expect(first, cm.ST_OK)
    assert kinds(first) == ["WRITE"] and first.expected[0].dst == 0
    assert first.result["moves"] == 0

    # Unforced: 01/2 has no chain and goes to the top end, 0/1 has 00/2
    # above the pool on its chain and goes to the bottom end
    record = await bench.execute(bench.insert(route(R4, "01/2")))
    assert kinds(record) == ["WRITE"] and record.expected[0].dst == 1
    record = await bench.execute(bench.insert(route(R4, "0/1")))
    assert kinds(record) == ["WRITE"] and record.expected[0].dst == capacity - 1
    assert bench.position_of(route(R4, "0/1")) == capacity - 1

    # Case II: /0 over 0/1 below the pool
    record = await bench.execute(bench.insert(route(R4, "/0")))
    expect(record, cm.ST_OK)
    assert kinds(record) == ["MOVE", "WRITE"] and record.expected[0].src == capacity - 1
    assert record.result["moves"] == 1

    # Case I: 000/3 under 00/2 above the pool
    record = await bench.execute(bench.insert(route(R4, "000/3")))
    expect(record, cm.ST_OK)
    assert kinds(record) == ["MOVE", "WRITE"] and record.expected[0].src == 0
    assert record.result["moves"] == 1

    # Longer shifts on both sides
    for text in ["0000/4", "00000/5", "000000/6", "1/1", "10/2", "100/3", "1000/4"]:
        expect(await bench.execute(bench.insert(route(R4, text))), cm.ST_OK)
    record = await bench.execute(bench.insert(route(R4, "0000000/7")))
    assert record.result["moves"] >= 2, f"operations {ops_text(record)}"
    log_worst(dut, bench)


@cocotb.test()
async def test_full_table(dut):
    """TABLE_FULL with no operation, a rewrite in a full table, no bank at all"""
    bench = await new_bench(dut, 2)

    expect(await bench.execute(bench.insert(route(R6, "1/1"))), cm.ST_TABLE_FULL)
    expect(await bench.execute(bench.delete(route(R6, "1/1"))), cm.ST_KEY_MISSING)
    expect(await bench.execute(bench.query(route(R6, "1/1"))), cm.ST_KEY_MISSING)

    await bench.assign_banks({bench.layout.num_banks - 1: (R6, 0), 0: (A4, 0)})
    capacity = bench.capacity(R6)
    routes = []
    while len(routes) < capacity:
        candidate = small_route(bench, R6, vrf_choices=(7,))
        if candidate not in routes:
            routes.append(candidate)
    for candidate in routes:
        expect(await bench.execute(bench.insert(candidate)), cm.ST_OK)
    assert bench.pool(R6)[0] == bench.pool(R6)[1]

    while True:
        extra = small_route(bench, R6, vrf_choices=(7,))
        if extra not in routes:
            break
    full = await bench.execute(bench.insert(extra))
    expect(full, cm.ST_TABLE_FULL)
    assert not full.ops

    # The rewrite carries the new next hop and counter id in its one AD_WRITE.
    victim = routes[capacity // 2]
    rewrite = await bench.execute(bench.insert(victim, 0xA5C << cm.AD_DATA_W | 0x5A5A5))
    expect(rewrite, cm.ST_OK)
    assert rewrite.ops == [cm.SOP_AD_WRITE] and rewrite.result["moves"] == 0

    # Pool empty, then refilled
    for candidate in (routes[0], routes[-1], routes[3]):
        expect(await bench.execute(bench.delete(candidate)), cm.ST_OK)
    for candidate in (routes[0], routes[-1], extra):
        expect(await bench.execute(bench.insert(candidate)), cm.ST_OK)
    expect(await bench.execute(bench.insert(routes[3])), cm.ST_TABLE_FULL)
    log_worst(dut, bench)


@cocotb.test()
async def test_key_missing(dut):
    """Deletes and queries of absent keys, near present ones"""
    bench = await new_bench(dut, 3, {0: (R4, 0), 1: (R6, 0)})
    await insert_all(bench, R4, ["1010/4", "10100/5"], vrf=5)
    for text, vrf in (("1010/4", 6), ("101/3", 5), ("10101/5", 5), ("1010/4", 0), ("/0", 5)):
        record = await bench.execute(bench.delete(route(R4, text, vrf)))
        expect(record, cm.ST_KEY_MISSING)
        assert not record.ops
    expect(await bench.execute(bench.delete(route(R6, "1010/4", 5))), cm.ST_KEY_MISSING)
    expect(await bench.execute(bench.query(route(R6, "1010/4", 5))), cm.ST_KEY_MISSING)
    expect(await bench.execute(bench.delete(route(R4, "1010/4", 5))), cm.ST_OK)
    expect(await bench.execute(bench.delete(route(R4, "1010/4", 5))), cm.ST_KEY_MISSING)


@cocotb.test()
async def test_delete_ripples(dut):
    """Deletes above and below the pool, next to it and with ripples"""
    bench = await new_bench(dut, 4, {0: (R4, 0)})
    await insert_all(bench, R4, ["00/2", "01/2", "0/1", "/0", "000/3", "0000/4",
                                 "1/1", "10/2", "11/2", "100/3", "0001/4", "001/3"])
    seen = set()
    for text in ["0001/4", "00/2", "/0", "10/2", "0/1", "1/1", "000/3", "01/2",
                 "0000/4", "11/2", "100/3", "001/3"]:
        victim = route(R4, text)
        position = bench.position_of(victim)
        pool_first, pool_end = bench.pool(R4)
        record = await bench.execute(bench.delete(victim))
        expect(record, cm.ST_OK)
        side = "above" if position < pool_first else "below"
        edge = position == pool_first - 1 or position == pool_end
        ripple = record.result["moves"] - record.hops
        seen.add((side, "edge" if edge else "ripple" if ripple else "none"))
        assert kinds(record)[0] == "INVALIDATE" and record.expected[0].commit
    dut._log.info("delete kinds %s", sorted(seen))
    assert ("above", "ripple") in seen and ("below", "ripple") in seen
    assert ("above", "edge") in seen or ("below", "edge") in seen
    bench.check_used()


@cocotb.test()
async def test_r8_hop(dut):
    """A chain of five, delete the two shortest: one restore hop within the bound"""
    bench = await new_bench(dut, 5, {0: (R4, 0)})
    await insert_all(bench, R4, R8_CHAIN)
    expect(await bench.execute(bench.delete(route(R4, "0/1"))), cm.ST_OK)
    record = await bench.execute(bench.delete(route(R4, "00/2")))
    expect(record, cm.ST_OK)
    assert record.hops == 1 and record.result["moves"] == 1, f"operations {ops_text(record)}"
    assert kinds(record) == ["INVALIDATE", "MOVE", "INVALIDATE"]
    pool_first, pool_end = bench.pool(R4)
    assert bench.position_of(route(R4, "000/3")) == pool_end


@cocotb.test()
async def test_t2_no_stale_copy(dut):
    """A ripple and a hop into the slot the ripple just freed, no stale copy left"""
    bench = await new_bench(dut, 6, {1: (R6, 0)})
    await insert_all(bench, R6, T2_INSERTS, vrf=9)
    expect(await bench.execute(bench.delete(route(R6, "0000/4", 9))), cm.ST_OK)
    await insert_all(bench, R6, ["1/1"], vrf=9)
    record = await bench.execute(bench.delete(route(R6, "00000/5", 9)))
    expect(record, cm.ST_OK)
    assert kinds(record) == ["INVALIDATE", "MOVE", "INVALIDATE", "MOVE", "INVALIDATE"], \
        f"operations {ops_text(record)}"
    assert record.hops == 1 and record.result["moves"] == 2
    assert record.expected[3].dst == record.expected[2].dst
    for text in ["0/1", "000/3", "00/2", "1/1"]:
        bench.position_of(route(R6, text, 9))


@cocotb.test()
async def test_prefix_lengths(dut):
    """/0 and the longest prefixes of both tables, first and last VRF"""
    bench = await new_bench(dut, 7)
    last = bench.layout.num_banks - 1
    await bench.assign_banks({0: (R4, 0), last: (R6, 0)})
    ones32 = (1 << 32) - 1
    ones128 = (1 << 128) - 1
    names = [
        cm.RouteName(R4, 0, 0, 0), cm.RouteName(R4, 0, ones32, 32), cm.RouteName(R4, 0, 0, 32),
        cm.RouteName(R4, 4095, 0, 0), cm.RouteName(R4, 4095, ones32, 32),
        cm.RouteName(R4, 4095, ones32 >> 1, 31), cm.RouteName(R4, 0, 1, 1),
        cm.RouteName(R6, 0, 0, 0), cm.RouteName(R6, 0, ones128, 128), cm.RouteName(R6, 0, 0, 128),
        cm.RouteName(R6, 4095, 0, 0), cm.RouteName(R6, 4095, ones128, 128),
        cm.RouteName(R6, 4095, ones128 >> 64, 64), cm.RouteName(R6, 4095, ones128 >> 1, 127),
        cm.RouteName(R6, 0, 1 << 127, 128),
    ]
    for name in names:
        expect(await bench.execute(bench.insert(name)), cm.ST_OK)
    for name in names:
        record = await bench.execute(bench.query(name))
        expect(record, cm.ST_OK)
    for name in names[::2] + names[1::2]:
        expect(await bench.execute(bench.delete(name)), cm.ST_OK)
    bench.check_used()


@cocotb.test()
async def test_both_tables(dut):
    """R4 and R6 in one run, sharing the node store"""
    bench = await new_bench(dut, 8)
    last = bench.layout.num_banks - 1
    await bench.assign_banks({last: (R4, 0), 0: (R6, 0)})
    same = ["/0", "0/1", "00/2", "000/3", "0000/4", "1/1"]
    for text in same:
        expect(await bench.execute(bench.insert(route(R4, text, 3))), cm.ST_OK)
        expect(await bench.execute(bench.insert(route(R6, text, 3))), cm.ST_OK)
    expect(await bench.execute(bench.delete(route(R4, "00/2", 3))), cm.ST_OK)
    expect(await bench.execute(bench.query(route(R6, "00/2", 3))), cm.ST_OK)
    expect(await bench.execute(bench.query(route(R4, "00/2", 3))), cm.ST_KEY_MISSING)
    rng = bench.rng
    for _ in range(120):
        table = rng.choice([R4, R6])
        live = bench.live(table)
        if live and (rng.random() < 0.35 or len(live) >= bench.capacity(table)):
            await bench.execute(bench.delete(rng.choice(live)))
        else:
            await bench.execute(bench.insert(small_route(bench, table, vrf_choices=(3, 4))))
    for table in (R4, R6):
        for name in bench.live(table):
            expect(await bench.execute(bench.delete(name)), cm.ST_OK)
    bench.check_used()

    # Emptied tables can change banks and fill again
    await bench.assign_banks({0: (R4, 0), last: (R6, 0)})
    for text in same:
        expect(await bench.execute(bench.insert(route(R6, text, 3))), cm.ST_OK)
        expect(await bench.execute(bench.insert(route(R4, text, 3))), cm.ST_OK)
    log_worst(dut, bench)


@cocotb.test()
async def test_hit_query(dut):
    """HIT_QUERY of present and absent routes, hits carried by moves"""
    bench = await new_bench(dut, 9, {0: (R4, 0)})
    bench.hit_rate = 0.0
    await insert_all(bench, R4, ["0/1", "00/2", "1/1"])
    target = route(R4, "00/2")

    record = await bench.execute(bench.query(target))
    expect(record, cm.ST_OK)
    assert record.result["hit"] == 0 and record.ops == [cm.SOP_HIT_QUERY]
    bench.hit_route(target)
    assert (await bench.execute(bench.query(target))).result["hit"] == 1
    assert (await bench.execute(bench.query(target, hit_clear=1))).result["hit"] == 1
    assert (await bench.execute(bench.query(target))).result["hit"] == 0

    # A hit follows the route through Case I moves
    bench.hit_route(target)
    await insert_all(bench, R4, ["000/3", "0000/4", "00000/5"])
    assert (await bench.execute(bench.query(target, hit_clear=1))).result["hit"] == 1

    for text in ("01/2", "10/2", "/0", "000000/6"):
        record = await bench.execute(bench.query(route(R4, text)))
        expect(record, cm.ST_KEY_MISSING)
        assert not record.ops and record.result["hit"] == 0
    expect(await bench.execute(bench.query(route(R4, "00/2", 1))), cm.ST_KEY_MISSING)


@cocotb.test()
async def test_shadow_errors(dut):
    """A failed CHECK before the commit fails the command with no write; a failed hop CHECK skips the hop"""
    bench = await new_bench(dut, 10, {0: (R4, 0)})
    await insert_all(bench, R4, ["0/1", "00/2", "000/3", "1/1", "10/2", "100/3"])

    # Insert Case I, first and last move source
    for index in (0, -1):
        record = await bench.execute(bench.insert(route(R4, "0000/4")), poison=("move", index))
        expect(record, cm.ST_SHADOW_ERROR, bench.layout.detail(record.poison))
        assert record.writes == 0 and set(record.ops) == {cm.SOP_CHECK}
    expect(await bench.execute(bench.query(route(R4, "0000/4"))), cm.ST_KEY_MISSING)
    expect(await bench.execute(bench.insert(route(R4, "0000/4"))), cm.ST_OK)

    # Delete ripple source and pool edge
    victim = route(R4, "1/1")
    trial = await bench.execute(bench.delete(victim))
    expect(trial, cm.ST_OK)
    expect(await bench.execute(bench.insert(victim)), cm.ST_OK)
    for text in ("0000/4", "10/2"):
        victim = route(R4, text)
        position = bench.position_of(victim)
        pool_first, pool_end = bench.pool(R4)
        edge = pool_first - 1 if position < pool_first else pool_end
        if edge == position:
            continue
        record = await bench.execute(bench.delete(victim), poison=("position", edge))
        expect(record, cm.ST_SHADOW_ERROR, bench.layout.detail(record.poison))
        assert record.writes == 0
        expect(await bench.execute(bench.query(victim)), cm.ST_OK)

    # The deleted route's own shadow word, at the pool edge and away from it
    pool_first, pool_end = bench.pool(R4)
    inner = [name for name in bench.live(R4)
             if bench.position_of(name) not in (pool_first - 1, pool_end)]
    for victim in (bench.route_at(R4, pool_first - 1), bench.route_at(R4, pool_end), inner[0]):
        record = await bench.execute(bench.delete(victim), poison="own")
        expect(record, cm.ST_OK)
        expect(await bench.execute(bench.query(victim)), cm.ST_KEY_MISSING)

    # Hop CHECK of the R8 case
    await bench.reset()
    await bench.assign_banks({0: (R4, 0)})
    await insert_all(bench, R4, R8_CHAIN)
    expect(await bench.execute(bench.delete(route(R4, "0/1"))), cm.ST_OK)
    record = await bench.execute(bench.delete(route(R4, "00/2")), poison="hop")
    expect(record, cm.ST_OK, bench.layout.detail(record.poison))
    assert record.result["moves"] == 0 and kinds(record) == ["INVALIDATE"]
    assert record.ops.count(cm.SOP_CHECK) >= 1
    for text in ["000/3", "0000/4", "00000/5"]:
        expect(await bench.execute(bench.query(route(R4, text))), cm.ST_OK)
    await insert_all(bench, R4, ["0/1", "00/2"])


# RANDOM


async def random_stream(dut, seed, commands, assignment, vrf_choices=(0, 1), fill=0.95, poison_rate=0.03,
                        slow=False):
    bench = await new_bench(dut, seed, assignment)
    rng = bench.rng
    if slow:
        bench.ready_rate = 0.4
        bench.resp_delay = (1, 24)
    tables = [table for table in (R4, R6) if bench.capacity(table)]
    peak = {table: 0.0 for table in tables}
    high = 0
    for _ in range(commands):
        table = rng.choice(tables)
        live = bench.live(table)
        occupancy = len(live) / bench.capacity(table)
        roll = rng.random()
        if live and roll < 0.04:
            command = bench.query(rng.choice(live), rng.getrandbits(1))
        elif live and roll < 0.08:
            command = bench.insert(rng.choice(live))
        elif roll < 0.1:
            command = bench.delete(small_route(bench, table, vrf_choices))
        elif live and rng.random() < (0.25 * occupancy if occupancy < fill else 0.7):
            command = bench.delete(rng.choice(live))
        else:
            command = bench.insert(small_route(bench, table, vrf_choices))
        poison = None
        if command.opcode != cm.OP_HIT_QUERY and rng.random() < poison_rate:
            outcome = bench.preview(command)
            moves = [op for op in outcome.ops if op.kind == "MOVE"] if outcome.status == "OK" else []
            if outcome.hops and rng.random() < 0.5:
                poison = "hop"
            elif len(moves) > outcome.hops:
                poison = ("move", rng.randrange(len(moves) - outcome.hops))
        await bench.execute(command, poison)
        level = len(bench.live(table)) / bench.capacity(table)
        peak[table] = max(peak[table], level)
        high += level >= 0.9
    dut._log.info("seed %d: peak fill %s, %d commands at 90%% or more", seed,
                  {cm.TABLE_NAMES[t]: round(v, 3) for t, v in peak.items()}, high)
    log_worst(dut, bench)
    return bench


@cocotb.test()
async def test_random_r4(dut):
    """Random commands on one R4 bank, 8-bit prefix sets"""
    bench = await random_stream(dut, 21, 900, {0: (R4, 0)})
    assert bench.stats["insert"] > 100 and bench.stats["delete"] > 100
    assert bench.stats["status_4"] > 0, "no SHADOW_ERROR seen"


@cocotb.test()
async def test_random_both(dut):
    """Random commands on R4 and R6, two VRFs, ranks permuted"""
    last = bench_banks(dut) - 1
    assignment = {last: (R4, 0), 0: (R6, 0)}
    if last >= 3:
        assignment = {last: (R4, 1), 2: (R4, 0), 0: (R6, 0), 1: (A4, 0)}
    bench = await random_stream(dut, 22, 900, assignment)
    assert bench.stats["insert"] > 100


@cocotb.test()
async def test_random_slow_writer(dut):
    """Random commands with a writer that takes and answers operations late"""
    bench = await random_stream(dut, 24, 400, {1: (R4, 0), 0: (R6, 0)}, slow=True, poison_rate=0.05)
    assert bench.stats["insert"] > 50


@cocotb.test()
async def test_random_one_vrf_deep(dut):
    """Random commands with one VRF and a 6-bit space, so most routes share chains"""
    bench = await new_bench(dut, 23, {0: (R6, 0)})
    rng = bench.rng
    for _ in range(500):
        live = bench.live(R6)
        if live and (rng.random() < len(live) / 40 or len(live) >= bench.capacity(R6)):
            await bench.execute(bench.delete(rng.choice(live)))
        else:
            length = min(6, int(rng.triangular(0, 7, 6)))
            await bench.execute(bench.insert(cm.RouteName(R6, 2, rng.getrandbits(length) if length else 0, length)))
    log_worst(dut, bench)


# FILL AND FLAP


@cocotb.test()
async def test_fill_orders(dut):
    """A small table filled to every slot in three orders"""
    bench = await new_bench(dut, 31)
    await bench.assign_banks({0: (R6, 0)})
    capacity = bench.capacity(R6)
    names = []
    while len(names) < capacity:
        candidate = small_route(bench, R6, vrf_choices=(1,))
        if candidate not in names:
            names.append(candidate)
    orders = {
        "random": list(names),
        "shortest first": sorted(names, key=lambda name: (name.length, name.bits)),
        "longest first": sorted(names, key=lambda name: (-name.length, name.bits)),
    }
    for order, sequence in orders.items():
        for name in sequence:
            expect(await bench.execute(bench.insert(name)), cm.ST_OK)
        pool_first, pool_end = bench.pool(R6)
        assert pool_first == pool_end, f"{order}: pool [{pool_first}, {pool_end}) left"
        expect(await bench.execute(bench.insert(cm.RouteName(R6, 2, 0, 0))), cm.ST_TABLE_FULL)
        dut._log.info("%s: %d routes, moves %s", order, capacity, dict(bench.stats))
        for name in reversed(sequence) if order == "random" else sequence:
            expect(await bench.execute(bench.delete(name)), cm.ST_OK)
        bench.check_used()
    log_worst(dut, bench)


@cocotb.test()
async def test_route_flap(dut):
    """A table held at 95% while routes flap"""
    bench = await new_bench(dut, 32, {0: (R4, 0)})
    bench.ready_rate = 1.0
    capacity = bench.capacity(R4)
    target = int(capacity * 0.95)
    while len(bench.live(R4)) < target:
        await bench.execute(bench.insert(small_route(bench, R4, vrf_choices=(0,))))
    rng = bench.rng
    flappers = rng.sample(bench.live(R4), 6)
    for _ in range(60):
        for name in flappers:
            expect(await bench.execute(bench.delete(name)), cm.ST_OK)
        for name in flappers:
            expect(await bench.execute(bench.insert(name)), cm.ST_OK)
        if rng.random() < 0.3:
            expect(await bench.execute(bench.insert(rng.choice(flappers))), cm.ST_OK)
    assert len(bench.live(R4)) >= target
    log_worst(dut, bench)


@cocotb.test()
async def test_hop_stream(dut):
    """Chains of five to seven in many VRFs, deleted from the root end, so hops come often"""
    bench = await new_bench(dut, 33, {0: (R4, 0)})
    rng = bench.rng
    for vrf in range(40):
        stem = rng.getrandbits(8)
        depth = rng.randint(5, 7)
        chain = [cm.RouteName(R4, vrf, stem >> (8 - length), length) for length in range(1, depth + 1)]
        order = list(chain)
        rng.shuffle(order)
        for name in order:
            await bench.execute(bench.insert(name))
        for name in chain[:rng.randint(2, depth - 1)]:
            await bench.execute(bench.delete(name), "hop" if rng.random() < 0.1 and bench.preview(
                bench.delete(name)).hops else None)
        if len(bench.live(R4)) > 0.8 * bench.capacity(R4):
            for name in rng.sample(bench.live(R4), len(bench.live(R4)) // 2):
                await bench.execute(bench.delete(name))
    log_worst(dut, bench)
    assert bench.stats["hops"] >= 5, f"only {bench.stats['hops']} hops"


@cocotb.test()
async def test_empty_table_banks(dut):
    """Bank changes of empty route tables move only the pool end, and a reset in a command forgets every route"""
    bench = await new_bench(dut, 34)
    num_banks = bench.layout.num_banks
    last = num_banks - 1
    await bench.assign_banks({last: (R4, 0)})
    await insert_all(bench, R4, R8_CHAIN, vrf=1)
    for text in R8_CHAIN:
        expect(await bench.execute(bench.delete(route(R4, text, 1))), cm.ST_OK)

    # Grow to two banks, ranks swapped, map a cycle ahead of the pulse
    await bench.assign_banks({0: (R4, 1), last: (R4, 0), 1 % last: (R6, 0)} if last > 1
                             else {0: (R4, 1), last: (R4, 0)}, same_cycle=False)
    capacity = bench.capacity(R4)
    names = set()
    while len(names) < capacity:
        names.add(small_route(bench, R4, vrf_choices=(0, 1, 2, 3)))
    for name in sorted(names, key=str):
        expect(await bench.execute(bench.insert(name)), cm.ST_OK)
    expect(await bench.execute(bench.insert(cm.RouteName(R4, 9, 0, 0))), cm.ST_TABLE_FULL)
    for name in sorted(names, key=str)[::3]:
        expect(await bench.execute(bench.delete(name)), cm.ST_OK)

    # Reset while a long command runs
    victim = bench.rng.choice(bench.live(R4))
    bench.begin(bench.delete(victim))
    bench.request_state = "new"
    for _ in range(12):
        await FallingEdge(dut.clk)
    await bench.reset()
    await bench.assign_banks({0: (R4, 0)})
    expect(await bench.execute(bench.delete(victim)), cm.ST_KEY_MISSING)
    expect(await bench.execute(bench.query(victim)), cm.ST_KEY_MISSING)
    await insert_all(bench, R4, R8_CHAIN, vrf=1)
    expect(await bench.execute(bench.insert(victim)), cm.ST_OK)


async def churn(bench, table, commands, vrf_choices=(0, 1, 2, 3)):
    rng = bench.rng
    for _ in range(commands):
        live = bench.live(table)
        roll = rng.random()
        if live and roll < 0.3:
            expect(await bench.execute(bench.delete(rng.choice(live))), cm.ST_OK)
        elif live and roll < 0.4:
            expect(await bench.execute(bench.query(rng.choice(live), rng.getrandbits(1))), cm.ST_OK)
        elif len(live) < bench.capacity(table):
            await bench.execute(bench.insert(small_route(bench, table, vrf_choices)))


async def fill_table(bench, table, vrf_choices=(0, 1, 2, 3)):
    """Inserts new routes until every position holds one"""
    while len(bench.live(table)) < bench.capacity(table):
        record = await bench.execute(bench.insert(small_route(bench, table, vrf_choices)))
        assert record.result["status"] == cm.ST_OK
    pool_first, pool_end = bench.pool(table)
    assert pool_first == pool_end, f"full table with pool [{pool_first}, {pool_end})"
    while True:
        extra = small_route(bench, table, vrf_choices)
        if extra not in bench.live(table):
            break
    expect(await bench.execute(bench.insert(extra)), cm.ST_TABLE_FULL)


async def free_a_bank(bench, table):
    """Deletes routes until a bank of the table lies wholly in the pool"""
    rng = bench.rng
    while not bench.empty_banks(table):
        expect(await bench.execute(bench.delete(rng.choice(bench.live(table)))), cm.ST_OK)
    return bench.empty_banks(table)[0]


def both_sides(bench, table):
    pool_first, pool_end = bench.pool(table)
    return pool_first > 0 and pool_end < bench.capacity(table)


@cocotb.test()
async def test_renumber(dut):
    """Banks join and leave route tables that hold routes, and later commands follow the new positions"""
    bench = await new_bench(dut, 38)
    last = bench.layout.num_banks - 1
    await bench.assign_banks({0: (R4, 0)})
    rng = bench.rng

    # One bank with routes on both sides of the pool, then a second bank
    while len(bench.live(R4)) < 0.6 * bench.capacity(R4) or not both_sides(bench, R4):
        assert len(bench.live(R4)) < bench.capacity(R4), "full with every route on one side"
        await bench.execute(bench.insert(small_route(bench, R4, (0, 1, 2, 3))))
    slides = await bench.bank_move(last, R4, rank=rng.choice([0, 1]))
    dut._log.info("grow R4: %d slides, pool %s", slides, bench.pool(R4))
    await churn(bench, R4, 60)
    await fill_table(bench, R4)

    # Shrink to one bank and grow again
    bank = await free_a_bank(bench, R4)
    await bench.bank_move(bank, None)
    await churn(bench, R4, 60)
    while not both_sides(bench, R4) and len(bench.live(R4)) < bench.capacity(R4):
        await bench.execute(bench.insert(small_route(bench, R4, (0, 1, 2, 3))))
    slides = await bench.bank_move(bank, R4, rank=rng.choice([0, 1]))
    dut._log.info("grow R4 again: %d slides, pool %s", slides, bench.pool(R4))
    await churn(bench, R4, 60)
    await fill_table(bench, R4)

    # A bank from R4 to R6 renumbers both tables at one pulse
    bank = await free_a_bank(bench, R4)
    await bench.bank_move(bank, R6)
    await churn(bench, R6, 60)
    await churn(bench, R4, 60)
    await fill_table(bench, R6)
    await fill_table(bench, R4)

    # One table renumbered while the other holds routes
    spare = [bank for bank, entry in enumerate(bench.banks) if not entry.assigned]
    for table, bank in zip((R4, R6), spare):
        await bench.bank_move(bank, table, rank=rng.randrange(3))
        await churn(bench, R4, 40)
        await churn(bench, R6, 40)
    dut._log.info("renumber busy cycles %s, slides %d", bench.scan_cycles, bench.stats["slides"])
    log_worst(dut, bench)


def spread_route(bench, table):
    """Mostly 24-bit leaves, so that the trie nears two nodes a route, and some nested ones"""
    rng = bench.rng
    if rng.random() < 0.15:
        return small_route(bench, table, (0, 1))
    return cm.RouteName(table, rng.randrange(4), rng.getrandbits(24), 24)


async def fill_to(bench, table, share):
    while len(bench.live(table)) < share * bench.capacity(table):
        record = await bench.execute(bench.insert(spread_route(bench, table)))
        assert record.result["status"] == cm.ST_OK


def store_state(bench):
    trie = bench.dut.u_seq.u_trie
    return int(trie.bump_q.value), bench.live_counts()


async def last_node_odd(bench, table):
    """With the free list empty, one new leaf makes the last node handed out one of the
    table's, and a route under a leaf takes one node more if the count is even. The scan's
    last pair then has no second node."""
    trie = bench.dut.u_seq.u_trie
    assert not int(trie.free_valid_q.value)
    while True:
        leaf = spread_route(bench, table)
        if leaf.length == 24 and leaf not in bench.live(table):
            break
    expect(await bench.execute(bench.insert(leaf)), cm.ST_OK)
    bump, _ = store_state(bench)
    if bump % 2 == 0:
        under = cm.RouteName(table, leaf.vrf, leaf.bits << 1, 25)
        expect(await bench.execute(bench.insert(under)), cm.ST_OK)
    bump, _ = store_state(bench)
    record, children = bench.read_node(bump - 1)
    live = record["is_prefix"] or children[1]["valid"]
    assert bump % 2 == 1 and record["table_r6"] == table and live, \
        f"last node {bump - 1} of {bump}: table {record['table_r6']}, live {live}"


@cocotb.test()
async def test_drop(dut):
    """A dropped table gives every node back, leaves the other table as it was, and grows again from no bank"""
    bench = await new_bench(dut, 40)
    num_banks = bench.layout.num_banks
    many = num_banks > 2
    r4_banks = list(range(num_banks * 3 // 4 if many else 1))
    r6_banks = [bank for bank in range(num_banks) if bank not in r4_banks]
    await bench.assign_banks({**{bank: (R4, rank) for rank, bank in enumerate(r4_banks)},
                              **{bank: (R6, rank) for rank, bank in enumerate(r6_banks)}})
    bench.full_check_every = 97 if many else 1
    bench.lookup_rate = 0.2
    rng = bench.rng
    num_nodes = 2 * num_banks * bench.layout.bank_rows

    await fill_to(bench, R6, 0.6)
    await fill_to(bench, R4, 0.9)
    await last_node_odd(bench, R4)
    r4_routes = bench.live(R4)
    r6_before = {name: bench.position_of(name) for name in bench.live(R6)}
    bump_at_drop, live_at_drop = store_state(bench)
    assert live_at_drop[R4] > 0 and live_at_drop[R6] > 0

    # Drop R4. In the release build one of its banks joins R6 at the same pulse.
    if many:
        await bench.bank_move(r4_banks[0], R6, rank=rng.randrange(len(r6_banks) + 1), drop=R4)
        await bench.unmap(R4)
    else:
        cycles = await bench.drop(R4)
        assert cycles >= bump_at_drop, f"scan of {bump_at_drop} nodes busy for {cycles} cycles"
        for name, position in r6_before.items():
            assert bench.position_of(name) == position, f"{name} moved by the drop of R4"
    bench.check_store()
    freed = bench.check_free_list()
    bump, live = store_state(bench)
    assert live[R4] == 0 and live[R6] == live_at_drop[R6] and bump == bump_at_drop
    assert freed >= live_at_drop[R4], f"{freed} free nodes after {live_at_drop[R4]} R4 nodes were dropped"
    assert bench.capacity(R4) == 0 and bench.pool(R4) == (0, 0)
    dut._log.info("drop of R4: %d nodes freed of %d live, free list %d", live_at_drop[R4],
                  live_at_drop[R4] + live_at_drop[R6], freed)

    # R4 holds nothing and has no room
    for name in rng.sample(r4_routes, 3):
        expect(await bench.execute(bench.query(name)), cm.ST_KEY_MISSING)
        expect(await bench.execute(bench.delete(name)), cm.ST_KEY_MISSING)
    full = await bench.execute(bench.insert(r4_routes[0]))
    expect(full, cm.ST_TABLE_FULL)
    assert not full.ops

    # R6 to every slot, on the freed nodes
    for bank in r4_banks[1:] if many else []:
        await bench.bank_move(bank, R6, rank=rng.randrange(len(bench.geometry[R6].banks) + 1))
    await fill_to(bench, R6, 1.0)
    assert bench.pool(R6)[0] == bench.pool(R6)[1]
    bench.check_table(R6, SimpleNamespace(last_move=None), "R6 full", full=True)
    bench.check_store()
    free_left = bench.check_free_list()
    bump, live = store_state(bench)
    taken = live[R6] - live_at_drop[R6]
    dut._log.info("R6 full: %d nodes, bump pointer %d of %d, %d free", live[R6], bump, num_nodes,
                  free_left)
    if many:
        assert bump_at_drop + taken > num_nodes, \
            f"R6 took {taken} nodes with the bump pointer at {bump_at_drop}, so the freed nodes were not needed"
    assert bump - bump_at_drop == max(0, taken - freed), \
        f"bump pointer {bump_at_drop} to {bump} while R6 took {taken} nodes and {freed} were free"

    # R4 grows again from no bank and fills
    if many:
        bank = await free_a_bank(bench, R6)
    else:
        bank = r4_banks[0]
    await bench.bank_move(bank, R4, rank=rng.randrange(2))
    assert bench.pool(R4) == (0, bench.capacity(R4))
    await fill_to(bench, R4, 1.0)
    bench.check_table(R4, SimpleNamespace(last_move=None), "R4 full", full=True)
    bench.check_store()
    bench.check_free_list()

    # Both tables at one pulse, with free nodes spread through the store
    await churn(bench, R4, 40)
    await churn(bench, R6, 40)
    bump, live = store_state(bench)
    assert bump > sum(live), "no free node before the second drop"
    await bench.drop(R4, R6)
    assert bench.check_free_list() == bump and store_state(bench) == (bump, [0, 0])
    await bench.bank_move(bank, R6)
    await fill_to(bench, R6, 0.5)
    bench.check_store()
    bench.check_free_list()
    dut._log.info("renumber busy cycles %s", bench.scan_cycles)
    log_worst(dut, bench)


@cocotb.test()
async def test_skipped_answers(dut):
    """A MOVE that fails in the writer and the skipped answers after it leave the engine's flow as for OK"""
    bench = await new_bench(dut, 39, {1 % bench_banks(dut): (R6, 0)})
    await insert_all(bench, R6, T2_INSERTS, vrf=9)
    expect(await bench.execute(bench.delete(route(R6, "0000/4", 9))), cm.ST_OK)
    await insert_all(bench, R6, ["1/1"], vrf=9)
    record = await bench.execute(bench.delete(route(R6, "00000/5", 9)), squash=0)
    expect(record, cm.ST_OK)
    assert record.hops == 1 and record.result["moves"] == 2
    assert record.ops == [cm.SOP_CHECK, cm.SOP_INVALIDATE, cm.SOP_MOVE, cm.SOP_INVALIDATE, cm.SOP_CHECK,
                          cm.SOP_MOVE, cm.SOP_INVALIDATE], f"operations {record.ops}"

    # An insert whose second move fails
    await bench.reset()
    await bench.assign_banks({0: (R4, 0)})
    for _ in range(2000):
        command = bench.insert(small_route(bench, R4, (0, 1)))
        outcome = bench.preview(command)
        if outcome.status == "OK" and sum(op.kind == "MOVE" for op in outcome.ops) >= 2:
            break
        await bench.execute(command)
    else:
        raise AssertionError("no insert with two moves")
    record = await bench.execute(command, squash=1)
    expect(record, cm.ST_OK)
    assert record.result["moves"] == record.moves and record.ops[-1] == cm.SOP_WRITE
    await bench.reset()


def deep_route(bench, table, vrfs):
    """Lengths 1 to 6 of a 6-bit space, the longest as a full-length route in R6"""
    rng = bench.rng
    length = max(1, min(6, int(rng.triangular(0, 7, 6))))
    bits = rng.getrandbits(length)
    if table == R6 and length == 6 and rng.random() < 0.5:
        bits, length = (bits << 122) | rng.getrandbits(122), 128
    return cm.RouteName(table, rng.randrange(vrfs), bits, length)


@cocotb.test()
async def test_latency_full(dut):
    """Commit latency at 95% full with chains up to six, writer answering in four cycles"""
    bench = await new_bench(dut, 35)
    await bench.assign_banks(paired_banks(bench, R4, R6))
    bench.ready_rate = 1.0
    bench.resp_delay = (4, 4)
    rng = bench.rng
    for table in (R4, R6):
        target = int(0.95 * bench.capacity(table))
        vrfs = max(1, bench.capacity(table) // 32)
        while len(bench.live(table)) < target:
            await bench.execute(bench.insert(deep_route(bench, table, vrfs)))
        for _ in range(100):
            await bench.execute(bench.delete(rng.choice(bench.live(table))))
            while True:
                record = await bench.execute(bench.insert(deep_route(bench, table, vrfs)))
                if record.kind == "insert":
                    break
    log_worst(dut, bench)
    for table in (R4, R6):
        longest = bench.models[table].trie.longest_chain()
        dut._log.info("%s: longest chain %d", cm.TABLE_NAMES[table], longest)
    for name, (cycles, moves, text) in bench.worst.items():
        limit = 256 if name.endswith("R4") else 640
        assert cycles <= limit, f"{text}: commit {cycles} cycles after acceptance, target {limit}"


@cocotb.test()
async def test_node_store_fill(dut):
    """Many short-lived leaves over many banks, so the shared node store nears 2n - 1 nodes"""
    bench = await new_bench(dut, 36)
    num_banks = bench.layout.num_banks
    r4_banks = num_banks if num_banks <= 2 else 4
    await bench.assign_banks({bank: (R4, r4_banks - 1 - bank) for bank in range(r4_banks)})
    bench.ready_rate = 1.0
    bench.lookup_rate = 0.2
    bench.full_check_every = 1 if num_banks <= 2 else 97
    rng = bench.rng
    capacity = bench.capacity(R4)

    def leaf():
        return cm.RouteName(R4, rng.randrange(4), rng.getrandbits(24), 24)

    for rounds in range(3):
        while len(bench.live(R4)) < capacity:
            record = await bench.execute(bench.insert(leaf()))
            assert record.result["status"] == cm.ST_OK
        expect(await bench.execute(bench.insert(leaf())), cm.ST_TABLE_FULL)
        for name in rng.sample(bench.live(R4), capacity // 2):
            expect(await bench.execute(bench.delete(name)), cm.ST_OK)
    for name in bench.live(R4):
        expect(await bench.execute(bench.delete(name)), cm.ST_OK)

    # Both tables at once over every bank
    half = max(1, num_banks // 2)
    await bench.assign_banks({bank: (R4 if bank < half else R6, bank % half) for bank in range(num_banks)}
                             if num_banks <= 2 else
                             {bank: (R4 if bank < 2 else R6, bank % 2) for bank in range(4)})
    for table in (R4, R6):
        while len(bench.live(table)) < bench.capacity(table):
            name = cm.RouteName(table, rng.randrange(4), rng.getrandbits(24), 24)
            await bench.execute(bench.insert(name))
    bench.full_check_every = 1
    for table in (R4, R6):
        for name in bench.live(table)[::2]:
            expect(await bench.execute(bench.delete(name)), cm.ST_OK)
    log_worst(dut, bench)


@cocotb.test()
async def test_deep_trie(dut):
    """One chain of nested routes and a comb of leaves down to the longest prefix"""
    bench = await new_bench(dut, 37)
    await bench.assign_banks(paired_banks(bench, R6, R4))
    rng = bench.rng
    for table in (R6, R4):
        width = cm.ADDR_W[table]
        room = bench.capacity(table) - 1
        step = max(1, -(-(width + 1) // room))
        lengths = list(range(width, -1, -step))
        stem = rng.getrandbits(width)

        # Nested chain in random order
        order = list(lengths)
        rng.shuffle(order)
        for length in order:
            expect(await bench.execute(bench.insert(cm.RouteName(table, 5, stem >> (width - length), length))),
                   cm.ST_OK)
        for length in (lengths[0], lengths[-1]):
            expect(await bench.execute(bench.query(cm.RouteName(table, 5, stem >> (width - length), length))),
                   cm.ST_OK)
        rng.shuffle(order)
        for length in order:
            expect(await bench.execute(bench.delete(cm.RouteName(table, 5, stem >> (width - length), length))),
                   cm.ST_OK)

        # Comb: one leaf off every level of a spine of branch nodes, deepest first
        comb = [cm.RouteName(table, 6, 1, length) for length in lengths if length > 0]
        for name in reversed(comb):
            expect(await bench.execute(bench.insert(name)), cm.ST_OK)
        expect(await bench.execute(bench.query(comb[0])), cm.ST_OK)
        for name in comb:
            expect(await bench.execute(bench.delete(name)), cm.ST_OK)
        for name in comb:
            expect(await bench.execute(bench.insert(name)), cm.ST_OK)
        for name in reversed(comb):
            expect(await bench.execute(bench.delete(name)), cm.ST_OK)
    bench.check_used()
    log_worst(dut, bench)
