import random

import pytest

from .cao import HARDWARE, Route, parse_prefix
from .checks import CheckFailure, replay
from .explore import all_prefixes, explore_routes, random_routes
from .harness import RouteRun
from .ops import AD_WRITE, INVALIDATE, KEY_MISSING, MOVE, REWRITE, TABLE_FULL, WRITE, SlotOp

SAMPLE = [parse_prefix(text) for text in
          ("/0", "0/1", "1/1", "00/2", "01/2", "000/3", "001/3", "0000/4", "0001/4")]

S2_ROOTS_FIRST = (["/0", "0/1"] + [f"{bits}/3" for bits in ("000", "001", "010", "011")]
                  + [f"{bits}/4" for bits in ("0000", "0010", "0100", "0110")]
                  + [f"{bits}/5" for bits in ("00000", "00100", "01000", "01100")])
S2_LEAVES_FIRST = S2_ROOTS_FIRST[10:] + S2_ROOTS_FIRST[6:10] + S2_ROOTS_FIRST[2:6] + ["0/1", "/0"]


def build(width, slots, texts, **options):
    run = RouteRun(width, slots, options=options)
    for text in texts:
        run.insert(parse_prefix(text), 1)
    return run


def moves(outcome):
    return sum(1 for op in outcome.ops if op.kind == MOVE)


# DIRECTED


def test_chain_of_five_then_two_deletes():
    run = build(5, 8, ["0/1", "00/2", "000/3", "0000/4", "00000/5"])
    assert [entry.prefix.length for entry in run.table.array.slots if entry] == [5, 4, 3, 2, 1]
    assert run.table.pool_first == 3 and run.table.pool_end == 6

    run.delete(parse_prefix("0/1"))
    outcome = run.delete(parse_prefix("00/2"))
    assert outcome.hops == 1
    assert moves(outcome) == 1
    assert run.findings == []


def test_insert_above_moves_ancestors_down():
    run = build(4, 8, ["0/1", "00/2", "000/3"])
    outcome = run.insert(parse_prefix("0000/4"), 1)
    assert [str(op) for op in outcome.ops] == ["MOVE(1, 6)", "MOVE(0, 1)", "WRITE(0, 0000/4:1) commit"]


def test_insert_below_moves_highest_children_up():
    run = build(4, 8, ["00/2", "01/2", "0/1"])
    slots = run.table.array.slots
    assert slots[7].prefix == parse_prefix("0/1") or slots[0].prefix == parse_prefix("0/1")
    outcome = run.insert(parse_prefix("/0"), 1)
    assert outcome.ops[-1].commit
    assert run.findings == []


def test_delete_absent_and_rewrite():
    run = build(4, 8, ["0/1", "00/2"])
    outcome = run.delete(parse_prefix("1/1"))
    assert outcome.status == KEY_MISSING and outcome.ops == []
    outcome = run.insert(parse_prefix("00/2"), 7)
    assert outcome.status == REWRITE
    assert [op.kind for op in outcome.ops] == [AD_WRITE]


@pytest.mark.parametrize("seed", range(6))
def test_fill_to_every_slot(seed):
    rng = random.Random(seed)
    prefixes = all_prefixes(4)
    rng.shuffle(prefixes)
    run = RouteRun(4, 8)
    for prefix in prefixes[:8]:
        assert run.insert(prefix, 1).status == "OK"
    assert all(entry is not None for entry in run.table.array.slots)

    outcome = run.insert(prefixes[8], 1)
    assert outcome.status == TABLE_FULL and outcome.ops == []
    outcome = run.insert(prefixes[3], 9)
    assert outcome.status == REWRITE and len(outcome.ops) == 1
    assert run.findings == []


def test_s2_layout_is_reached_and_legal():
    run = build(5, 16, S2_ROOTS_FIRST)
    below = [entry.prefix for entry in run.table.array.slots[run.table.pool_end:]]
    assert below == [parse_prefix("0/1"), parse_prefix("/0")]
    assert run.findings == []


def s2_deletes():
    run = build(5, 16, S2_ROOTS_FIRST)
    first = run.delete(parse_prefix("/0"))
    second = run.delete(parse_prefix("0/1"))
    return run, first, second


def test_s2_restore_cost():
    run, first, second = s2_deletes()
    assert moves(first) == 1 and first.hops == 0
    assert second.hops == 4 and moves(second) == 6
    assert [finding.kind for finding in run.findings] == ["moves"]


@pytest.mark.xfail(strict=True, reason="S2: four chains of three above the pool need four restore hops")
def test_s2_delete_within_bound():
    run, _, _ = s2_deletes()
    assert run.findings == []


def test_root_over_many_chains_measured():
    run = build(5, 16, S2_LEAVES_FIRST)
    assert [(finding.kind, len(finding.sequence)) for finding in run.findings] == [("distance", 14)]


@pytest.mark.xfail(strict=True, reason="a new root over several unbalanced chains keeps at most one of them")
def test_root_over_many_chains_keeps_distance():
    run = build(5, 16, S2_LEAVES_FIRST)
    assert run.findings == []


# EXHAUSTIVE


def test_exhaustive_sample_depth_six():
    report = explore_routes(4, 8, 6, prefixes=SAMPLE)
    assert report.states > 6000
    assert not report.counts, "\n".join(report.lines())


def test_exhaustive_three_bit_depth_three():
    report = explore_routes(3, 8, 3)
    assert not report.counts, "\n".join(report.lines())


# RANDOM


@pytest.fixture(scope="module")
def random_reports():
    return [random_routes(6, 24, 1000, seed)[0] for seed in range(2)]


def test_random_hitless(random_reports):
    for report in random_reports:
        assert report.commands == 1000


@pytest.mark.xfail(strict=True, reason="distance and move bound findings listed in doc/placement.rst")
def test_random_invariants(random_reports):
    for report in random_reports:
        assert not report.counts, "\n".join(report.lines())


# CHECKER SELF TEST


def test_replay_rejects_bad_sequences():
    run = build(4, 8, ["0/1", "00/2", "000/3"])
    start = list(run.table.array.slots)
    rules = set(run.rules.values())
    new = Route(parse_prefix("0000/4"), 1)
    good = [SlotOp(MOVE, 6, src=1), SlotOp(MOVE, 1, src=0), SlotOp(WRITE, 0, entry=new, commit=True)]
    replay(run.spec, start, good, rules, rules | {new})

    early = [SlotOp(WRITE, 0, entry=new, commit=True), SlotOp(MOVE, 6, src=1), SlotOp(MOVE, 1, src=0)]
    reversed_chain = [SlotOp(MOVE, 1, src=0), SlotOp(MOVE, 6, src=1), SlotOp(WRITE, 0, entry=new, commit=True)]
    no_commit = [SlotOp(MOVE, 6, src=1), SlotOp(MOVE, 1, src=0), SlotOp(WRITE, 0, entry=new)]
    left_copy = [SlotOp(MOVE, 6, src=1), SlotOp(MOVE, 5, src=0), SlotOp(WRITE, 0, entry=new, commit=True)]
    for ops in (early, reversed_chain, no_commit, left_copy):
        with pytest.raises(CheckFailure):
            replay(run.spec, start, ops, rules, rules | {new})


# HARDWARE MODE
# Side choice over LC(q) and at most one restore hop. Every check of the
# harness still raises, and so does a command over the move cap. The
# distance lapses are counted and printed, never failed.

T2_SEQUENCE = (["0/1", "000/3", "0000/4", "00000/5", "00/2"], "0000/4", "1/1", "00000/5")


def lapse_lines(name, report):
    counts = ", ".join(f"{kind} {count}" for kind, count in sorted(report.counts.items())) or "none"
    return [f"{name}: lapses {counts}"] + report.lines()


def test_hardware_r8_one_hop():
    run = build(5, 8, ["0/1", "00/2", "000/3", "0000/4", "00000/5"], **HARDWARE)
    run.delete(parse_prefix("0/1"))
    outcome = run.delete(parse_prefix("00/2"))
    assert outcome.hops == 1 and moves(outcome) == 1
    assert [str(op) for op in outcome.ops] == ["INVALIDATE(7) commit", "MOVE(2, 7)", "INVALIDATE(2)"]
    assert run.findings == []


def test_hardware_t2_hop_leaves_no_stale_copy():
    inserts, first, middle, last = T2_SEQUENCE
    run = build(5, 8, inserts, **HARDWARE)
    run.delete(parse_prefix(first))
    run.insert(parse_prefix(middle), 1)
    outcome = run.delete(parse_prefix(last))
    assert [str(op) for op in outcome.ops] == [
        "INVALIDATE(0) commit", "MOVE(1, 0)", "INVALIDATE(1)", "MOVE(5, 1)", "INVALIDATE(5)"]
    assert outcome.hops == 1
    live = [entry.prefix for entry in run.table.array.slots if entry is not None]
    assert len(live) == len(set(live)) == len(run.rules)
    assert run.findings == []


def test_hardware_failed_hop_check_skips_the_hop():
    run = build(5, 8, ["0/1", "00/2", "000/3", "0000/4", "00000/5"], **HARDWARE)
    run.delete(parse_prefix("0/1"))
    prefix = parse_prefix("00/2")
    outcome = run._run(("delete", str(prefix)), lambda: run.table.delete(prefix, hop_fails=True), prefix, None)
    assert outcome.hops == 0 and [op.kind for op in outcome.ops] == [INVALIDATE]
    assert run.table.lapse == "check failed"


def test_hardware_side_choice_counts_lc_of_new_key():
    # Case I with 00/2 as the mover. Leaving 00/2 out, LC(001/3) has 0/1 below
    # and 001/3 above, a tie, so 00/2 stays above. LC(00/2) holds 000/3 and
    # 0000/4 above and would send it below.
    sequence = ["/0", "0/1", "00/2", "000/3", "0000/4"]
    outcomes = []
    for options in (HARDWARE, {"restore": "one_hop"}):
        run = build(5, 8, sequence, **options)
        run.delete(parse_prefix("/0"))
        outcomes.append([str(op) for op in run.insert(parse_prefix("001/3"), 1).ops])
    assert outcomes == [["MOVE(2, 3)", "WRITE(2, 001/3:1) commit"],
                        ["MOVE(2, 6)", "WRITE(2, 001/3:1) commit"]]


def test_hardware_exhaustive_sample_depth_six(capsys):
    report = explore_routes(4, 8, 6, prefixes=SAMPLE, **HARDWARE)
    assert report.states > 6000
    with capsys.disabled():
        print("\n" + "\n".join(lapse_lines("hardware, sample to depth 6", report)))


def test_hardware_exhaustive_three_bit_depth_three(capsys):
    report = explore_routes(3, 8, 3, **HARDWARE)
    with capsys.disabled():
        print("\n" + "\n".join(lapse_lines("hardware, 3-bit keys to depth 3", report)))


@pytest.mark.parametrize("seed", range(4))
def test_hardware_random(seed, capsys):
    report, run = random_routes(6, 24, 1000, seed, **HARDWARE)
    assert report.commands == 1000
    assert max(run.moves) <= 6
    with capsys.disabled():
        print("\n" + "\n".join(lapse_lines(f"hardware, random seed {seed}", report)))


def test_hardware_s2_counts_one_hop():
    run = build(5, 16, S2_ROOTS_FIRST, **HARDWARE)
    run.delete(parse_prefix("/0"))
    outcome = run.delete(parse_prefix("0/1"))
    assert outcome.hops <= 1
    assert "distance" in {finding.kind for finding in run.findings}
