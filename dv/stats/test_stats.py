import random

import cocotb

from stats_bench import ACCEPT_TO_STATS, PKT_LEN_MAX, BenchError, StatsBench

KINDS = (0, 1)
OPS = ("read", "clear", "clear_kind")


def random_length(rng):
    pick = rng.random()
    if pick < 0.05:
        return 0
    if pick < 0.1:
        return PKT_LEN_MAX
    return rng.randrange(PKT_LEN_MAX + 1)


def lookup_source(rng, ids_of_kind, win_rate=0.85):
    """Lookups whose winners take their ids from ids_of_kind(kind)."""
    def source():
        win = 0
        ids = [0, 0]
        for kind in KINDS:
            if rng.random() < win_rate:
                win |= 1 << kind
            ids[kind] = ids_of_kind(kind)
        return win, ids, random_length(rng)
    return source


def full_id(rng, bench, index):
    """A 12-bit id whose counter index is index; the bits above it are free."""
    return (rng.randrange(1 << 12) & ~(bench.num_ids - 1)) | index


def random_request(rng, bench, ids, op_weights=(5, 4, 1)):
    op = rng.choices(OPS, weights=op_weights)[0]
    bench.request(rng.choice(KINDS), rng.choice(ids), op)


def expect_counts(bench):
    """Every counter read ends up checked against the model."""
    bench.report()
    if bench.stats["responses"] == 0:
        raise BenchError("no response was checked")


@cocotb.test()
async def test_smoke(dut):
    """Counts of a few ids, a read in the first cycle after reset, a read
    with clear and a clear of the kind."""
    rng = random.Random(11)
    bench = StatsBench(dut, rng)
    await bench.start()
    bench.request(0, 3, "read")
    await bench.drain()
    ids = [1, 2, 5]
    bench.lookup_source = lookup_source(rng, lambda kind: rng.choice(ids))
    await bench.run(100)
    for counter_id in ids:
        for kind in KINDS:
            bench.request(kind, counter_id, "read")
            await bench.drain()
    bench.request(0, 2, "clear")
    bench.request(0, 2, "read")
    bench.request(1, 5, "clear_kind")
    bench.request(1, 5, "read")
    await bench.drain()
    bench.lookup_source = None
    await bench.run(20)
    for kind in KINDS:
        bench.request(kind, 1, "read")
    await bench.drain()
    expect_counts(bench)


async def traffic(bench, rng, cycles, ids, request_rate=0.2, op_weights=(5, 4, 1)):
    for _ in range(cycles):
        if not bench.queued and not bench.busy() and rng.random() < request_rate:
            random_request(rng, bench, ids, op_weights)
        await bench.step()
    await bench.drain()


@cocotb.test()
async def test_hot_id(dut):
    """One id won in every cycle by both kinds, with reads, reads with clear
    and clears of the kind at every distance."""
    rng = random.Random(12)
    bench = StatsBench(dut, rng)
    await bench.start()
    hot = full_id(rng, bench, 3 % bench.num_ids)
    bench.accept_rate = 1.0
    bench.lookup_source = lookup_source(rng, lambda kind: hot, win_rate=1.0)
    await traffic(bench, rng, 1500, [hot], request_rate=0.5)
    bench.lookup_source = lookup_source(rng, lambda kind: hot, win_rate=0.7)
    bench.accept_rate = 0.8
    await traffic(bench, rng, 1500, [hot, hot ^ 1], request_rate=0.5)
    expect_counts(bench)
    bench.require("update after 1", "update after a killed entry", "read beside its update",
                  "clear beside its update", "clear kills at 0", "clear kills at 1", "clear kills at 2",
                  "clear_kind kills at 2")


@cocotb.test()
async def test_alternating_ids(dut):
    """Two ids in turn, and ids that differ only above the counter index."""
    rng = random.Random(13)
    bench = StatsBench(dut, rng)
    await bench.start()
    pair = [full_id(rng, bench, 1), full_id(rng, bench, 6 % bench.num_ids)]
    turn = [0]

    def alternate(kind):
        if kind == 0:
            turn[0] ^= 1
        return pair[turn[0]] if kind == 0 else pair[turn[0] ^ 1]

    bench.accept_rate = 1.0
    bench.lookup_source = lookup_source(rng, alternate, win_rate=0.95)
    aliases = pair + [full_id(rng, bench, 1), full_id(rng, bench, 6 % bench.num_ids)]
    await traffic(bench, rng, 3000, aliases, request_rate=0.4)
    expect_counts(bench)
    bench.require("update after 2", "read after 1", "read after 2", "clear after 2")


@cocotb.test()
async def test_random_traffic(dut):
    """Random ids and gaps, completions that make requests wait."""
    rng = random.Random(14)
    bench = StatsBench(dut, rng)
    await bench.start()
    span = min(bench.num_ids, 16)
    ids = [full_id(rng, bench, rng.randrange(bench.num_ids)) for _ in range(span)]
    bench.lookup_source = lookup_source(rng, lambda kind: rng.choice(ids), win_rate=0.6)
    bench.cpl_rate = 0.1
    for rate in (0.95, 0.5, 0.1):
        bench.accept_rate = rate
        await traffic(bench, rng, 1500, ids, request_rate=0.3)
    if bench.stats["waited"] == 0:
        raise BenchError("no request waited for its boundary")
    expect_counts(bench)


@cocotb.test()
async def test_injected_errors(dut):
    """Single and double errors in either copy and both, planted in the
    counters that updates, the walk and host reads meet."""
    rng = random.Random(15)
    bench = StatsBench(dut, rng)
    await bench.start()
    ids = [full_id(rng, bench, index % bench.num_ids) for index in (0, 1, 2, 5)]
    bench.lookup_source = lookup_source(rng, lambda kind: rng.choice(ids), win_rate=0.5)
    bench.cpl_rate = 0.05
    for rate in (0.3, 0.9, 0.0):
        bench.accept_rate = rate
        for _ in range(1500):
            if bench.inject is None or bench.inject["flips"] == 0:
                if rng.random() < 0.05:
                    bench.arm(rng.randrange(1, 4), rng.randrange(4), rng.choice(KINDS), rng.choice(ids))
            if not bench.queued and not bench.busy() and rng.random() < 0.3:
                random_request(rng, bench, ids, (6, 6, 1))
            await bench.step()
        await bench.drain()
    expect_counts(bench)
    for name in ("errors", "uncorrectable", "inject_used"):
        if bench.stats[name] == 0:
            raise BenchError(f"no {name} seen: {bench.stats}")
    bench.require("update from copy 1 corrected", "update from copy 2", "update uncorrectable")
    # The walk comes back to a planted error in a short run only at the proof size
    if bench.num_ids <= 8:
        bench.require("walk from copy 1 corrected", "walk uncorrectable")


@cocotb.test()
async def test_reset_in_traffic(dut):
    """Resets at random moments drop everything in flight; a request right
    after reset returns zeros."""
    rng = random.Random(16)
    bench = StatsBench(dut, rng)
    await bench.start()
    ids = [full_id(rng, bench, index % bench.num_ids) for index in (0, 3, 4)]
    bench.lookup_source = lookup_source(rng, lambda kind: rng.choice(ids), win_rate=0.8)
    bench.cpl_rate = 0.05
    for _ in range(12):
        for _ in range(rng.randrange(5, 200)):
            if bench.inject is None or bench.inject["flips"] == 0:
                if rng.random() < 0.03:
                    bench.arm(rng.randrange(1, 4), rng.randrange(4), rng.choice(KINDS), rng.choice(ids))
            if not bench.queued and not bench.busy() and rng.random() < 0.3:
                random_request(rng, bench, ids)
            await bench.step()
        await bench.reset(rng.randrange(1, 4))
        random_request(rng, bench, ids)
    await bench.drain()
    expect_counts(bench)


@cocotb.test()
async def test_clear_meets_updates(dut):
    """A host request of one counter with updates of it planned in the three
    cycles before and after its entry, often right after an error planted in
    its copies. Updates of another counter keep the walk away meanwhile."""
    rng = random.Random(17)
    bench = StatsBench(dut, rng)
    await bench.start()
    await bench.run(2 * ACCEPT_TO_STATS)
    for trial in range(300):
        kind = rng.choice(KINDS)
        index = rng.randrange(bench.num_ids)
        counter_id = full_id(rng, bench, index)
        other_id = full_id(rng, bench, (index + rng.randrange(1, bench.num_ids)) % bench.num_ids)
        ids = [full_id(rng, bench, rng.randrange(bench.num_ids)) for _ in KINDS]

        def plan(cycle, win, target=counter_id):
            planned = list(ids)
            planned[kind] = target
            bench.schedule[cycle] = (win, planned, random_length(rng))

        for offset in range(rng.randrange(0, 6)):
            plan(bench.cycle + offset, 1 << kind)
        await bench.run(6)

        # One write of the counter takes the error, three cycles after its
        # update
        plant = rng.random() < 0.7
        if plant:
            plan(bench.cycle, 1 << kind)
            for offset in range(1, 12):
                plan(bench.cycle + offset, 1 << kind, other_id)
            await bench.run(3)
            bench.arm(rng.choice((1, 2, 2)), rng.choice((1, 2, 2, 3)), kind, counter_id)

        # The request enters in the cycle after its own
        entry = bench.cycle + 3 + rng.randrange(0, 3)
        for distance in range(-3, 4):
            if rng.random() < (0.35 if distance < 0 else 0.7):
                plan(entry + distance, rng.choice((1 << kind, 3)))
        await bench.run(entry - 1 - bench.cycle)
        bench.request(kind, counter_id, rng.choices(OPS, weights=(2, 5, 1))[0])
        await bench.run(8)
        bench.schedule.clear()
        bench.request(kind, counter_id, "read")
        await bench.drain()
    expect_counts(bench)
    bench.require("clear uncorrectable", "update after a read with clear that failed", "clear kills at 0", "clear kills at 1", "clear kills at 2",
                  "clear_kind kills at 0", "clear_kind kills at 1", "clear_kind kills at 2")
