import pytest

from solmodel import (
    LAYOUT,
    OKAY,
    REFRESH_BOUND,
    REFRESH_SEEN,
    SLVERR,
    ModelError,
    Profile,
    Reason,
    Reg,
    Status,
    Table,
    TcamModel,
    bank_move,
    hit_query,
    result_word,
    route_delete,
    route_insert,
    slot_write,
    table_mode,
    acl_insert,
    acl_delete,
)
from solmodel.spec import SEQ_MODULUS, Opcode, seq_add, seq_before, seq_diff

FULL80 = (1 << 80) - 1
VRF_MASK_R4 = ((1 << 12) - 1) << 68


def r4_value(vrf, address):
    return (vrf << 68) | (address << 36)


def r4_mask(length):
    return VRF_MASK_R4 | ((((1 << length) - 1) << (32 - length)) << 36)


def header_v4(vrf, address):
    # VRF at byte 0, address at byte 2, as in route_profile().
    return (vrf >> 8) | (vrf & 0xFF) << 8 | int.from_bytes(address.to_bytes(4, "big"), "little") << 16


def route_profile(default_next_hop=0x777):
    return Profile(route_en=True, vrf_offset=0, addr_offset=2, default_next_hop=default_next_hop)


class Harness:
    """Drives the model the way the testbench does, one sequence number at a time."""

    def __init__(self, config=None, seq_start=0):
        self.model = TcamModel(config, seq_start=seq_start) if config else TcamModel(seq_start=seq_start)
        self.seq = seq_start
        self.cycle = 100

    def run(self, beats):
        completion = self.model.command(beats, self.seq)
        return completion

    def lookup(self, header, tuser):
        answers = self.model.answers(self.cycle, header, tuser)
        assert len(answers) == 1
        self.model.accept_lookup(self.seq, self.cycle, answers[0])
        self.seq = seq_add(self.seq, 1)
        self.cycle += 1
        return answers[0]


@pytest.fixture
def harness():
    h = Harness()
    h.model.set_profile(0, route_profile())
    return h


def test_empty_table_gives_defaults(harness):
    answer = harness.lookup(header_v4(5, 0x0A000001), 0x12340)
    assert answer.result == result_word(0x1234, 0x777, 0, False, False, False, False)


def test_slot_write_needs_a_bank(harness):
    completion = harness.run(slot_write(1, Table.R4, 0, 0, r4_value(5, 0x0A000000), r4_mask(8), 9))
    assert completion.status == Status.MALFORMED
    assert completion.detail == Reason.BANK_OWNER
    assert completion.opcode == Opcode.SLOT_WRITE
    assert completion.tag == 1


def test_route_hit_and_miss(harness):
    assert harness.run(bank_move(1, 3, Table.R4, 0)).status == Status.OK
    done = harness.run(slot_write(2, Table.R4, 3, 10, r4_value(5, 0x0A000000), r4_mask(8), 0xABCDEF))
    assert done.status == Status.OK and done.detail == 0 and done.moves == 0
    hit = harness.lookup(header_v4(5, 0x0A0B0C0D), 0x00010)
    assert hit.result == result_word(1, 0xBCDEF, 0, True, False, False, False)
    assert hit.route.slot == (3, 10)
    miss = harness.lookup(header_v4(6, 0x0A0B0C0D), 0x00020)
    assert miss.result == result_word(2, 0x777, 0, False, False, False, False)
    assert harness.model.valid_rows(3) == 1


def test_table_order_rank_then_row(harness):
    harness.run(bank_move(1, 3, Table.R4, 0))
    harness.run(bank_move(2, 1, Table.R4, 0))
    assert harness.model.banks[1].rank == 0 and harness.model.banks[3].rank == 1
    harness.run(slot_write(3, Table.R4, 3, 0, r4_value(5, 0x0A000000), r4_mask(8), 0x300))
    harness.run(slot_write(4, Table.R4, 1, 200, r4_value(5, 0x0A000000), r4_mask(16), 0x100))
    harness.run(slot_write(5, Table.R4, 1, 7, r4_value(5, 0x0A000000), r4_mask(8), 0x107))
    answer = harness.lookup(header_v4(5, 0x0A000001), 0)
    assert answer.route.slot == (1, 7)
    harness.run(slot_write(6, Table.R4, 1, 7, 0, 0, 0, valid=False))
    answer = harness.lookup(header_v4(5, 0x0A000001), 0)
    assert answer.route.slot == (1, 200)
    answer = harness.lookup(header_v4(5, 0x0A010001), 0)
    assert answer.route.slot == (3, 0)
    assert answer.route.rank == 1


def test_bank_move_ranks():
    model = TcamModel()
    seq = 0
    for tag, (bank, rank) in enumerate([(4, 0), (5, 0), (6, 9)]):
        assert model.command(bank_move(tag, bank, Table.A4, rank), seq).status == Status.OK
    ranks = {b: model.banks[b].rank for b in (4, 5, 6)}
    assert ranks == {5: 0, 4: 1, 6: 2}
    model.command(bank_move(7, 5, 4), seq)
    assert not model.banks[5].assigned
    assert {b: model.banks[b].rank for b in (4, 6)} == {4: 0, 6: 1}
    model.command(bank_move(8, 6, Table.A4, 0), seq)
    assert {b: model.banks[b].rank for b in (4, 6)} == {6: 0, 4: 1}
    model.command(bank_move(9, 4, Table.R6, 3), seq)
    assert model.banks[4].table == Table.R6 and model.banks[4].rank == 0
    assert model.banks[6].rank == 0
    assert model.read_register(Reg.BANK_MAP + 4).value == 0x00C000A0
    assert model.read_register(Reg.BANK_MAP).value == 0


def test_bank_map_register_bytes():
    model = TcamModel()
    model.command(bank_move(0, 2, Table.A6, 0), 0)
    model.command(bank_move(0, 1, Table.R6, 0), 0)
    model.command(bank_move(0, 0, Table.R6, 1), 0)
    assert model.read_register(Reg.BANK_MAP).value == 0x00E0A0A1


def test_bank_move_refused_while_bank_holds_rows(harness):
    harness.run(bank_move(1, 2, Table.R4, 0))
    harness.run(slot_write(2, Table.R4, 2, 5, r4_value(1, 0), r4_mask(0), 1))
    completion = harness.run(bank_move(3, 2, Table.R6, 0))
    assert completion.status == Status.MALFORMED and completion.detail == Reason.BANK_NOT_EMPTY
    harness.run(slot_write(4, Table.R4, 2, 5, 0, 0, 0, valid=False))
    assert harness.run(bank_move(5, 2, Table.R6, 0)).status == Status.OK


def test_slot_write_then_move_in_both_orders(harness):
    harness.run(bank_move(1, 8, Table.R4, 0))
    harness.run(bank_move(2, 8, Table.A4, 0))
    done = harness.run(slot_write(3, Table.R4, 8, 0, r4_value(1, 0), r4_mask(0), 1))
    assert done.detail == Reason.BANK_OWNER
    harness.run(bank_move(4, 8, Table.R4, 0))
    assert harness.run(slot_write(5, Table.R4, 8, 0, r4_value(1, 0), r4_mask(0), 1)).status == Status.OK
    assert harness.run(bank_move(6, 8, Table.A4, 0)).detail == Reason.BANK_NOT_EMPTY


def test_sequence_alignment(harness):
    harness.run(bank_move(1, 0, Table.R4, 0))
    header = header_v4(5, 0x0A000001)
    before = harness.lookup(header, 0)
    assert before.route is None
    harness.run(slot_write(2, Table.R4, 0, 0, r4_value(5, 0x0A000000), r4_mask(8), 0x42))
    after = harness.lookup(header, 0)
    assert after.route.slot == (0, 0)
    with pytest.raises(ModelError):
        harness.model.command(hit_query(3, Table.R4, 0, 0), harness.seq - 1)


def test_sequence_order_modulo():
    assert seq_diff(0, SEQ_MODULUS - 1) == 1
    assert seq_diff(SEQ_MODULUS - 1, 0) == -1
    assert seq_before(SEQ_MODULUS - 16, 5) and not seq_before(5, SEQ_MODULUS - 16)
    assert not seq_before(7, 7)
    assert seq_add(SEQ_MODULUS - 1, 3) == 2


def test_sequence_wrap():
    h = Harness(seq_start=SEQ_MODULUS - 2)
    model = h.model
    model.set_profile(0, route_profile())
    header = header_v4(5, 0x0A000001)
    assert model.read_register(Reg.SEQ).value == SEQ_MODULUS - 2
    assert h.run(bank_move(1, 0, Table.R4, 0)).commit_seq == SEQ_MODULUS - 2
    assert h.lookup(header, 0).route is None
    assert h.lookup(header, 0).route is None
    assert h.seq == 0 and model.read_register(Reg.SEQ).value == 0

    # Two commits at 0, seen from lookup 0 on
    assert h.run(slot_write(2, Table.R4, 0, 0, r4_value(5, 0x0A000000), r4_mask(8), 0x42)).commit_seq == 0
    assert h.run(hit_query(3, Table.R4, 0, 0)).commit_seq == 0
    assert h.lookup(header, 0).route.slot == (0, 0)
    assert model.read_register(Reg.SEQ).value == 1

    # A commit behind the last one modulo 2^32 is out of order
    with pytest.raises(ModelError):
        model.command(hit_query(4, Table.R4, 0, 0), SEQ_MODULUS - 1)
    model.reset()
    assert model.next_seq == SEQ_MODULUS - 2 and model.read_register(Reg.SEQ).value == SEQ_MODULUS - 2


def test_hit_bits_and_hit_query(harness):
    harness.run(bank_move(1, 1, Table.R4, 0))
    harness.run(slot_write(2, Table.R4, 1, 4, r4_value(5, 0x0A000000), r4_mask(8), 0x42))
    assert harness.run(hit_query(3, Table.R4, 1, 4)).hit == 0
    harness.lookup(header_v4(5, 0x0A000001), 0)
    assert harness.model.read_register(Reg.HIT + 4 * 8).value == 1 << 4
    assert harness.run(hit_query(4, Table.R4, 1, 4, clear=False)).hit == 1
    assert harness.run(hit_query(5, Table.R4, 1, 4, clear=True)).hit == 1
    assert harness.run(hit_query(6, Table.R4, 1, 4)).hit == 0
    harness.lookup(header_v4(5, 0x0A000001), 0)
    assert harness.model.write_register(Reg.HIT + 4 * 8, 1 << 4) == OKAY
    assert harness.run(hit_query(7, Table.R4, 1, 4)).hit == 0
    harness.lookup(header_v4(5, 0x0A000001), 0)
    harness.run(slot_write(8, Table.R4, 1, 4, r4_value(5, 0x0A000000), r4_mask(8), 0x43))
    assert harness.run(hit_query(9, Table.R4, 1, 4)).hit == 0


def test_hit_clear_window(harness):
    harness.run(bank_move(1, 1, Table.R4, 0))
    for row in range(3):
        harness.run(slot_write(2 + row, Table.R4, 1, row, r4_value(5, 0x0A000000 + row), r4_mask(32), 0x42))
    model = harness.model
    assert model.write_register(Reg.HIT + 4 * 8, 0x7, w_cycle=110, b_cycle=112) == OKAY
    for row, cycle in enumerate((102, 103, 113)):
        harness.cycle = cycle
        harness.lookup(header_v4(5, 0x0A000000 + row), 0)
    expect = model.read_register(Reg.HIT + 4 * 8)
    assert expect.value & 0x5 == 0x4 and expect.care & 0x7 == 0x5
    model.observe(Reg.HIT + 4 * 8, 0x6, (120, 122))
    assert harness.run(hit_query(9, Table.R4, 1, 1)).hit == 1


def test_malformed_reasons():
    model = TcamModel()
    model.command(bank_move(0, 0, Table.R6, 0), 0)
    model.command(bank_move(0, 1, Table.A6, 0), 0)

    def reason(beats):
        return model.check_command(beats)

    good = slot_write(1, Table.R6, 0, 2, 0, 0, 0)
    assert reason(good) == 0
    assert reason([0x09 | 1 << 16]) == Reason.UNKNOWN_OPCODE
    assert reason([0]) == Reason.UNKNOWN_OPCODE
    assert reason(good[:-1]) == Reason.BEAT_COUNT
    assert reason(good + [0]) == Reason.BEAT_COUNT
    assert reason(good + [0, 0, 0]) == Reason.BEAT_COUNT
    assert reason(bank_move(0, 0, 4) + [0] * 8) == Reason.BEAT_COUNT
    assert reason(route_insert(1, Table.A4, 8, 0, 0, 0)) == Reason.TABLE_KIND
    assert reason(acl_delete(1, Table.R4, 3)) == Reason.TABLE_KIND
    assert reason(route_insert(1, Table.R4, 33, 0, 0, 0)) == Reason.PREFIX_LENGTH
    assert reason(route_insert(1, Table.R6, 129, 0, 0, 0)) == Reason.PREFIX_LENGTH
    assert reason(route_insert(1, Table.R4, 24, 0, 0x0A000001, 0)) == Reason.ADDRESS_PAST_PREFIX
    assert reason(route_insert(1, Table.R4, 32, 0, 0x0A000001, 0)) == Reason.TABLE_MODE
    assert reason(route_insert(1, Table.R6, 0, 0, 0, 0)) == Reason.TABLE_MODE
    assert reason(slot_write(1, Table.R6, 0, 2, 1, 0, 0)) == Reason.VALUE_UNDER_DONT_CARE
    assert reason(slot_write(1, Table.R6, 0, 2, 1, 0, 0, valid=False)) == 0
    assert reason(slot_write(1, Table.R4, 0, 2, 1 << 80, 0, 0)) == Reason.BANK_OWNER
    assert reason(acl_insert(1, Table.A4, 64, 1, 0, 0, 0)) == Reason.CLASS_RANGE
    assert reason(acl_insert(1, Table.A4, 63, 1, 0, 1, 0)) == Reason.VALUE_UNDER_DONT_CARE
    assert reason(acl_insert(1, Table.A6, 63, 1, 0, 0, 0)) == Reason.TABLE_MODE
    assert reason(slot_write(1, Table.R6, 0, 3, 0, 0, 0)) == Reason.SLOT_RANGE
    assert reason(slot_write(1, Table.A6, 1, 2, 0, 0, 0)) == Reason.SLOT_RANGE
    assert reason(slot_write(1, Table.A6, 1, 252, 0, 0, 0)) == 0
    assert reason(hit_query(1, Table.A6, 1, 254)) == Reason.SLOT_RANGE
    assert reason(hit_query(1, Table.A4, 1, 254)) == Reason.BANK_OWNER
    assert reason(bank_move(1, 3, 5)) == Reason.DESTINATION_RANGE
    assert reason(table_mode(1, Table.R6, False)) == Reason.TABLE_OWNS_BANKS
    assert reason(table_mode(1, Table.R6, True)) == Reason.TABLE_OWNS_BANKS
    assert reason(table_mode(1, Table.R4, True)) == 0
    assert reason(table_mode(1, Table.A4, True)) == 0
    assert reason(table_mode(1, Table.A4, False)) == 0
    assert reason(acl_insert(1, Table.R4, 0, 1, 0, 0, 0)) == Reason.TABLE_KIND
    assert reason(acl_insert(1, Table.R4, 0, 1, 0, 0, 0)[:2]) == Reason.BEAT_COUNT
    assert reason(acl_insert(1, Table.R6, 0, 1, 0, 0, 0)) == Reason.TABLE_KIND


def test_layout_slot_range():
    model = TcamModel(LAYOUT)
    assert model.check_command(bank_move(0, 2, Table.R4)) == Reason.SLOT_RANGE
    model.command(bank_move(0, 1, Table.R4), 0)
    assert model.check_command(slot_write(1, Table.R4, 1, 64, 0, 0, 0)) == Reason.SLOT_RANGE
    assert model.check_command(slot_write(1, Table.R4, 1, 63, 0, 0, 0)) == 0
    assert model.read_register(Reg.CONFIG).value == 0x50004002


def test_failed_commands_count_and_raise_cause():
    model = TcamModel()
    model.command([0xFF], 0)
    model.command(table_mode(2, Table.R4, True), 0)
    model.command(route_delete(2, Table.R4, 8, 0, 0x0A000000), 0)
    model.command(table_mode(2, Table.R4, False), 0)
    assert model.read_register(Reg.CMD_ERR_CNT).value == 2
    assert model.read_register(Reg.IRQ_STATUS).value == 1 << 3
    model.command(bank_move(3, 0, Table.R4), 0)
    model.command(slot_write(4, Table.R4, 0, 0, 0, 0, 0, valid=False), 0)
    assert model.read_register(Reg.UPDATE_CNT).value == 1
    assert model.read_register(Reg.UPDATE_CNT + 16).value == 0


def test_registers():
    model = TcamModel()
    assert model.read_register(Reg.ID).value == 0x534F4C54
    assert model.read_register(Reg.CONFIG).value == 0x50010010
    assert model.write_register(Reg.IRQ_ENABLE, 0xFFFFFFFF) == OKAY
    assert model.read_register(Reg.IRQ_ENABLE).value == 0x7F
    assert model.write_register(Reg.IRQ_ENABLE, 0x1, strb=0x3) == SLVERR
    assert model.read_register(Reg.IRQ_ENABLE).value == 0x7F
    assert model.write_register(Reg.IRQ_TEST, 0x24) == OKAY
    assert model.irq
    assert model.write_register(Reg.IRQ_STATUS, 0x04) == OKAY
    assert model.read_register(Reg.IRQ_STATUS).value == 0x20
    assert model.write_register(0x0028, 1) == SLVERR
    assert model.read_register(0x0028).resp == SLVERR
    assert model.read_register(0x0028).value == 0
    assert model.read_register(Reg.VERSION).value == 0x00000101
    assert model.write_register(Reg.VERSION, 0xFFFFFFFF) == OKAY
    assert model.read_register(Reg.VERSION).value == 0x00000101
    assert model.read_register(0x010C).resp == SLVERR
    assert model.read_register(0x1200).resp == SLVERR
    assert model.write_register(0x0400 + 4, 0xFFFFFFFF) == OKAY
    assert model.read_register(0x0400 + 4).value == 0x1F
    assert model.is_mapped(0x0400 + 4 * 14) is True
    assert model.write_register(0x0400 + 4 * 15, 0xFFFFFFFF) == OKAY
    assert model.read_register(0x0400 + 4 * 15).value == 0
    assert model.write_register(0x0201, 0xFFFFFFFF) == SLVERR
    assert model.read_register(0x0201).resp == SLVERR
    assert model.write_register(0x0200 + 4 * 31, 0xDEADBEEF) == OKAY
    assert model.read_register(0x0200 + 4 * 31).value == 0xDEADBEEF


def test_layout_register_bounds():
    model = TcamModel(LAYOUT)
    assert model.is_mapped(Reg.BANK_MAP) is True
    assert model.is_mapped(Reg.BANK_MAP + 4) is None
    assert model.is_mapped(Reg.BANK_MAP + 16) is False
    assert model.is_mapped(Reg.HIT + 12) is True
    assert model.is_mapped(Reg.HIT + 16) is None


def test_profile_write_window():
    model = TcamModel()
    model.write_register(0x0400 + 8, 0x11, w_cycle=100, b_cycle=104)
    assert model.config_candidates(99) == [0]
    assert model.config_candidates(100) == [0, 1]
    assert model.config_candidates(104) == [0, 1]
    assert model.config_candidates(105) == [1]
    answers = model.answers(100, 0, 0x00030)
    assert {a.result >> 16 & 0xFFFFF for a in answers} == {0, 0x11}


def test_ad_faults():
    h = Harness()
    model = h.model
    model.set_profile(0, route_profile())
    h.run(bank_move(1, 5, Table.R4))
    model.write_register(Reg.ERR_INJECT, 0x1)
    h.run(slot_write(2, Table.R4, 5, 9, r4_value(1, 0), r4_mask(0), 0xAAAAA))
    assert model.read_register(Reg.ERR_INJECT).value == 0
    answer = h.lookup(header_v4(1, 0x01020304), 0)
    assert answer.result == result_word(0, 0xAAAAA, 0, True, False, False, False)
    assert model.read_register(Reg.AD_CORR_CNT).value == 1
    assert model.read_register(Reg.AD_ERR_SLOT).value == (1 << 31) | 0x509
    assert model.read_register(Reg.IRQ_STATUS).value == 1
    answers = model.answers(h.cycle, header_v4(1, 0x01020304), 0)
    assert len(answers) == 1 and answers[0].route.maybe_corrected

    model.write_register(Reg.ERR_INJECT, 0x3)
    h.run(slot_write(3, Table.R4, 5, 9, r4_value(1, 0), r4_mask(0), 0xBBBBB))
    bad = h.lookup(header_v4(1, 0x01020304), 0)
    assert bad.result == result_word(0, 0, 0, True, False, True, False)
    assert model.read_register(Reg.AD_UNCORR_CNT).value == 1
    assert model.read_register(Reg.IRQ_STATUS).value == 0x3
    answers = model.answers(h.cycle, header_v4(1, 0x01020304), 0)
    assert len(answers) == 2
    h.cycle += 2000
    repaired = h.lookup(header_v4(1, 0x01020304), 0)
    assert repaired.result == result_word(0, 0xBBBBB, 0, True, False, False, False)
    assert model.entry_at(5, 9).fault == 0


def test_refresh_take_bounds_window():
    h = Harness()
    model = h.model
    model.follow_refresh = True
    model.set_profile(0, route_profile())
    h.run(bank_move(1, 5, Table.R4))
    model.write_register(Reg.ERR_INJECT, 0x3)
    h.run(slot_write(2, Table.R4, 5, 9, r4_value(1, 0), r4_mask(0), 0xBBBBB))
    header = header_v4(1, 0x01020304)
    old = result_word(0, 0, 0, True, False, True, False)
    new = result_word(0, 0xBBBBB, 0, True, False, False, False)

    # No take seen: only the old word, long after the detecting lookup too
    assert h.lookup(header, 0).result == old
    h.cycle += 2 * REFRESH_BOUND
    assert h.lookup(header, 0).result == old

    # Either word before the take plus REFRESH_SEEN, and an early new word leaves the window open
    take = h.cycle + 5
    model.refresh_taken(5, 9, take)
    model.refresh_taken(5, 9, take + 8)
    assert {a.result for a in model.answers(take + REFRESH_SEEN - 1, header, 0)} == {old, new}
    repaired = [a for a in model.answers(h.cycle, header, 0) if a.result == new][0]
    model.accept_lookup(h.seq, h.cycle, repaired)
    h.seq += 1
    assert model.entry_at(5, 9).fault == 0 and model.entry_at(5, 9).older
    stale = [a for a in model.answers(h.cycle + 1, header, 0) if a.result == old][0]
    model.accept_lookup(h.seq, h.cycle + 1, stale)
    h.seq += 1
    assert model.read_register(Reg.AD_UNCORR_CNT).value == 3

    h.cycle = take + REFRESH_SEEN + 8
    assert h.lookup(header, 0).result == new
    assert model.entry_at(5, 9).fault == 0 and not model.entry_at(5, 9).older


def test_acl_result_and_wide_entry_order():
    model = TcamModel()
    selectors = list(range(32)) + [37] * 8
    model.set_profile(2, Profile(acl_en=True, acl_v6=True, default_action=0xD0D0D0, acl_byte_sel=selectors))
    model.command(bank_move(0, 7, Table.A6), 0)
    full = (1 << 320) - 1
    value = int.from_bytes(bytes(range(1, 33)) + bytes(8), "big")
    care_first_byte = 0xFF << 312
    model.command(slot_write(1, Table.A6, 7, 252, value & care_first_byte, care_first_byte, 0x111111), 0)
    model.command(slot_write(2, Table.A6, 7, 0, value, full, 0x222222), 0)
    header = int.from_bytes(bytes(range(1, 33)), "little")
    answers = model.answers(10, header, 0x00002)
    assert answers[0].acl.slot == (7, 0)
    assert answers[0].result == result_word(0, 0, 0x222222, False, True, False, False)
    other = int.from_bytes(bytes([1]) + bytes(31), "little")
    assert model.answers(10, other, 0x00002)[0].acl.slot == (7, 252)
    assert model.answers(10, 0, 0x00002)[0].result == result_word(0, 0, 0xD0D0D0, False, False, False, False)
    assert model.valid_rows(7) == 8
    rows = model.entry_rows(Table.A6, value)
    assert rows[0] == value >> 240


def test_slot_id_has_bank_in_high_byte():
    assert TcamModel().config.slot_id(5, 9) == 0x509
    assert TcamModel(LAYOUT).config.slot_id(1, 6) == 0x106
