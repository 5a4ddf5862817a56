import random

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge
from writer_bench import PACE_OPS, PACE_WINDOW, PORTS, WriterBench
from writer_model import (
    AD_W,
    INJECT_BITS,
    MAX_GROUP,
    SOP_AD_WRITE,
    SOP_CHECK,
    SOP_HIT_QUERY,
    SOP_INVALIDATE,
    SOP_MOVE,
    OP_NAMES,
    SOP_OK,
    SOP_REFRESH,
    SOP_SHADOW_ERR,
    SOP_SHADOW_FIX,
    SOP_SKIPPED,
    SOP_WRITE,
    Inject,
    Op,
)

RANDOM_OPS = 1000
ISOLATED = 8  # engine gap after which the last operation has committed


def at(cfg, bank, row):
    # Directed slots wrap so that the same tests run on the smaller builds
    return cfg.slot(bank % cfg.num_banks, row % cfg.bank_rows)


def entry(bench, dst, width_log2, ad=None, owner=None, valid=None, retire_to=None):
    """A WRITE of random ternary data into the group at dst."""
    cfg = bench.cfg
    rng = bench.rng
    mask = (1 << cfg.row_w) - 1
    care = [rng.getrandbits(cfg.row_w) for _ in range(MAX_GROUP)]
    value = [rng.getrandbits(cfg.row_w) & care[lane] for lane in range(MAX_GROUP)]
    rows = 1 << width_log2
    op = Op(
        SOP_WRITE,
        dst=dst,
        width_log2=width_log2,
        valid=(valid if valid is not None else [1] * rows) + [0] * (MAX_GROUP - rows),
        x=[value[lane] & care[lane] & mask for lane in range(MAX_GROUP)],
        y=[~value[lane] & care[lane] & mask for lane in range(MAX_GROUP)],
        ad=rng.getrandbits(AD_W) if ad is None else ad,
        owner=rng.getrandbits(13) if owner is None else owner,
    )
    if retire_to is not None:
        op.retire_moved = 1
        op.moved_to = retire_to
    return op


def rewrite(bench, dst, width_log2, ad=None):
    """An AD_WRITE that carries the whole group, as the route engine sends it."""
    op = entry(bench, dst, width_log2, ad=ad)
    op.kind = SOP_AD_WRITE
    return op


def move(src, dst, width_log2, retire_to=None):
    op = Op(SOP_MOVE, dst=dst, src=src, width_log2=width_log2)
    if retire_to is not None:
        op.retire_moved = 1
        op.moved_to = retire_to
    return op


def set_tables(bench, tables):
    for bank, table in enumerate(tables[: bench.cfg.num_banks]):
        bench.bank_map[bank] = {"assigned": 1, "table_id": table, "rank": 0}


def inject_on(bench, index, inject):
    """Set an injection right after the index-th accepted request."""

    def after(accept):
        if len(bench.accepts) - 1 == index:
            return inject
        return None

    bench.inject_after_accept = after


def raise_on_accept(bench, trigger, requests):
    """Raise maintenance requests a few cycles after an accepted engine op."""

    def hook(accept):
        if accept.source == "engine" and trigger(accept):
            for delay, port, slot in requests(accept):
                bench.request(port, slot, accept.cycle + delay)

    bench.accept_hooks.append(hook)


# INITIALIZATION
@cocotb.test()
async def init_sweep_and_no_early_service(dut):
    """Every request is held from the first cycle after reset until init done."""
    bench = WriterBench(dut, seed=11)
    cfg = bench.cfg
    bench.search = lambda cycle: cycle % 3 == 0
    bench.send(entry(bench, at(cfg, 0, 0), 0), Op(SOP_CHECK, src=at(cfg, 0, 0)))
    bench.request("adram", at(cfg, cfg.num_banks - 1, 5))
    bench.request("scrub_refresh", at(cfg, 0, 0))
    bench.request("scrub_fix", at(cfg, 1, 7))
    await bench.start()
    await bench.drain()
    bench.check()
    assert bench.init_done_cycle - bench.release_cycle <= cfg.num_quads + 2
    dut._log.info(f"initialization took {bench.init_done_cycle - bench.release_cycle} cycles")


# EVERY OPERATION
@cocotb.test()
async def every_operation(dut):
    bench = WriterBench(dut, seed=12)
    cfg = bench.cfg
    last = cfg.num_banks - 1
    set_tables(bench, [0, 1, 2, 3] * (cfg.num_banks // 4 + 1))
    bench.search = lambda cycle: (cycle * 7) % 5 < 2
    a = at(cfg, 0, 8)
    b = at(cfg, 0, 12)
    wide = at(cfg, 3, cfg.bank_rows - 4)
    bench.send(
        entry(bench, a, 0),
        entry(bench, at(cfg, 1, 2), 1, valid=[1, 0]),
        entry(bench, wide, 2),
        move(a, b, 0),
        move(wide, at(cfg, last, 0), 2, retire_to=at(cfg, 2, 0)),
        entry(bench, a, 0, retire_to=b),
        rewrite(bench, at(cfg, 1, 2), 1, ad=0xABCDE),
        move(at(cfg, 1, 2), at(cfg, 1, 6), 1),
        Op(SOP_CHECK, src=wide, width_log2=2),
        Op(SOP_INVALIDATE, dst=wide, width_log2=2),
        Op(SOP_INVALIDATE, dst=b, width_log2=0, retire_moved=1, moved_to=a),
        Op(SOP_HIT_QUERY, dst=a, hit_clear=1),
        Op(SOP_HIT_QUERY, dst=b, hit_clear=0),
        move(at(cfg, 5, 40), at(cfg, 6, 40), 2),
    )
    bench.hit_bit = lambda cycle: cycle % 2
    await bench.start()
    await bench.drain()
    bench.request("adram", at(cfg, 1, 3))
    bench.request("adram", at(cfg, 3, cfg.bank_rows - 3))
    bench.request("scrub_refresh", at(cfg, 0, 8))
    bench.request("scrub_fix", a)
    await bench.drain()
    bench.check()
    kinds = {kind for kind, _, _ in bench.effect_cycles}
    assert {SOP_WRITE, SOP_MOVE, SOP_INVALIDATE, SOP_AD_WRITE, SOP_CHECK, SOP_HIT_QUERY} <= kinds


# STAMPS
@cocotb.test()
async def stamp_against_search_collisions(dut):
    """Search pulses land before, in and after the bank-write cycle."""
    bench = WriterBench(dut, seed=13)
    cfg = bench.cfg
    offsets = list(range(10))

    def schedule(accept):
        if accept.source == "engine":
            index = sum(1 for item in bench.accepts if item.source == "engine") - 1
            bench.search_extra.add(accept.cycle + offsets[index % len(offsets)])
            bench.search_extra.add(accept.cycle + offsets[(index * 3 + 1) % len(offsets)])

    bench.accept_hooks.append(schedule)
    ops = []
    for index in range(60):
        slot = at(cfg, index % cfg.num_banks, (index * 4) % cfg.bank_rows)
        ops.append(entry(bench, slot, index % 3))
        ops.append(move(slot, at(cfg, (index + 1) % cfg.num_banks, 0), index % 3))
        if index % 5 == 0:
            ops.append(Op(SOP_CHECK, src=slot, width_log2=index % 3))
            ops.append(rewrite(bench, slot, index % 3, ad=index))
            ops.append(Op(SOP_HIT_QUERY, dst=slot))
    bench.send(*ops)
    await bench.start()
    await bench.drain()

    # Every pattern of steady searching
    for pattern in [lambda cycle: 1, lambda cycle: 0, lambda cycle: cycle % 2, lambda cycle: cycle % 3 == 1]:
        bench.search = pattern
        bench.send(entry(bench, at(cfg, 2, 16), 2), move(at(cfg, 2, 16), at(cfg, 2, 20), 2),
                   Op(SOP_HIT_QUERY, dst=at(cfg, 2, 20)), rewrite(bench, at(cfg, 2, 20), 2, ad=7))
        await bench.drain()
    bench.check()

    searched = {cycle for cycle in range(2, bench.cycle + 1) if bench.searches(cycle) != bench.searches(cycle - 1)}
    seen = {offset: 0 for offset in (-1, 0, 1)}
    for _, effect_cycle, bank_cycle in bench.effect_cycles:
        if bank_cycle is None:
            continue
        for offset in seen:
            if bank_cycle + offset in searched:
                seen[offset] += 1
    dut._log.info(f"bank writes with a search at offset -1, 0, +1: {seen}")
    assert all(seen.values()), f"a search offset was never met: {seen}"


# REFRESH AND SHADOW FIX RACING MOVES
@cocotb.test()
async def refresh_racing_move_chain(dut):
    """Refreshes of a slot arrive while entries are moved into and out of it."""
    bench = WriterBench(dut, seed=14)
    cfg = bench.cfg
    set_tables(bench, [1] * cfg.num_banks)  # pairs
    slots = [at(cfg, 4, row) for row in range(0, 16, 2)]
    target = slots[3]
    ops = [entry(bench, slot, 1) for slot in slots[:6]]
    for step in range(20):
        # Out of the target, then into it from a neighbour, then back
        free = slots[6 + step % 2]
        ops.append(move(target, free, 1))
        ops.append(move(slots[step % 3], target, 1, retire_to=free))
        ops.append(move(free, slots[step % 3], 1, retire_to=target))
    bench.send(*ops)

    def requests(accept):
        delay = accept.cycle % 5
        return [(delay, "adram", target + (accept.cycle % 2)), (delay + 2, "scrub_refresh", target)]

    raise_on_accept(bench, lambda accept: accept.op.kind == SOP_MOVE, requests)
    bench.search = lambda cycle: cycle % 4 != 0
    await bench.start()
    await bench.drain()
    bench.check()
    refreshes = sum(1 for accept in bench.accepts if accept.source != "engine")
    assert refreshes >= 60, f"only {refreshes} refreshes ran"


@cocotb.test()
async def shadow_fix_racing_move(dut):
    """A shadow fix of a word with one flipped bit races moves through it."""
    bench = WriterBench(dut, seed=15)
    cfg = bench.cfg
    set_tables(bench, [0] * cfg.num_banks)
    spot = at(cfg, 7, 33)
    spare = at(cfg, 7, 34)
    other = at(cfg, 7, 35)
    ops = [entry(bench, spot, 0), entry(bench, other, 0)]
    for step in range(12):
        ops.append(move(spot, spare, 0))
        ops.append(move(other, spot, 0, retire_to=spare))
        ops.append(move(spare, other, 0))
    bench.send(*ops)

    # A single flipped bit in the word at the spot before each chain step
    def after(accept):
        if accept.source == "engine" and accept.op.kind in (SOP_WRITE, SOP_MOVE) and accept.op.dst == spot:
            return Inject(shadow=1)
        return None

    bench.inject_after_accept = after
    raise_on_accept(bench, lambda accept: accept.op.dst in (spot, spare),
                    lambda accept: [(accept.cycle % 4, "scrub_fix", spot)])
    await bench.start()
    await bench.drain()
    bench.request("adram", spot)
    await bench.drain()
    bench.check()
    fixes = len(bench.shadow_fixes)
    dut._log.info(f"{fixes} shadow words written back")
    assert fixes > 0


@cocotb.test()
async def shadow_fix_whole_quad(dut):
    """A shadow fix corrects every word of its quad, around any uncorrectable word."""
    bench = WriterBench(dut, seed=21)
    cfg = bench.cfg
    rng = bench.rng
    set_tables(bench, [0] * cfg.num_banks)
    first = at(cfg, 8, 56)
    second = at(cfg, 8, 60)
    bench.send(*[entry(bench, first + row, 0) for row in range(MAX_GROUP)],
               *[entry(bench, second + row, 0) for row in range(MAX_GROUP)])
    await bench.start()
    await bench.drain()

    # Upsets of one word land in separate cycles, so each sees the last.
    async def flip(slot, count=1):
        for bit in rng.sample(range(INJECT_BITS, cfg.shadow_code_w), count):
            bench.upset(slot, bit)
            await bench.run(1)

    # One flip in three words, fixed by one request
    for row in (1, 2, 3):
        await flip(first + row)
    await bench.run(2)
    bench.request("scrub_fix", first)
    await bench.drain()
    assert len(bench.shadow_fixes) == 1, f"{len(bench.shadow_fixes)} fixed pulses for one quad"

    # Each word takes one more flip and still checks clean
    for row in (1, 2, 3):
        await flip(first + row)
    await bench.run(2)
    bench.send(*[Op(SOP_CHECK, src=first + row) for row in range(MAX_GROUP)])
    await bench.drain()
    assert [event.value["status"] for event in bench.responses[-MAX_GROUP:]] == [SOP_OK] * MAX_GROUP

    # A correctable and an uncorrectable word in one quad: the correctable
    # one is written back around the other, which stays as it was
    await flip(second)
    await flip(second + 2, 2)
    await bench.run(2)
    before = [bench.shadow_code(second + row) for row in range(MAX_GROUP)]
    fixes = len(bench.shadow_fixes)
    bench.request("scrub_fix", second + 3)
    await bench.drain()
    after = [bench.shadow_code(second + row) for row in range(MAX_GROUP)]
    assert after[0] != before[0] and after[1:] == before[1:], \
        "a fix around an uncorrectable word wrote the wrong words"
    assert len(bench.shadow_fixes) == fixes + 1
    assert bench.shadow_errors[-1].value["slot"] == second + 2
    bench.check()


# ERROR INJECTION
@cocotb.test()
async def injected_shadow_errors(dut):
    """Single and double flips on a move source, a check, a refresh and an AD write."""
    bench = WriterBench(dut, seed=16)
    cfg = bench.cfg
    bench.engine_gap = ISOLATED  # each planned injection meets its own operation
    set_tables(bench, [2] * cfg.num_banks)
    single = at(cfg, 9, 20)
    double = at(cfg, 9, 24)
    pair = at(cfg, 10, 0)
    ops = [
        entry(bench, single, 1),  # 0 one flip
        entry(bench, double, 1),  # 1 two flips
        entry(bench, pair, 1),  # 2 AD and parity injection
        move(single, at(cfg, 9, 40), 1),
        move(double, at(cfg, 9, 44), 1),
        Op(SOP_CHECK, src=single, width_log2=1),
        Op(SOP_CHECK, src=double, width_log2=1),
        rewrite(bench, double, 1, ad=5),
    ]
    plan = {0: Inject(shadow=1), 1: Inject(shadow=2), 2: Inject(ad=1, parity=1)}
    bench.inject_after_accept = lambda accept: plan.get(len(bench.accepts) - 1)
    bench.send(*ops)
    await bench.start()
    await bench.drain()

    # Refreshes of both words, then the single-flip word again once clean
    bench.request("adram", single + 1)
    bench.request("scrub_refresh", double)
    await bench.drain()
    bench.request("adram", single)
    await bench.drain()

    # Two flips on a refresh write-back make the pair unreadable
    bench.inject_after_accept = lambda accept: Inject(shadow=2) if accept.source == "adram" else None
    bench.request("adram", pair + 1)
    await bench.drain()
    bench.inject_after_accept = None
    bench.send(move(pair, at(cfg, 10, 8), 1), Op(SOP_CHECK, src=pair, width_log2=1),
               rewrite(bench, pair, 1, ad=9))
    bench.request("scrub_refresh", pair)
    await bench.drain()

    # Two flips on the second row of a quad, read as a whole group
    quad = at(cfg, 11, 8)
    bench.send(entry(bench, quad, 2), entry(bench, quad + 2, 0))
    bench.inject_after_accept = lambda accept: (
        Inject(shadow=2) if accept.source == "engine" and accept.op.dst == quad + 2 else None)
    await bench.drain()
    bench.inject_after_accept = None
    bench.send(Op(SOP_CHECK, src=quad, width_log2=2), move(quad, at(cfg, 11, 16), 2))
    await bench.drain()
    bench.check()
    assert bench.responses[-1].value["err_slot"] == quad + 2
    assert len(bench.shadow_errors) >= 3
    assert any(event.value["status"] == 1 for event in bench.responses)


@cocotb.test()
async def check_writes_back_corrected_source(dut):
    """A CHECK writes back a corrected source, so a second upset before the MOVE is still correctable."""
    bench = WriterBench(dut, seed=20)
    cfg = bench.cfg
    bench.engine_gap = ISOLATED
    rng = bench.rng
    checked = at(cfg, 12, 40)
    unchecked = at(cfg, 12, 44)
    quad = at(cfg, 12, 48)
    broken = at(cfg, 12, 52)
    ops = [
        entry(bench, checked, 1),  # 0 one flip
        entry(bench, unchecked, 1),  # 1 one flip
        entry(bench, quad, 2),
        entry(bench, quad + 2, 0),  # 3 one flip in the third row of the quad
        entry(bench, broken, 1),  # 4 one flip
        entry(bench, broken + 1, 0),  # 5 two flips
    ]
    plan = {0: Inject(shadow=1), 1: Inject(shadow=1), 3: Inject(shadow=1), 4: Inject(shadow=1), 5: Inject(shadow=2)}
    bench.inject_after_accept = lambda accept: plan.get(len(bench.accepts) - 1)
    bench.send(*ops)
    await bench.start()
    await bench.drain()
    bench.inject_after_accept = None

    # Correctable sources
    bench.send(Op(SOP_CHECK, src=checked, width_log2=1), Op(SOP_CHECK, src=quad, width_log2=2))
    await bench.drain()
    checks = bench.responses[-2:]
    assert [event.value["status"] for event in checks] == [SOP_OK, SOP_OK]
    assert len(bench.shadow_fixes) == 2, f"{len(bench.shadow_fixes)} write-backs for two corrected checks"

    # Second upset in each flipped word, then the moves
    for slot in (checked, unchecked, quad + 2):
        bench.upset(slot, rng.randrange(INJECT_BITS, cfg.shadow_code_w))
    await bench.run(2)
    bench.send(move(checked, at(cfg, 13, 40), 1), move(quad, at(cfg, 13, 48), 2),
               move(unchecked, at(cfg, 13, 44), 1))
    await bench.drain()
    moves = [event.value for event in bench.responses[-3:]]
    assert [event["status"] for event in moves] == [SOP_OK, SOP_OK, SOP_SHADOW_ERR], \
        f"move statuses {[event['status'] for event in moves]}"
    assert moves[2]["err_slot"] == unchecked

    # A pair with one correctable and one uncorrectable word is left exactly
    # as it was, and a pending shadow injection stays armed.
    before = [bench.shadow_code(broken + row) for row in range(2)]
    fixes = len(bench.shadow_fixes)
    pulses = len(bench.inject_pulses["shadow"])
    bench.inject.shadow = 1
    bench.send(Op(SOP_CHECK, src=broken, width_log2=1))
    await bench.drain()
    assert [bench.shadow_code(broken + row) for row in range(2)] == before, "failed check wrote the shadow store"
    assert bench.inject.shadow == 1 and len(bench.inject_pulses["shadow"]) == pulses, "failed check used the injection"
    assert len(bench.shadow_fixes) == fixes
    last = bench.responses[-1].value
    assert last["status"] == SOP_SHADOW_ERR and last["err_slot"] == broken + 1
    bench.check()


# PIPELINE
SHADOW_WRITERS = [SOP_WRITE, SOP_MOVE, SOP_INVALIDATE, SOP_AD_WRITE, SOP_REFRESH, SOP_CHECK, SOP_SHADOW_FIX]
SHADOW_READERS = [SOP_MOVE, SOP_REFRESH, SOP_CHECK, SOP_SHADOW_FIX]


def shadow_reads(cfg, op):
    """Flat rows whose shadow words an operation reads."""
    if op.kind == SOP_SHADOW_FIX:
        base, width = cfg.base(op.dst, 2), 2
    elif op.kind in (SOP_MOVE, SOP_CHECK):
        base, width = cfg.base(op.src, op.width_log2), op.width_log2
    elif op.kind == SOP_REFRESH:
        base, width = cfg.base(op.dst, op.width_log2), op.width_log2
    else:
        return set()
    return {cfg.flat(base) + row for row in range(1 << width)}


def hazards_met(bench):
    """Kinds of every older write and younger read of the same shadow word
    in which the read was taken before the write had committed."""
    cfg = bench.cfg
    pairs = set()
    for index, (_, op, commit, effects) in enumerate(bench.timeline):
        if effects.stored is None or commit is None:
            continue
        base, width = effects.stored
        written = {cfg.flat(base) + row for row in range(1 << width)}
        for later, later_op, _, _ in bench.timeline[index + 1:]:
            if later.cycle >= commit:
                break
            if shadow_reads(cfg, later_op) & written:
                pairs.add((op.kind, later_op.kind))
    return pairs


def chain(bench, sources, first_dst, width_log2):
    """The moves of an insert ripple and its commit, as the ACL engine issues them."""
    ops = []
    dst = first_dst
    moved_to = None
    for src in sources:
        ops.append(move(src, dst, width_log2, retire_to=moved_to))
        moved_to = dst
        dst = src
    ops.append(entry(bench, dst, width_log2, retire_to=moved_to))
    return ops


@cocotb.test()
async def checks_back_to_back(dut):
    """CHECKs of distinct sources are taken in consecutive cycles and answered in order."""
    bench = WriterBench(dut, seed=22)
    cfg = bench.cfg
    rng = bench.rng
    set_tables(bench, [2] * cfg.num_banks)
    sources = [at(cfg, 3, 2 * index) for index in range(31)]
    bench.send(*[entry(bench, slot, 1) for slot in sources])
    await bench.start()
    await bench.drain()

    first = len(bench.accepts)
    bench.send(*[Op(SOP_CHECK, src=slot, width_log2=1) for slot in sources])
    await bench.drain()
    cycles = [accept.cycle for accept in bench.accepts[first:]]
    assert {later - earlier for earlier, later in zip(cycles, cycles[1:])} == {1}, f"CHECKs taken in cycles {cycles}"
    answered = bench.responses[-1].cycle
    dut._log.info(f"31 CHECKs answered {answered - cycles[0]} cycles after the first was taken")

    # A corrected source holds the reads behind it for its write-back
    for slot in rng.sample(sources, 3):
        bench.upset(slot + 1, rng.randrange(INJECT_BITS, cfg.shadow_code_w))
        await bench.run(1)
    first = len(bench.accepts)
    fixes = len(bench.shadow_fixes)
    bench.send(*[Op(SOP_CHECK, src=slot, width_log2=1) for slot in sources])
    await bench.drain()
    cycles = [accept.cycle for accept in bench.accepts[first:]]
    assert len(bench.shadow_fixes) == fixes + 3
    assert cycles[-1] - cycles[0] <= 30 + 3, f"three write-backs held CHECKs taken in cycles {cycles}"
    assert [event.value["status"] for event in bench.responses[-31:]] == [SOP_OK] * 31
    bench.check()


@cocotb.test()
async def move_chain_throughput(dut):
    """The longest ACL insert as its engine issues it, pair and quad wide."""
    bench = WriterBench(dut, seed=24)
    cfg = bench.cfg
    set_tables(bench, [2, 3] * cfg.num_banks)
    await bench.start()
    report = []
    for bank, width_log2, count in ((0, 1, 31), (1, 2, 15)):
        step = 1 << width_log2
        positions = [at(cfg, bank, step * index) for index in range(count + 1)]
        bench.send(*[entry(bench, slot, width_log2) for slot in positions[:count]])
        await bench.drain()

        # Checks, every answer, then the moves and the commit
        sources = list(reversed(positions[:count]))
        first = len(bench.accepts)
        bench.send(*[Op(SOP_CHECK, src=slot, width_log2=width_log2) for slot in sources])
        while len(bench.responses) < first + count:
            await bench.step()
        await bench.run(1)
        moves_from = len(bench.accepts)
        bench.send(*chain(bench, sources, positions[count], width_log2))
        await bench.drain()
        bench.check()
        commit = bench.timeline[-1][2]
        start = bench.accepts[first].cycle
        move_start = bench.accepts[moves_from].cycle
        report.append(f"{count} moves of width {step}: commit {commit + 1 - start} cycles after the first "
                      f"CHECK and {commit + 1 - move_start} after the first move")
        assert commit - move_start <= 2 * (count + 1) + 2, report[-1]
    for line in report:
        dut._log.info(line)
    latency = {}
    for kind, cycles in bench.latencies:
        latency[OP_NAMES[kind]] = max(latency.get(OP_NAMES[kind], 0), cycles + 1)
    dut._log.info(f"longest accept to answer by operation: {latency}")


@cocotb.test()
async def read_after_write_every_mix(dut):
    """Back-to-back operations on two quads, so that reads meet every kind of write still in the pipe."""
    bench = WriterBench(dut, seed=23)
    cfg = bench.cfg
    rng = bench.rng
    set_tables(bench, [rng.randrange(4) for _ in range(cfg.num_banks)])
    quads = [at(cfg, 2, 20), at(cfg, 2, 24)]

    def random_slot(width_log2):
        return cfg.base(rng.choice(quads) + rng.randrange(MAX_GROUP), width_log2)

    def random_op():
        width = rng.randrange(3)
        kind = rng.choices([SOP_WRITE, SOP_MOVE, SOP_INVALIDATE, SOP_AD_WRITE, SOP_CHECK, SOP_HIT_QUERY],
                           weights=[25, 25, 8, 12, 25, 5])[0]
        if kind == SOP_WRITE:
            return entry(bench, random_slot(width), width)
        if kind == SOP_MOVE:
            return move(random_slot(width), random_slot(width), width)
        if kind == SOP_CHECK:
            return Op(SOP_CHECK, src=random_slot(width), width_log2=width)
        if kind == SOP_HIT_QUERY:
            return Op(SOP_HIT_QUERY, dst=random_slot(width), width_log2=width)
        if kind == SOP_AD_WRITE:
            return rewrite(bench, random_slot(width), width)
        return Op(kind, dst=random_slot(width), width_log2=width)

    # Single flips often, so that checks, moves, refreshes and fixes write back
    def random_inject(accept):
        roll = rng.random()
        if roll < 0.3:
            return Inject(shadow=1)
        if roll < 0.32:
            return Inject(shadow=2)
        return None

    def maintenance(accept):
        if accept.source == "engine" and rng.random() < 0.5:
            for port in rng.sample(PORTS, rng.randrange(1, 3)):
                bench.request(port, random_slot(0), accept.cycle + rng.randrange(4), poison=rng.getrandbits(1))

    bench.inject_after_accept = random_inject
    bench.accept_hooks.append(maintenance)
    bench.search = lambda cycle: rng.random() < 0.5
    await bench.start()

    # Bursts with pauses, so that repairs also run back to back between them
    for _ in range(120):
        bench.send(*[random_op() for _ in range(rng.randrange(1, 16))])
        while bench.engine_queue:
            await bench.step()
        await bench.run(rng.randrange(PACE_WINDOW + 6))
    await bench.drain()
    bench.inject_after_accept = None
    bench.inject = Inject()
    bench.accept_hooks.remove(maintenance)

    # Clean quads with one flip in every word, for repairs and a CHECK that
    # each write back
    async def flip_all():
        bench.send(*[entry(bench, quad, 2) for quad in quads])
        await bench.drain()
        for quad in quads:
            for row in range(MAX_GROUP):
                bench.upset(quad + row, rng.randrange(INJECT_BITS, cfg.shadow_code_w))
                await bench.run(1)

    await flip_all()
    bench.request("scrub_fix", quads[0])
    bench.request("scrub_fix", quads[0] + 1)
    await bench.drain()
    await flip_all()
    bench.request("scrub_fix", quads[1], bench.cycle + 1)
    bench.request("scrub_refresh", quads[1], bench.cycle + 2)
    await bench.drain()
    await flip_all()
    bench.send(*[Op(SOP_CHECK, src=at(cfg, 3, 4 * index)) for index in range(PACE_OPS)],
               Op(SOP_CHECK, src=quads[0], width_log2=2))
    raise_on_accept(bench, lambda accept: accept.op.src == quads[0],
                    lambda accept: [(0, "scrub_fix", quads[0])])
    await bench.drain()

    # A due shadow fix right behind an INVALIDATE of the same quad
    bench.send(*[Op(SOP_CHECK, src=at(cfg, 3, 4 * index)) for index in range(PACE_OPS)],
               Op(SOP_INVALIDATE, dst=quads[1], width_log2=2))
    raise_on_accept(bench, lambda accept: accept.op.kind == SOP_INVALIDATE and accept.op.dst == quads[1],
                    lambda accept: [(0, "scrub_fix", quads[1])])
    await bench.drain()

    # A due refresh right behind an INVALIDATE of the same quad
    bench.send(*[Op(SOP_CHECK, src=at(cfg, 3, 4 * index)) for index in range(PACE_OPS)],
               Op(SOP_INVALIDATE, dst=quads[0], width_log2=2))
    raise_on_accept(bench, lambda accept: accept.op.kind == SOP_INVALIDATE and accept.op.dst == quads[0],
                    lambda accept: [(0, "scrub_refresh", quads[0])])
    await bench.drain()

    # A due refresh right behind an AD_WRITE of the same quad
    bench.send(*[Op(SOP_CHECK, src=at(cfg, 3, 4 * index)) for index in range(PACE_OPS)],
               rewrite(bench, quads[0], 2))
    raise_on_accept(bench, lambda accept: accept.op.kind == SOP_AD_WRITE and accept.op.dst == quads[0],
                    lambda accept: [(0, "scrub_refresh", quads[0])])
    await bench.drain()

    # A shadow fix that falls due right ahead of an AD_WRITE of its quad.
    # Random streams can miss this pair, because a failed MOVE skips the
    # operations behind it.
    await flip_all()
    first_check = at(cfg, 3, 0)
    bench.send(*[Op(SOP_CHECK, src=at(cfg, 3, 4 * index)) for index in range(PACE_OPS)],
               rewrite(bench, quads[0], 2))
    raise_on_accept(bench, lambda accept: accept.op.kind == SOP_CHECK and accept.op.src == first_check,
                    lambda accept: [(0, "scrub_fix", quads[0])])
    await bench.drain()
    bench.check()
    met = hazards_met(bench)
    missing = [(OP_NAMES[older], OP_NAMES[younger]) for older in SHADOW_WRITERS for younger in SHADOW_READERS
               if (older, younger) not in met]
    dut._log.info(f"{len(met)} write and read pairs met in the pipe; missing {missing}")
    assert not missing, f"pairs never met: {missing}"


# ARBITER
@cocotb.test()
async def arbiter_bound_under_stream(dut):
    """Repairs paced under a stream of engine operations and taking turns with a slow one."""
    bench = WriterBench(dut, seed=17)
    cfg = bench.cfg
    ops = []
    for index in range(120):
        slot = at(cfg, index % 4, 4 * (index % 16))
        ops.append(entry(bench, slot, 2) if index % 2 == 0 else move(slot, at(cfg, 5, 4 * (index % 16)), 2))
    bench.send(*ops)
    for index in range(80):
        bench.request("adram", at(cfg, index % 4, index % 64))
    for index in range(40):
        bench.request("scrub_refresh", at(cfg, 5, index % 64))
        bench.request("scrub_fix", at(cfg, index % 4, index % 64))
    await bench.start()
    await bench.drain()
    bench.check()
    spacing = sorted(set(bench.paced_spacing))
    dut._log.info(f"engine operations between paced repairs: {spacing}, "
                  f"most passed while waiting: {bench.most_passed}")
    assert spacing and spacing[0] == PACE_OPS, f"paced repairs {spacing} engine operations apart"

    # Only the adram port and the engine
    for index in range(60):
        bench.send(entry(bench, at(cfg, 6, index % 64), 0))
        bench.request("adram", at(cfg, 6, (index * 7) % 64))
    await bench.drain()
    bench.check()

    # Engine operations further apart than the pacing window take turns
    bench.engine_gap = PACE_WINDOW + 4
    start = len(bench.accepts)
    for index in range(30):
        bench.send(entry(bench, at(cfg, 7, 2 * index % 64), 1))
    for index in range(40):
        bench.request("adram", at(cfg, 7, index % 64))
        bench.request("scrub_refresh", at(cfg, 6, 4 * index % 64))
        bench.request("scrub_fix", at(cfg, 5, 4 * index % 64))
    await bench.drain()
    bench.check()
    later = bench.accepts[start:]
    engine_at = [index for index, accept in enumerate(later) if accept.source == "engine"]
    served = []
    for first, second in zip(engine_at, engine_at[1:]):
        between = {accept.source for accept in later[first + 1:second]}
        waiting = {accept.source for accept in later[second:] if accept.source != "engine"}
        served.append(len(between))
        assert waiting <= between, \
            f"cycle {later[second].cycle}: slow engine operation ahead of waiting {sorted(waiting - between)}"
    dut._log.info(f"ports served between slow engine operations: {sorted(set(served))}")
    assert len(PORTS) in served


# MOVE-SOURCE UPSET
async def break_word(bench, slot):
    """Two upsets in one shadow word, in separate cycles, so that it reads uncorrectable."""
    cfg = bench.cfg
    for bit in bench.rng.sample(range(INJECT_BITS, cfg.shadow_code_w), 2):
        bench.upset(slot, bit)
        await bench.run(1)
    await bench.run(2)


def statuses(events):
    return [event.value["status"] for event in events]


@cocotb.test()
async def move_source_upset_squash(dut):
    """A MOVE that fails on its source skips the rest of the command, while refreshes still run."""
    bench = WriterBench(dut, seed=25)
    cfg = bench.cfg
    rng = bench.rng
    bench.auto_clear = None
    set_tables(bench, [2] * cfg.num_banks)
    slots = [at(cfg, 14, 2 * index) for index in range(8)]
    free = at(cfg, 14, 40)
    bench.send(*[entry(bench, slot, 1) for slot in slots])
    await bench.start()
    await bench.drain()

    # The second word of the first source fails. A refreshed pair and a
    # checked pair have one flip each.
    failed = slots[0] + 1
    refreshed = [slots[6], slots[7]]
    await break_word(bench, failed)
    bench.upset(slots[7], rng.randrange(INJECT_BITS, cfg.shadow_code_w))
    await bench.run(1)
    bench.upset(slots[4], rng.randrange(INJECT_BITS, cfg.shadow_code_w))
    await bench.run(2)
    kept = [slot + row for slot in slots + [free] if slot not in refreshed for row in range(2)]
    before = {slot: bench.shadow_code(slot) for slot in kept}
    counts = bench.counts[-1]
    hit_ops = len(bench.hit_ops)
    shadow_errors = len(bench.shadow_errors)
    fixes = len(bench.shadow_fixes)

    # A ripple as the engine streams it, then more of the command back to back
    first = len(bench.accepts)
    bench.send(
        move(slots[0], free, 1),
        move(slots[1], slots[0], 1, retire_to=free),
        move(slots[2], slots[1], 1, retire_to=slots[0]),
        entry(bench, slots[2], 1, retire_to=slots[1]),
        Op(SOP_INVALIDATE, dst=slots[3], width_log2=1),
        Op(SOP_CHECK, src=slots[4], width_log2=1),
        rewrite(bench, slots[4], 1, ad=0x123),
        Op(SOP_HIT_QUERY, dst=slots[5], width_log2=1, hit_clear=1),
        move(slots[5], slots[3], 1),
        Op(SOP_CHECK, src=slots[5], width_log2=1),
    )
    raise_on_accept(bench, lambda accept: accept.op.kind == SOP_MOVE and accept.op.src == slots[0],
                    lambda accept: [(6, "adram", refreshed[0]), (7, "scrub_refresh", refreshed[1]),
                                    (8, "scrub_fix", refreshed[0])])
    await bench.drain()
    answers = bench.responses[-10:]
    assert statuses(answers) == [SOP_SHADOW_ERR] + [SOP_SKIPPED] * 9, f"answers {statuses(answers)}"
    assert answers[0].value["err_slot"] == failed
    taken = [accept.cycle for accept in bench.accepts[first:] if accept.source == "engine"]
    assert taken[2] < answers[0].cycle, \
        f"operations taken in cycles {taken}, none in the pipe when the MOVE failed in cycle {answers[0].cycle - 1}"
    assert not any(event.value["moved"] for event in answers)
    assert all(bench.squash[answers[0].cycle - 1:]), "squash fell without a clear"
    assert not any(bench.squash[:answers[0].cycle - 1]), "squash set before the failed MOVE answered"

    # Nothing of the command was written, and every repair was
    assert {slot: bench.shadow_code(slot) for slot in kept} == before, "a skipped operation wrote the shadow store"
    assert bench.counts[-1] == counts
    assert len(bench.hit_ops) == hit_ops
    assert len(bench.shadow_errors) == shadow_errors + 1
    repairs = [accept for accept in bench.accepts[first:] if accept.source != "engine"]
    assert len(repairs) == 3 and all(bench.squash[accept.cycle - 1] for accept in repairs), \
        f"repairs in cycles {[accept.cycle for accept in repairs]} not all inside the squash"
    assert len(bench.shadow_fixes) == fixes + 1, "the refresh in the squash did not correct its word"

    # Refreshes after the stream, still inside the squash
    for slot in refreshed:
        bench.request("adram", slot)
    await bench.drain()
    assert bench.squash[-1]

    # After the clear the command port works again, until the same source fails again
    bench.clear_squash()
    await bench.run(3)
    assert not bench.squash[-1]
    bench.send(move(slots[1], at(cfg, 14, 44), 1), entry(bench, slots[3], 1),
               Op(SOP_CHECK, src=slots[4], width_log2=1), move(slots[0], free, 1),
               move(slots[6], slots[3], 1), Op(SOP_CHECK, src=slots[6], width_log2=1))
    await bench.drain()
    answers = bench.responses[-6:]
    assert statuses(answers) == [SOP_OK, SOP_OK, SOP_OK, SOP_SHADOW_ERR, SOP_SKIPPED, SOP_SKIPPED], \
        f"answers {statuses(answers)}"
    assert [event.value["moved"] for event in answers] == [1, 0, 0, 0, 0, 0]
    assert len(bench.shadow_fixes) == fixes + 2, "the CHECK after the clear did not write back its word"
    bench.clear_squash()
    await bench.run(3)
    bench.send(move(slots[6], slots[3], 1))
    await bench.drain()
    assert bench.responses[-1].value["status"] == SOP_OK and bench.responses[-1].value["moved"] == 1
    bench.check()


@cocotb.test()
async def squash_clear_boundary(dut):
    """Operations that commit up to the clear cycle are skipped, those after it are not."""
    bench = WriterBench(dut, seed=26)
    cfg = bench.cfg
    bench.auto_clear = None
    set_tables(bench, [0] * cfg.num_banks)
    source = at(cfg, 15, 10)
    bench.send(entry(bench, source, 0))
    await bench.start()
    await bench.drain()
    await break_word(bench, source)

    # The clear lands in the commit cycle of the third WRITE, four cycles
    # after it is taken, since a WRITE reads nothing and never waits.
    bench.send(move(source, at(cfg, 15, 11), 0))
    await bench.drain()
    assert bench.squash[-1]
    writes = [entry(bench, at(cfg, 15, 20 + index), 0) for index in range(6)]
    first = len(bench.accepts)
    bench.accept_hooks.append(
        lambda accept: bench.clear_squash(accept.cycle + 4) if len(bench.accepts) == first + 3 else None)
    bench.send(*writes)
    await bench.drain()
    cycles = [accept.cycle for accept in bench.accepts[first:]]
    assert cycles == list(range(cycles[0], cycles[0] + 6)), f"WRITEs taken in cycles {cycles}"
    assert statuses(bench.responses[-6:]) == [SOP_SKIPPED] * 3 + [SOP_OK] * 3, \
        f"answers {statuses(bench.responses[-6:])}"
    assert not bench.squash[-1]
    bench.check()


# RESET
@cocotb.test()
async def reset_in_mid_traffic(dut):
    """A reset during operations restarts the sweep, the counts and the stamps."""
    bench = WriterBench(dut, seed=18)
    cfg = bench.cfg
    bench.search = lambda cycle: 1
    bench.send(*[entry(bench, at(cfg, 1, 4 * index), 2) for index in range(10)])
    bench.send(*[move(at(cfg, 1, 4 * index), at(cfg, 2, 4 * index), 2) for index in range(10)])
    await bench.start()
    await bench.drain()
    bench.check()
    bench.send(*[entry(bench, at(cfg, 3, 4 * index), 2) for index in range(10)])
    for port in ("adram", "scrub_refresh"):
        bench.request(port, at(cfg, 1, 0))
    while len(bench.accepts) < 25:
        await bench.step()
    await bench.run(2)

    # Requests are held from the first cycle after the reset
    again = WriterBench(dut, seed=19)
    again.search = lambda cycle: cycle % 2
    again.send(move(at(cfg, 1, 0), at(cfg, 4, 0), 2), Op(SOP_CHECK, src=at(cfg, 2, 0), width_log2=2),
               entry(bench, at(cfg, 1, 0), 0))
    again.request("adram", at(cfg, 3, 0))
    await again.reset(2)
    await again.drain()
    again.check()
    assert again.counts[-1] == again.model.valid_counts()


# RANDOM
@cocotb.test()
async def random_operations(dut):
    """Random operations, refreshes, fixes, injections and searches on a fixed seed."""
    bench = WriterBench(dut, seed=2024)
    cfg = bench.cfg
    rng = bench.rng
    set_tables(bench, [rng.randrange(4) for _ in range(cfg.num_banks)])
    hot_banks = [0, 1, cfg.num_banks - 1]

    def random_slot(width_log2):
        if rng.random() < 0.8:
            bank = rng.choice(hot_banks)
            row = rng.randrange(16)
        else:
            bank = rng.randrange(cfg.num_banks)
            row = rng.randrange(cfg.bank_rows)
        return cfg.base(at(cfg, bank, row), width_log2)

    def random_op():
        width = rng.randrange(3)
        kind = rng.choices(
            [SOP_WRITE, SOP_MOVE, SOP_INVALIDATE, SOP_AD_WRITE, SOP_CHECK, SOP_HIT_QUERY],
            weights=[30, 30, 10, 10, 12, 8],
        )[0]
        retire = random_slot(width) if rng.random() < 0.3 else None
        if kind == SOP_WRITE:
            rows = 1 << width
            return entry(bench, random_slot(width), width, valid=[rng.getrandbits(1) | (lane == 0) for lane in range(rows)],
                         retire_to=retire)
        if kind == SOP_MOVE:
            return move(random_slot(width), random_slot(width), width, retire_to=retire)
        if kind == SOP_INVALIDATE:
            op = Op(SOP_INVALIDATE, dst=random_slot(width), width_log2=width)
            if retire is not None:
                op.retire_moved = 1
                op.moved_to = retire
            return op
        if kind == SOP_AD_WRITE:
            return rewrite(bench, random_slot(width), width)
        if kind == SOP_CHECK:
            return Op(SOP_CHECK, src=random_slot(width), width_log2=width)
        return Op(SOP_HIT_QUERY, dst=random_slot(width), width_log2=width, hit_clear=rng.getrandbits(1))

    def random_inject(accept):
        if rng.random() < 0.12:
            kind = rng.choice(["ad", "shadow", "shadow", "parity"])
            value = 1 if kind == "parity" else rng.choice([1, 1, 2])
            return Inject(**{kind: value})
        return None

    def maintenance(accept):
        if accept.source == "engine" and rng.random() < 0.25:
            port = rng.choice(["adram", "adram", "scrub_refresh", "scrub_fix"])
            bench.request(port, random_slot(0), accept.cycle + rng.randrange(6), poison=rng.getrandbits(1))

    bench.inject_after_accept = random_inject
    bench.accept_hooks.append(maintenance)
    bench.search = lambda cycle: rng.random() < 0.6
    clear_rng = random.Random(7)
    bench.auto_clear = lambda: clear_rng.randrange(1, 12)

    ops = [random_op() for _ in range(RANDOM_OPS)]
    await bench.start()
    for start in range(0, RANDOM_OPS, 50):
        bench.send(*ops[start:start + 50])
        while bench.engine_queue:
            await bench.step()
        # Occasional idle gaps and a bank map change between batches
        await bench.run(rng.randrange(4))
        bank = rng.randrange(cfg.num_banks)
        bench.bank_map[bank] = {"assigned": 1, "table_id": rng.randrange(4), "rank": 0}
    await bench.drain()
    bench.check()
    engine_ops = sum(1 for accept in bench.accepts if accept.source == "engine")
    statuses = [event.value["status"] for event in bench.responses]
    dut._log.info(f"{engine_ops} engine ops, {len(bench.accepts) - engine_ops} maintenance, "
                  f"{statuses.count(SOP_SHADOW_ERR)} shadow errors reported, {statuses.count(SOP_SKIPPED)} "
                  f"skipped in {len(bench.clears)} squashes, {len(bench.shadow_fixes)} fixes")
    assert engine_ops == RANDOM_OPS


# WRITE STAGE
def stage_valid(bench):
    return int(bench.dut.u_writer.u_commit.u_shadow.u_stage.write_valid_q.value)


def write_requested(bench):
    return int(bench.dut.u_writer.u_commit.shadow_write_request.value)


async def stage_at_squash(bench):
    """The stage's valid bit in the cycle that sets the squash."""
    commit = bench.dut.u_writer.u_commit
    while True:
        await RisingEdge(bench.dut.clk)
        await ReadOnly()
        if int(commit.squash_set.value):
            return stage_valid(bench)


@cocotb.test()
async def stage_first_read_after_init(dut):
    """Reads of the last initialization quad, taken as soon as the sweep ends, find it cleared."""
    bench = WriterBench(dut, seed=31)
    cfg = bench.cfg
    set_tables(bench, [2] * cfg.num_banks)
    last = at(cfg, cfg.num_banks - 1, cfg.bank_rows - 4)
    bench.request("scrub_fix", last + 1)
    bench.send(Op(SOP_CHECK, src=last + 2, width_log2=1), move(last, at(cfg, 0, 0), 1))
    await bench.start()
    await bench.drain()
    bench.check()
    assert bench.accepts[0].cycle - bench.init_done_cycle <= 1, \
        f"first request taken in cycle {bench.accepts[0].cycle}, init done in {bench.init_done_cycle}"
    assert not bench.shadow_errors and not bench.shadow_fixes
    assert statuses(bench.responses) == [SOP_OK, SOP_OK]


@cocotb.test()
async def stage_move_from_previous_destination(dut):
    """A MOVE whose source is the previous operation's destination copies the new words."""
    bench = WriterBench(dut, seed=32)
    cfg = bench.cfg
    set_tables(bench, [2, 3] * cfg.num_banks)
    await bench.start()
    for bank, width_log2 in ((0, 0), (2, 1), (1, 2)):
        step = 1 << width_log2
        first = at(cfg, bank, 0)
        bench.send(entry(bench, first, width_log2))
        bench.send(*[move(at(cfg, bank, step * index), at(cfg, bank, step * (index + 1)), width_log2)
                     for index in range(6)])
        bench.send(rewrite(bench, at(cfg, bank, 6 * step), width_log2, ad=0x5A5),
                   move(at(cfg, bank, 6 * step), at(cfg, bank, 7 * step), width_log2))
    await bench.drain()
    bench.check()
    assert all(event.value["status"] == SOP_OK for event in bench.responses)
    assert sum(event.value["moved"] for event in bench.responses) == 21


@cocotb.test()
async def stage_check_of_written_word(dut):
    """A CHECK right behind the WRITE, MOVE or corrected CHECK of its word reads the new word."""
    bench = WriterBench(dut, seed=33)
    cfg = bench.cfg
    set_tables(bench, [2] * cfg.num_banks)
    words = [at(cfg, 5, 2 * index) for index in range(4)]
    await bench.start()
    bench.send(entry(bench, words[0], 1), Op(SOP_CHECK, src=words[0], width_log2=1),
               move(words[0], words[1], 1), Op(SOP_CHECK, src=words[1], width_log2=1),
               Op(SOP_INVALIDATE, dst=words[0], width_log2=1), Op(SOP_CHECK, src=words[0], width_log2=1))
    await bench.drain()
    bench.upset(words[1], bench.rng.randrange(INJECT_BITS, cfg.shadow_code_w))
    await bench.run(2)
    fixes = len(bench.shadow_fixes)
    bench.send(Op(SOP_CHECK, src=words[1], width_log2=1), Op(SOP_CHECK, src=words[1], width_log2=1),
               move(words[1], words[2], 1))
    await bench.drain()
    bench.check()
    assert len(bench.shadow_fixes) == fixes + 1, "the CHECK behind a write-back found the word still flipped"
    assert all(event.value["status"] == SOP_OK for event in bench.responses)


@cocotb.test()
async def stage_repairs_of_written_word(dut):
    """A shadow fix and refreshes of a quad taken right behind engine writes to it."""
    bench = WriterBench(dut, seed=34)
    cfg = bench.cfg
    set_tables(bench, [2] * cfg.num_banks)
    quad = at(cfg, 6, 12)
    await bench.start()
    raise_on_accept(bench, lambda accept: accept.op.kind == SOP_WRITE and accept.op.dst == quad + 2,
                    lambda accept: [(1, "scrub_fix", quad), (1, "adram", quad + 2), (2, "scrub_refresh", quad)])
    bench.send(entry(bench, quad, 1), entry(bench, quad + 2, 1), move(quad + 2, at(cfg, 6, 20), 1))
    await bench.drain()
    bench.check()
    repairs = [accept for accept in bench.accepts if accept.source != "engine"]
    assert len(repairs) == 3
    assert not bench.shadow_errors and not bench.shadow_fixes


@cocotb.test()
async def stage_inject_on_staged_word(dut):
    """Flips injected into a staged word are seen by the CHECK or MOVE right behind it."""
    bench = WriterBench(dut, seed=35)
    cfg = bench.cfg
    set_tables(bench, [2] * cfg.num_banks)
    single = at(cfg, 7, 8)
    double = at(cfg, 7, 16)
    plan = {0: Inject(shadow=1), 2: Inject(shadow=2)}
    bench.inject_after_accept = lambda accept: plan.get(len(bench.accepts) - 1)
    bench.send(entry(bench, single, 1), Op(SOP_CHECK, src=single, width_log2=1))
    await bench.start()
    await bench.drain()
    bench.send(entry(bench, double, 1), move(double, at(cfg, 7, 24), 1))
    await bench.drain()
    bench.inject_after_accept = None
    bench.check()
    assert statuses(bench.responses) == [SOP_OK, SOP_OK, SOP_OK, SOP_SHADOW_ERR]
    assert len(bench.shadow_fixes) == 1
    assert bench.responses[-1].value["err_slot"] == double
    assert len(bench.inject_pulses["shadow"]) == 2


@cocotb.test()
async def stage_inject_waits_for_write(dut):
    """An armed shadow injection outlives a clean CHECK and skipped operations and lands on the next write."""
    bench = WriterBench(dut, seed=36)
    cfg = bench.cfg
    bench.auto_clear = None
    set_tables(bench, [0] * cfg.num_banks)
    source = at(cfg, 8, 3)
    target = at(cfg, 8, 9)
    bench.send(entry(bench, source, 0), entry(bench, at(cfg, 8, 5), 0))
    await bench.start()
    await bench.drain()
    await break_word(bench, source)
    bench.inject.shadow = 1
    bench.send(Op(SOP_CHECK, src=at(cfg, 8, 5), width_log2=0), move(source, at(cfg, 8, 6), 0),
               entry(bench, target, 0), rewrite(bench, at(cfg, 8, 5), 0, ad=3))
    await bench.drain()
    assert statuses(bench.responses[-4:]) == [SOP_OK, SOP_SHADOW_ERR, SOP_SKIPPED, SOP_SKIPPED]
    assert bench.inject.shadow == 1 and not bench.inject_pulses["shadow"], "injection used without a write"
    bench.clear_squash()
    await bench.run(3)
    bench.send(entry(bench, target, 0), Op(SOP_CHECK, src=target, width_log2=0))
    await bench.drain()
    assert len(bench.inject_pulses["shadow"]) == 1 and bench.inject.shadow == 0
    assert len(bench.shadow_fixes) == 1, "the CHECK behind the injected WRITE did not correct it"
    bench.check()


@cocotb.test()
async def stage_pairs_back_to_back(dut):
    """Pairs at the edges of a quad, each read right behind its write."""
    bench = WriterBench(dut, seed=37)
    cfg = bench.cfg
    set_tables(bench, [2] * cfg.num_banks)
    await bench.start()
    for row in (2, 4, 6, 8):
        bench.send(entry(bench, at(cfg, 9, row), 1), move(at(cfg, 9, row), at(cfg, 9, row + 30), 1),
                   Op(SOP_CHECK, src=at(cfg, 9, row + 30), width_log2=1))
    await bench.drain()
    bench.check()
    assert all(event.value["status"] == SOP_OK for event in bench.responses)


@cocotb.test()
async def stage_read_wait_bound(dut):
    """Writes ahead of a CHECK of another word hold it at most four cycles in the read stage."""
    bench = WriterBench(dut, seed=38)
    cfg = bench.cfg
    set_tables(bench, [0] * cfg.num_banks)
    await bench.start()
    bench.send(entry(bench, at(cfg, 10, 40), 0))
    await bench.drain()
    bench.send(Op(SOP_CHECK, src=at(cfg, 10, 40), width_log2=0))
    await bench.drain()
    alone = bench.responses[-1].cycle - bench.accepts[-1].cycle
    bench.send(*[entry(bench, at(cfg, 10, 4 * index), 0) for index in range(4)],
               Op(SOP_CHECK, src=at(cfg, 10, 40), width_log2=0))
    await bench.drain()
    held = bench.responses[-1].cycle - bench.accepts[-1].cycle
    dut._log.info(f"CHECK answered {alone} cycles after it was taken alone, {held} behind four WRITEs")
    assert held <= alone + 4, f"CHECK answered {held} cycles after it was taken, {alone} alone"
    bench.check()


@cocotb.test()
async def stage_reset_with_write_held(dut):
    """A reset while the stage holds a write drops it, and the sweep leaves every word clean."""
    bench = WriterBench(dut, seed=39)
    cfg = bench.cfg
    target = at(cfg, 11, 4)
    bench.send(*[entry(bench, at(cfg, 11, 4 * index), 2) for index in range(3)])
    await bench.start()
    await bench.drain()
    bench.send(entry(bench, target, 2))
    while not (bench.accepts and bench.accepts[-1].op is not None and bench.accepts[-1].op.dst == target
               and write_requested(bench)):
        await bench.step()
    await RisingEdge(dut.clk)
    await ReadOnly()
    assert stage_valid(bench) == 1, "the stage is empty when the reset comes"

    # The reset lands before the clock edge at which the stage writes the RAMs
    again = WriterBench(dut, seed=40)
    set_tables(again, [2] * cfg.num_banks)
    again.send(Op(SOP_CHECK, src=target, width_log2=2), move(target, at(cfg, 12, 0), 2))
    again.request("scrub_fix", target)
    await again.reset(2)
    assert stage_valid(again) == 0
    await again.drain()
    again.check()
    assert not again.shadow_errors and not again.shadow_fixes
    assert statuses(again.responses) == [SOP_OK, SOP_OK]


@cocotb.test()
async def stage_squash_with_write_held(dut):
    """A MOVE fails while the stage holds the WRITE before it, which still lands."""
    bench = WriterBench(dut, seed=41)
    cfg = bench.cfg
    bench.auto_clear = None
    set_tables(bench, [2] * cfg.num_banks)
    source = at(cfg, 13, 0)
    written = at(cfg, 13, 8)
    bench.send(entry(bench, source, 1))
    await bench.start()
    await bench.drain()
    await break_word(bench, source + 1)
    watch = cocotb.start_soon(stage_at_squash(bench))
    bench.send(entry(bench, written, 1), move(source, at(cfg, 13, 16), 1),
               move(written, at(cfg, 13, 24), 1), Op(SOP_CHECK, src=written, width_log2=1))
    await bench.drain()
    assert watch.done() and watch.result() == 1, "the stage is empty when the squash is set"
    assert statuses(bench.responses[-4:]) == [SOP_OK, SOP_SHADOW_ERR, SOP_SKIPPED, SOP_SKIPPED]
    bench.clear_squash()
    await bench.run(3)
    bench.send(Op(SOP_CHECK, src=written, width_log2=1), move(written, at(cfg, 13, 24), 1))
    await bench.drain()
    assert statuses(bench.responses[-2:]) == [SOP_OK, SOP_OK]
    bench.check()


@cocotb.test()
async def stage_back_to_back_one_word(dut):
    """Every kind of operation on one word with no gap, each read right behind the last write."""
    bench = WriterBench(dut, seed=42)
    cfg = bench.cfg
    set_tables(bench, [2] * cfg.num_banks)
    word = at(cfg, 14, 8)
    other = at(cfg, 14, 12)
    await bench.start()
    raise_on_accept(bench, lambda accept: accept.op.kind == SOP_AD_WRITE and accept.op.ad == 0x1234,
                    lambda accept: [(1, "scrub_refresh", word), (1, "scrub_fix", word), (2, "adram", word + 1)])
    bench.send(entry(bench, word, 1), rewrite(bench, word, 1, ad=0x1234),
               Op(SOP_CHECK, src=word, width_log2=1), rewrite(bench, word, 1, ad=0x4321),
               move(word, other, 1), move(other, word, 1), Op(SOP_CHECK, src=word, width_log2=1),
               entry(bench, word, 2), Op(SOP_CHECK, src=word, width_log2=2), move(word, other, 2),
               Op(SOP_INVALIDATE, dst=word, width_log2=2), Op(SOP_CHECK, src=word, width_log2=2),
               entry(bench, word, 0), entry(bench, word + 1, 0), move(word, word + 2, 0),
               move(word + 1, word, 0), Op(SOP_CHECK, src=word, width_log2=1))
    await bench.drain()
    bench.check()
    engine = [accept for accept in bench.accepts if accept.source == "engine"]
    assert len(engine) == 17 and len(bench.accepts) == 20
    assert all(event.value["status"] == SOP_OK for event in bench.responses)
    assert not bench.shadow_errors and not bench.shadow_fixes


# LOST ENTRIES
def counted(bench, first):
    """Rows counted as newly lost since the first-th shadow error pulse."""
    return [event.value["slot"] for event in bench.shadow_errors[first:]]


@cocotb.test()
async def lost_refresh_poisons_once_counted(dut):
    """Each poisoning refresh of a lost pair writes its data poisoned and nothing else, and only the first find counts."""
    bench = WriterBench(dut, seed=51)
    cfg = bench.cfg
    set_tables(bench, [1] * cfg.num_banks)
    pair = at(cfg, 2, 10)
    bench.send(entry(bench, pair, 1))
    await bench.start()
    await bench.drain()
    await break_word(bench, pair + 1)
    words = [bench.shadow_code(pair + row) for row in range(2)]
    bank_writes = len(bench.bank_writes)
    errors = len(bench.shadow_errors)
    ad_writes = len(bench.ad_writes)

    # Every injection armed. A refresh for lookups that corrected the word
    # writes nothing, the others write the poisoned word, with the data
    # flips only.
    bench.inject = Inject(ad=1, shadow=1, parity=1)
    bench.request("adram", pair + 1)
    await bench.drain()
    assert len(bench.ad_writes) == ad_writes, "a refresh for corrected lookups wrote the data"
    for port in ("adram", "scrub_refresh", "adram"):
        bench.request(port, pair + 1, poison=1)
        await bench.drain()
    poisoned = [event.value for event in bench.ad_writes[ad_writes:]]
    assert [(write["slot"], write["data"], write["poison"]) for write in poisoned] == [(pair, 0, 1)] * 3, \
        f"refreshes wrote {poisoned}"
    assert [write["inject_flips"] for write in poisoned] == [1, 0, 0]
    assert counted(bench, errors) == [pair + 1], f"counted {counted(bench, errors)}"
    assert len(bench.bank_writes) == bank_writes, "a poisoning refresh wrote the bank"
    assert [bench.shadow_code(pair + row) for row in range(2)] == words, "a poisoning refresh wrote the shadow store"
    assert (bench.inject.ad, bench.inject.shadow, bench.inject.parity) == (0, 1, 1)
    assert not bench.inject_pulses["shadow"] and not bench.inject_pulses["parity"]
    bench.inject = Inject()
    bench.check()


@cocotb.test()
async def lost_fix_then_refresh(dut):
    """A shadow-fix find and a refresh find of one row count once."""
    bench = WriterBench(dut, seed=52)
    cfg = bench.cfg
    set_tables(bench, [0] * cfg.num_banks)
    quad = at(cfg, 3, 20)
    bench.send(*[entry(bench, quad + row, 0) for row in range(MAX_GROUP)])
    await bench.start()
    await bench.drain()
    errors = len(bench.shadow_errors)

    await break_word(bench, quad + 2)
    bench.request("scrub_fix", quad + 1)
    await bench.drain()
    bench.request("adram", quad + 2, poison=1)
    await bench.drain()
    bench.send(Op(SOP_CHECK, src=quad + 2))
    await bench.drain()
    assert counted(bench, errors) == [quad + 2], f"counted {counted(bench, errors)}"
    assert bench.ad_writes[-1].value["poison"] == 1 and bench.ad_writes[-1].value["slot"] == quad + 2
    assert statuses(bench.responses[-1:]) == [SOP_SHADOW_ERR]

    # A second bad row below the lost one is counted by the next fix
    await break_word(bench, quad + 1)
    bench.request("scrub_fix", quad)
    await bench.drain()
    assert counted(bench, errors) == [quad + 2, quad + 1]
    bench.check()


@cocotb.test()
async def lost_quad_two_bad_rows(dut):
    """A quad with two bad rows counts once per entry, at the entry's lowest bad row."""
    bench = WriterBench(dut, seed=56)
    cfg = bench.cfg
    await bench.start()
    for index, (table, width_log2) in enumerate(((0, 0), (1, 1), (3, 2))):
        quad = at(cfg, 1, 36 + 4 * index)
        step = 1 << width_log2
        bench.bank_map[cfg.bank_of(quad)] = {"assigned": 1, "table_id": table, "rank": 0}
        bench.send(*[entry(bench, quad + row, width_log2) for row in range(0, MAX_GROUP, step)])
        await bench.drain()
        await break_word(bench, quad + 1)
        await break_word(bench, quad + 3)
        errors = len(bench.shadow_errors)
        bench.request("scrub_fix", quad + 2)
        await bench.drain()
        assert counted(bench, errors) == [quad + 1], f"width {step}: the fix counted {counted(bench, errors)}"

        # The lower row's entry is marked whole, and the other entry is not yet
        bases = list(range(quad, quad + MAX_GROUP, step))
        bench.send(*[Op(SOP_CHECK, src=base, width_log2=width_log2) for base in bases])
        await bench.drain()
        later = counted(bench, errors)[1:]
        assert later == ([] if width_log2 == 2 else [quad + 3]), f"width {step}: the CHECKs counted {later}"
        expected = []
        for base in bases:
            bad = [quad + row for row in (1, 3) if base <= quad + row < base + step]
            expected.append((SOP_SHADOW_ERR, bad[0]) if bad else (SOP_OK, 0))
        answers = [(event.value["status"], event.value["err_slot"]) for event in bench.responses[-len(bases):]]
        assert answers == expected, f"width {step}: answers {answers}, expected {expected}"
    bench.check()


@cocotb.test()
async def lost_mark_cleared_by_writes(dut):
    """A WRITE, MOVE, INVALIDATE or AD_WRITE of a lost pair clears its marks, so the next find counts again."""
    bench = WriterBench(dut, seed=53)
    cfg = bench.cfg
    set_tables(bench, [1] * cfg.num_banks)
    spare = at(cfg, 5, 40)
    await bench.start()
    clearing = {
        "WRITE": lambda pair: entry(bench, pair, 1),
        "MOVE": lambda pair: move(spare, pair, 1),
        "INVALIDATE": lambda pair: Op(SOP_INVALIDATE, dst=pair, width_log2=1),
        "AD_WRITE": lambda pair: rewrite(bench, pair, 1),
    }
    for index, (name, clear) in enumerate(clearing.items()):
        pair = at(cfg, 5, 4 * index)
        bench.send(entry(bench, pair, 1), entry(bench, spare, 1))
        await bench.drain()
        await break_word(bench, pair + 1)
        errors = len(bench.shadow_errors)
        bench.send(Op(SOP_CHECK, src=pair, width_log2=1), Op(SOP_CHECK, src=pair, width_log2=1))
        await bench.drain()
        assert counted(bench, errors) == [pair + 1], f"{name}: {counted(bench, errors)} before the clear"
        bench.send(clear(pair))
        await bench.drain()
        assert bench.responses[-1].value["status"] == SOP_OK
        await break_word(bench, pair + 1)
        bench.send(Op(SOP_CHECK, src=pair, width_log2=1))
        await bench.drain()
        assert counted(bench, errors) == [pair + 1] * 2, f"{name} left the mark: {counted(bench, errors)}"
    bench.check()


@cocotb.test()
async def lost_rewrite_restores_group(dut):
    """An AD_WRITE over a lost pair writes both rows from its fields and answers OK."""
    bench = WriterBench(dut, seed=54)
    cfg = bench.cfg
    set_tables(bench, [1] * cfg.num_banks)
    pair = at(cfg, 6, 12)
    bench.send(entry(bench, pair, 1))
    await bench.start()
    await bench.drain()
    await break_word(bench, pair)
    await break_word(bench, pair + 1)
    errors = len(bench.shadow_errors)
    bench.request("adram", pair, poison=1)
    await bench.drain()
    assert counted(bench, errors) == [pair]
    assert bench.ad_writes[-1].value["poison"] == 1

    op = rewrite(bench, pair, 1, ad=0x5A5A5)
    op.owner = 0x123
    bench.send(op)
    await bench.drain()
    answer = bench.responses[-1].value
    assert answer["status"] == SOP_OK and answer["err_slot"] == 0
    write = bench.bank_writes[-1].value
    assert write["slot"] == pair and write["valid"][:2] == [1, 1]
    assert write["x"][:2] == op.x[:2] and write["y"][:2] == op.y[:2]
    assert bench.ad_writes[-1].value == {"en": 1, "slot": pair, "data": 0x5A5A5, "poison": 0, "inject_flips": 0}

    # The rows read back clean, and a refresh restores the data unpoisoned
    bench.send(Op(SOP_CHECK, src=pair, width_log2=1))
    bench.request("scrub_refresh", pair + 1)
    await bench.drain()
    assert bench.responses[-1].value["status"] == SOP_OK and bench.responses[-1].value["owner"] == 0x123
    assert bench.ad_writes[-1].value["poison"] == 0 and bench.ad_writes[-1].value["data"] == 0x5A5A5
    assert counted(bench, errors) == [pair]
    bench.check()


@cocotb.test()
async def lost_marks_in_neighbouring_operations(dut):
    """Finds and clears of one row one operation apart in the pipe."""
    bench = WriterBench(dut, seed=55)
    cfg = bench.cfg
    set_tables(bench, [0] * cfg.num_banks)
    word = at(cfg, 7, 8)
    spare = at(cfg, 7, 30)
    bench.send(entry(bench, word, 0))
    await bench.start()
    await bench.drain()
    errors = len(bench.shadow_errors)

    # A refresh taken right behind a MOVE that fails on the same source
    # reads the mark that the MOVE sets in the cycle of its read.
    await break_word(bench, word)
    raise_on_accept(bench, lambda accept: accept.op.kind == SOP_MOVE and accept.op.src == word,
                    lambda accept: [(1, "adram", word)])
    bench.send(move(word, spare, 0))
    await bench.drain()
    assert counted(bench, errors) == [word], f"counted {counted(bench, errors)}"
    gap = bench.accepts[-1].cycle - bench.accepts[-2].cycle
    assert bench.accepts[-1].source == "adram" and gap == 1, f"refresh taken {gap} cycles behind the MOVE"

    # A WRITE that plants two flips clears the mark, so the CHECK right
    # behind it counts and the one after it does not.
    bench.inject.shadow = 2
    bench.send(entry(bench, word, 0), Op(SOP_CHECK, src=word), Op(SOP_CHECK, src=word))
    await bench.drain()
    assert counted(bench, errors) == [word] * 2
    assert statuses(bench.responses[-3:]) == [SOP_OK, SOP_SHADOW_ERR, SOP_SHADOW_ERR]

    # Find, clear, find of a clean word, back to back
    bench.send(Op(SOP_CHECK, src=word), entry(bench, word, 0), Op(SOP_CHECK, src=word),
               Op(SOP_INVALIDATE, dst=word), Op(SOP_CHECK, src=word))
    await bench.drain()
    assert statuses(bench.responses[-5:]) == [SOP_SHADOW_ERR, SOP_OK, SOP_OK, SOP_OK, SOP_OK]
    assert counted(bench, errors) == [word] * 2
    bench.check()
