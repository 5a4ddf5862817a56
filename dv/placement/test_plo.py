import pytest

from .explore import acl_rule, explore_acls, random_acls
from .harness import AclRun
from .ops import KEY_MISSING, MALFORMED, MOVE, REWRITE, TABLE_FULL


def moves(outcome):
    return sum(1 for op in outcome.ops if op.kind == MOVE)


def test_insert_shifts_one_entry_per_class():
    run = AclRun(12, 6)
    for rule_id, klass in enumerate([0, 1, 2, 2, 3, 4, 5]):
        run.insert(acl_rule(rule_id, klass))
    outcome = run.insert(acl_rule(7, 0))
    assert moves(outcome) == 2
    assert [str(op) for op in outcome.ops][:2] == ["MOVE(2, 4)", "MOVE(1, 2)"]
    outcome = run.insert(acl_rule(8, 5))
    assert moves(outcome) == 2


def test_delete_ripples_to_pool():
    run = AclRun(12, 6)
    for rule_id, klass in enumerate([0, 0, 1, 2, 3, 5, 5]):
        run.insert(acl_rule(rule_id, klass))
    outcome = run.delete(0)
    assert moves(outcome) == 3
    assert outcome.ops[0].commit and outcome.ops[-1].kind == "INVALIDATE"


def test_full_table_replace_and_errors():
    run = AclRun(4, 4)
    for rule_id, klass in enumerate([0, 3, 1, 2]):
        run.insert(acl_rule(rule_id, klass))
    assert run.insert(acl_rule(9, 1)).status == TABLE_FULL
    outcome = run.insert(acl_rule(2, 1, 1))
    assert outcome.status == REWRITE and len(outcome.ops) == 1
    assert run.insert(acl_rule(2, 0)).status == MALFORMED
    assert run.delete(9).status == KEY_MISSING


def test_exhaustive_four_slots_four_classes():
    report = explore_acls(4, 4, 5, rule_ids=5)
    assert report.states > 30000
    assert report.most_moves == 2


@pytest.mark.parametrize("seed", range(3))
def test_random_long(seed):
    report, run = random_acls(32, 8, 3000, seed)
    assert report.most_moves <= 4
    assert len(run.rules) > 16
