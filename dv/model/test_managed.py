import pytest

from solmodel import (
    LAYOUT,
    Completion,
    Placement,
    Profile,
    Reason,
    Reg,
    Status,
    Table,
    TcamModel,
    acl_delete,
    acl_insert,
    bank_move,
    hit_query_rule,
    result_word,
    slot_write,
    table_mode,
)
from solmodel.spec import Opcode

# Profile 3 searches A4 with key bytes 0 to 19 taken from header bytes 0 to 19
A4_PROFILE = 3
A4_WIDTH = 160


def byte_rule(position, value):
    """Value and mask of an A4 rule that cares about one key byte."""
    shift = A4_WIDTH - 8 - 8 * position
    return value << shift, 0xFF << shift


def header_with(*pairs):
    header = 0
    for position, value in pairs:
        header |= value << (8 * position)
    return header


class Harness:
    def __init__(self, config=LAYOUT):
        self.model = TcamModel(config)
        self.model.set_profile(
            A4_PROFILE, Profile(acl_en=True, default_action=0xDEF, acl_byte_sel=list(range(20)) + [37] * 20)
        )
        self.seq = 0
        self.cycle = 100

    def run(self, beats, seen=None, placement=None):
        return self.model.command(beats, self.seq, seen=seen, placement=placement)

    def answers(self, header):
        return self.model.answers(self.cycle, header, A4_PROFILE)

    def lookup(self, header, pick=0):
        answers = self.answers(header)
        self.model.accept_lookup(self.seq, self.cycle, answers[pick])
        self.seq += 1
        self.cycle += 1
        return answers[pick]


@pytest.fixture
def managed():
    h = Harness()
    assert h.run(table_mode(1, Table.A4, True)).status == Status.OK
    assert h.run(bank_move(2, 0, Table.A4)).status == Status.OK
    return h


def insert(h, rule_id, rule_class, position, value, action, table=Table.A4, seen=None):
    rule_value, rule_mask = byte_rule(position, value)
    return h.run(acl_insert(0x40, table, rule_class, rule_id, action, rule_value, rule_mask), seen=seen)


def test_table_mode_on_every_table():
    h = Harness()
    assert h.run(table_mode(1, Table.A6, True)).status == Status.OK
    assert h.model.read_register(Reg.TABLE_MODES).value == 0x8
    assert h.run(table_mode(2, Table.R6, True)).status == Status.OK
    assert h.model.read_register(Reg.TABLE_MODES).value == 0xA
    assert h.run(table_mode(3, Table.A6, False)).status == Status.OK
    assert h.run(table_mode(4, Table.R6, False)).status == Status.OK
    assert h.model.read_register(Reg.TABLE_MODES).value == 0


def test_insert_without_bank_is_full():
    h = Harness()
    h.run(table_mode(1, Table.A4, True))
    done = insert(h, 5, 0, 1, 0x11, 0x500)
    assert done.status == Status.TABLE_FULL and done.moves == 0
    assert h.model.read_register(Reg.CMD_ERR_CNT).value == 1


def test_best_class_wins_and_ties_are_free(managed):
    h = managed
    insert(h, 10, 7, 1, 0x11, 0x100)
    insert(h, 11, 3, 2, 0x22, 0x200)
    insert(h, 12, 3, 3, 0x33, 0x300)
    only_class7 = header_with((1, 0x11))
    assert [a.result >> 36 & 0xFFFFFF for a in h.answers(only_class7)] == [0x100]
    both = header_with((1, 0x11), (2, 0x22))
    assert [a.result >> 36 & 0xFFFFFF for a in h.answers(both)] == [0x200]
    tie = header_with((1, 0x11), (2, 0x22), (3, 0x33))
    assert sorted(a.result >> 36 & 0xFFFFFF for a in h.answers(tie)) == [0x200, 0x300]
    miss = h.answers(0)
    assert miss[0].result == result_word(0, 0, 0xDEF, False, False, False, False)
    assert h.model.read_register(Reg.UPDATE_CNT + 16 * Table.A4).value == 3


def test_hit_bits_follow_the_rule_that_won(managed):
    h = managed
    insert(h, 10, 3, 2, 0x22, 0x200)
    insert(h, 11, 3, 3, 0x33, 0x300)
    tie = header_with((2, 0x22), (3, 0x33))
    answers = h.answers(tie)
    chosen = next(index for index, a in enumerate(answers) if a.acl.entry.rule_id == 11)
    h.lookup(tie, pick=chosen)
    assert h.run(hit_query_rule(1, Table.A4, 10)).hit == 0
    assert h.run(hit_query_rule(2, Table.A4, 11, clear=True)).hit == 1
    assert h.run(hit_query_rule(3, Table.A4, 11)).hit == 0
    h.lookup(header_with((3, 0x33)))
    insert(h, 11, 3, 3, 0x34, 0x301)
    assert h.run(hit_query_rule(4, Table.A4, 11)).hit == 0
    missing = h.run(hit_query_rule(5, Table.A4, 99))
    assert missing.status == Status.KEY_MISSING and missing.hit == 0


def test_equal_actions_leave_the_hit_bit_open(managed):
    h = managed
    insert(h, 20, 1, 2, 0x22, 0x777)
    insert(h, 21, 1, 3, 0x33, 0x777)
    h.lookup(header_with((2, 0x22), (3, 0x33)))
    seen = Completion(Opcode.HIT_QUERY, Status.OK, 6, h.seq, hit=1)
    assert h.run(hit_query_rule(6, Table.A4, 21), seen=seen).hit == 1
    seen = Completion(Opcode.HIT_QUERY, Status.OK, 7, h.seq, hit=0)
    assert h.run(hit_query_rule(7, Table.A4, 20), seen=seen).hit == 0


def test_rule_ids_and_classes(managed):
    h = managed
    h.run(table_mode(1, Table.A6, True))
    insert(h, 30, 4, 1, 0x44, 0x400)
    wrong_class = insert(h, 30, 5, 1, 0x44, 0x401)
    assert wrong_class.status == Status.MALFORMED and wrong_class.detail == Reason.RULE_CLASS
    other_table = h.run(acl_insert(0x41, Table.A6, 4, 30, 0x402, 0, 0))
    assert other_table.detail == Reason.RULE_CLASS
    assert h.run(acl_delete(0x42, Table.A6, 30)).status == Status.KEY_MISSING
    assert h.run(acl_delete(0x43, Table.A4, 31)).status == Status.KEY_MISSING
    assert h.run(acl_delete(0x44, Table.A4, 30)).status == Status.OK
    assert h.run(acl_delete(0x45, Table.A4, 30)).status == Status.KEY_MISSING
    no_bank = h.run(acl_insert(0x46, Table.A6, 0, 1, 0, 0, 0))
    assert no_bank.status == Status.TABLE_FULL
    assert h.run(slot_write(0x47, Table.A4, 0, 0, 0, 0, 0)).detail == Reason.TABLE_MODE


def test_full_table_and_replace(managed):
    h = managed
    capacity = LAYOUT.entries_per_bank(Table.A4)
    for rule_id in range(capacity):
        assert insert(h, rule_id, rule_id % 64, 1, rule_id, 0x1000 + rule_id).status == Status.OK
    full = insert(h, capacity, 0, 1, 0x99, 0x9999)
    assert full.status == Status.TABLE_FULL and full.moves == 0
    assert insert(h, 0, 0, 2, 0x5, 0x2000).status == Status.OK
    assert h.model.read_register(Reg.VALID_COUNT).value == 2 * capacity
    h.run(bank_move(3, 1, 4))

    # The pool closed at the middle of bank 0, so the bank goes in before it and the upper half slides up
    middle = capacity // 2
    closed = Placement(pools={Table.A4: [(middle, middle)]}, valid={0: 2 * capacity})
    joined = h.run(bank_move(4, 1, Table.A4, 1), placement=closed)
    assert joined.status == Status.OK and joined.moves == middle
    assert h.model.banks[1].rank == 0 and h.model.banks[0].rank == 1
    assert h.model.capacity(Table.A4) == 2 * capacity

    # The new bank takes a full table's worth of rules
    for rule_id in range(capacity, 2 * capacity):
        assert insert(h, rule_id, rule_id % 64, 1, rule_id, 0x1000 + rule_id).status == Status.OK
    full = insert(h, 2 * capacity, 0, 1, 0x99, 0x9999)
    assert full.status == Status.TABLE_FULL and full.moves == 0
    assert len(h.model.held(Table.A4)) == 2 * capacity


def test_moves_count_the_classes_towards_the_pool(managed):
    h = managed
    assert insert(h, 1, 9, 1, 0x1, 0x1).moves == 0
    assert insert(h, 2, 20, 1, 0x2, 0x2).moves == 0
    assert insert(h, 3, 20, 1, 0x3, 0x3).moves == 0
    assert insert(h, 4, 31, 1, 0x4, 0x4).moves == 0
    seen = Completion(Opcode.ACL_INSERT, Status.OK, 0x40, 0, moves=17)
    assert insert(h, 5, 3, 1, 0x5, 0x5, seen=seen).moves == 3
    assert insert(h, 6, 40, 1, 0x6, 0x6).moves == 0
    assert insert(h, 7, 63, 1, 0x7, 0x7).moves == 1
    assert insert(h, 8, 32, 1, 0x8, 0x8).moves == 0

    # Whether a class's own hole takes a move depends on the order inside the class
    seen = Completion(Opcode.ACL_DELETE, Status.OK, 0x48, 0, moves=1)
    assert h.run(acl_delete(0x48, Table.A4, 2), seen=seen).moves == 1
    assert insert(h, 10, 20, 1, 0xA, 0xA).moves == 1
    seen = Completion(Opcode.ACL_DELETE, Status.OK, 0x48, 0, moves=2)
    assert h.run(acl_delete(0x48, Table.A4, 3), seen=seen).moves == 2
    seen = Completion(Opcode.ACL_DELETE, Status.OK, 0x48, 0, moves=5)
    assert h.run(acl_delete(0x48, Table.A4, 5), seen=seen).moves == 3
    assert h.run(acl_delete(0x48, Table.A4, 7)).moves == 2
    assert h.run(acl_delete(0x48, Table.A4, 1)).moves == 2
    seen = Completion(Opcode.ACL_INSERT, Status.OK, 0x40, 0, moves=4)
    assert insert(h, 9, 9, 1, 0x9, 0x9, seen=seen).moves == 2


def test_bank_moves_of_managed_tables(managed):
    h = managed
    assert h.run(bank_move(1, 1, Table.A4, 0)).status == Status.OK
    assert h.model.banks[1].rank == 0 and h.model.banks[0].rank == 1
    insert(h, 7, 0, 1, 0x7, 0x7)
    per_bank = LAYOUT.entries_per_bank(Table.A4)

    # Either bank can hold the rule, so leaving gives reason 12 or succeeds
    assert h.model.check_options(bank_move(2, 1, 4)) == [0, Reason.BANK_NOT_EMPTY]
    assert h.model.read_register(Reg.VALID_COUNT).accepts(2, 0)
    seen = Completion(Opcode.BANK_MOVE, Status.MALFORMED, 2, 0, detail=Reason.BANK_NOT_EMPTY)
    assert h.run(bank_move(2, 1, 4), seen=seen).detail == Reason.BANK_NOT_EMPTY

    # An upper class rule sits at position 0, in bank 1
    at_first = Placement(pools={Table.A4: [(1, 2 * per_bank)]}, valid={0: 0, 1: 2})
    assert h.run(bank_move(2, 1, 4), placement=at_first).detail == Reason.BANK_NOT_EMPTY
    left = h.run(bank_move(3, 0, 4), placement=at_first)
    assert left.status == Status.OK and left.moves == 0
    assert h.model.capacity(Table.A4) == per_bank and h.model.banks[1].rank == 0
    assert h.model.read_register(Reg.VALID_COUNT + 4).value == 2

    # Rank 0 does not meet the pool [1, E), so the bank is clamped to rank 1
    joined = h.run(bank_move(4, 0, Table.A4, 0), placement=Placement(pools={Table.A4: [(1, per_bank)]}))
    assert joined.status == Status.OK and joined.moves == 0
    assert h.model.banks[1].rank == 0 and h.model.banks[0].rank == 1
    assert h.model.capacity(Table.A4) == 2 * per_bank
    left = h.run(bank_move(5, 0, 4), placement=Placement(pools={Table.A4: [(1, 2 * per_bank)]}, valid={0: 0}))
    assert left.status == Status.OK and h.model.capacity(Table.A4) == per_bank

    # Two rules above the pool and one below it: the one below is nearer, so it slides down past the new bank
    insert(h, 8, 2, 2, 0x8, 0x8)
    insert(h, 9, 40, 3, 0x9, 0x9)
    inside = Placement(pools={Table.A4: [(2, per_bank - 1)]}, valid={1: 6})
    joined = h.run(bank_move(6, 0, Table.A4, 0), placement=inside)
    assert joined.status == Status.OK and joined.moves == 1
    assert h.model.banks[1].rank == 0 and h.model.banks[0].rank == 1
    assert h.model.capacity(Table.A4) == 2 * per_bank
    assert insert(h, 10, 63, 4, 0xA, 0xA).status == Status.OK
    assert len(h.model.held(Table.A4)) == 4

    # Emptied, the table gives its banks back
    for tag, rule_id in enumerate((7, 8, 9, 10), 7):
        assert h.run(acl_delete(tag, Table.A4, rule_id)).status == Status.OK
    assert h.run(bank_move(11, 1, 4)).status == Status.OK
    assert h.run(bank_move(12, 0, 4)).status == Status.OK
    assert h.run(table_mode(13, Table.A4, False)).status == Status.OK


def test_hit_register_clear_of_a_managed_row_opens_the_bits(managed):
    h = managed
    insert(h, 8, 0, 1, 0x8, 0x8)
    h.lookup(header_with((1, 0x8)))
    assert h.model.read_register(Reg.HIT).care == 0
    h.model.write_register(Reg.HIT, 1)
    seen = Completion(Opcode.HIT_QUERY, Status.OK, 9, h.seq, hit=0)
    assert h.run(hit_query_rule(9, Table.A4, 8), seen=seen).hit == 0


def test_the_freeze_comes_before_every_state_check(managed):
    h = managed
    insert(h, 30, 4, 1, 0x44, 0x400)
    h.model.frozen[Table.A4] = True
    seen = Completion(Opcode.ACL_INSERT, Status.MALFORMED, 0x40, 0, detail=Reason.RULE_CLASS)
    wrong_class = insert(h, 30, 5, 1, 0x44, 0x401, seen=seen)
    assert wrong_class.status == Status.SHADOW_ERROR and wrong_class.detail == 1 << 17
    assert h.run(acl_delete(0x42, Table.A4, 31)).detail == 1 << 17
    out_of_range = insert(h, 31, 70, 1, 0x44, 0x402)
    assert out_of_range.status == Status.MALFORMED and out_of_range.detail == Reason.CLASS_RANGE
