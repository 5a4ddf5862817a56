from solmodel import (
    LAYOUT,
    REFRESH_SEEN,
    Completion,
    Profile,
    Reg,
    Status,
    Table,
    TcamModel,
    acl_delete,
    acl_insert,
    bank_move,
    result_word,
    route_insert,
    slot_write,
    table_mode,
)
from solmodel.routes import make_key
from solmodel.scrub import REPAIR_MARGIN
from solmodel.spec import Opcode

from test_model import FULL80, header_v4, r4_mask, r4_value, route_profile

AD_DOUBLE = 0x2
SHADOW_DOUBLE = 0x8
PARITY = 0x10
LOST = AD_DOUBLE | SHADOW_DOUBLE
SLOT = (1 << 31) | 0x109
POISONED = result_word(0, 0, 0, True, False, True, False)
A4_PROFILE = 3


class Harness:
    def __init__(self):
        self.model = TcamModel(LAYOUT)
        self.model.follow_refresh = True
        self.model.scrub_start(10)
        self.model.set_profile(0, route_profile())
        self.model.set_profile(
            A4_PROFILE, Profile(acl_en=True, default_action=0xDEF, acl_byte_sel=list(range(20)) + [37] * 20))
        self.seq = 0
        self.cycle = 100

    def run(self, beats, seen=None):
        return self.model.command(beats, self.seq, seen=seen)

    def answers(self, header, profile=0):
        return self.model.answers(self.cycle, header, profile)

    def lookup(self, header, profile=0, pick=None):
        answers = self.answers(header, profile)
        chosen = answers[0] if pick is None else [a for a in answers if a.result == pick][0]
        self.model.accept_lookup(self.seq, self.cycle, chosen)
        self.seq += 1
        self.cycle += 1
        return chosen

    def read(self, reg):
        return self.model.read_register(reg, cycles=(self.cycle, self.cycle + 4))

    def lost_entry(self, inject=LOST, data=0x12345):
        self.run(bank_move(1, 1, Table.R4))
        self.model.write_register(Reg.ERR_INJECT, inject)
        self.run(slot_write(2, Table.R4, 1, 9, r4_value(1, 0), r4_mask(0), data))


HEADER = header_v4(1, 0x01020304)


def test_poisoning_refresh_counts_once_and_stops_the_requests():
    h = Harness()
    h.lost_entry()
    first = h.lookup(HEADER)
    assert first.result == POISONED and first.route.word == (2, False)
    assert h.read(Reg.AD_UNCORR_CNT).value == 1

    # The take finds the shadow word bad, counts it and poisons the word
    take = h.cycle + 1
    assert h.model.refresh_taken(1, 9, take) == ("poisoned", True)
    assert h.read(Reg.SHADOW_ERR_CNT).value == 1 and h.read(Reg.SHADOW_ERR_SLOT).value == SLOT
    assert h.read(Reg.IRQ_STATUS).value == 0x6

    # Inside the window the lookup may read either word, so its count is left open
    h.cycle = take + 3
    inside = h.lookup(HEADER)
    assert set(inside.route.words) == {(2, False), (0, True)}
    uncorr = h.read(Reg.AD_UNCORR_CNT)
    assert uncorr.accepts(1, 0) and uncorr.accepts(2, 0) and not uncorr.accepts(3, 0)

    # A request of the window finds the row marked and counts nothing
    assert h.model.refresh_taken(1, 9, take + 20) == ("poisoned", False)
    assert h.read(Reg.SHADOW_ERR_CNT).value == 1

    # After the window the poisoned word answers with the error flag and no count
    h.cycle = take + 20 + REFRESH_SEEN
    after = h.lookup(HEADER)
    assert after.route.words == ((0, True),)
    assert h.read(Reg.AD_UNCORR_CNT).accepts(2, 0)
    h.model.observe(Reg.AD_UNCORR_CNT, 1, (h.cycle, h.cycle + 4))
    assert h.read(Reg.AD_UNCORR_CNT).value == 1


def test_a_corrected_word_is_not_poisoned():
    h = Harness()
    h.lost_entry(inject=0x1 | SHADOW_DOUBLE, data=0x4444)
    good = result_word(0, 0x4444, 0, True, False, False, False)
    assert h.lookup(HEADER).route.words == ((1, False),)

    # The refresh of a request whose lookup corrected the word finds the entry lost and writes nothing
    assert h.model.refresh_taken(1, 9, h.cycle, poison=False) == ("kept", True)
    assert h.lookup(HEADER).result == good
    assert h.model.refresh_taken(1, 9, h.cycle, poison=False) == ("kept", False)
    h.cycle += 2 * REFRESH_SEEN
    assert h.lookup(HEADER).result == good
    assert h.read(Reg.AD_CORR_CNT).value == 3 and h.read(Reg.SHADOW_ERR_CNT).value == 1


def test_an_arming_write_after_the_take_wins():
    h = Harness()
    h.lost_entry()
    h.lookup(HEADER)
    h.model.write_register(Reg.ERR_INJECT, AD_DOUBLE)
    armed, writes = h.model.err_inject, h.model.inject_writes
    h.model.write_register(Reg.ERR_INJECT, AD_DOUBLE | PARITY)
    h.model.refresh_taken(1, 9, h.cycle, armed=armed, inject_writes=writes)
    assert h.read(Reg.ERR_INJECT).value == AD_DOUBLE | PARITY
    assert h.model.entry_at(1, 9).fault == 2


def test_poisoning_uses_only_the_armed_data_field():
    h = Harness()
    h.lost_entry()
    h.lookup(HEADER)
    h.model.write_register(Reg.ERR_INJECT, AD_DOUBLE | 0x4 | PARITY)
    h.model.refresh_taken(1, 9, h.cycle)
    assert h.read(Reg.ERR_INJECT).value == 0x14
    h.cycle += 2 * REFRESH_SEEN

    # The poisoned word carries the planted fault, so a lookup counts and requests once more
    again = h.lookup(HEADER)
    assert again.route.words == ((2, True),)
    assert h.read(Reg.AD_UNCORR_CNT).value == 2
    assert h.model.refresh_taken(1, 9, h.cycle) == ("poisoned", False)
    h.cycle += 2 * REFRESH_SEEN
    assert h.lookup(HEADER).route.words == ((0, True),)
    assert h.read(Reg.AD_UNCORR_CNT).value == 2


def test_repairing_refresh_plants_an_armed_fault_again():
    h = Harness()
    h.lost_entry(inject=AD_DOUBLE, data=0x5555)
    h.lookup(HEADER)
    h.model.write_register(Reg.ERR_INJECT, AD_DOUBLE)
    assert h.model.refresh_taken(1, 9, h.cycle) == ("repaired", False)
    assert h.read(Reg.ERR_INJECT).value == 0
    h.cycle += REFRESH_SEEN
    assert h.lookup(HEADER).result == POISONED
    h.model.refresh_taken(1, 9, h.cycle)
    h.cycle += REFRESH_SEEN
    assert h.lookup(HEADER).result == result_word(0, 0x5555, 0, True, False, False, False)
    assert h.read(Reg.SHADOW_ERR_CNT).value == 0


def test_a_write_of_good_data_ends_the_loss():
    h = Harness()
    h.lost_entry()
    h.lookup(HEADER)
    h.model.refresh_taken(1, 9, h.cycle)
    h.cycle += 2 * REFRESH_SEEN
    h.run(slot_write(3, Table.R4, 1, 9, r4_value(1, 0), r4_mask(0), 0x777))
    assert h.lookup(HEADER).result == result_word(0, 0x777, 0, True, False, False, False)

    # A new bad word there is a new find
    h.model.write_register(Reg.ERR_INJECT, LOST)
    h.run(slot_write(4, Table.R4, 1, 9, r4_value(1, 0), r4_mask(0), 0x778))
    h.lookup(HEADER)
    assert h.model.refresh_taken(1, 9, h.cycle) == ("poisoned", True)
    assert h.read(Reg.SHADOW_ERR_CNT).value == 2


def test_sweeps_meet_a_lost_entry():
    h = Harness()
    bound = LAYOUT.scrub_bound + REPAIR_MARGIN
    h.model.write_register(Reg.SCRUB_CTRL, 0, w_cycle=20)
    h.lost_entry(inject=LOST | PARITY)
    h.lookup(HEADER)
    h.model.refresh_taken(1, 9, h.cycle)

    # The shadow sweep finds the marked row and counts nothing
    h.model.write_register(Reg.SCRUB_CTRL, 0x2, w_cycle=1000)
    h.cycle = 1000 + 3 * bound
    assert h.read(Reg.SHADOW_ERR_CNT).value == 1

    # The parity error of a lost entry is found on every bank sweep
    h.model.write_register(Reg.SCRUB_CTRL, 0x3, w_cycle=h.cycle)
    start = h.cycle
    early = h.model.read_register(Reg.PARITY_ERR_CNT, cycles=(start + 40, start + 44))
    assert early.accepts(0, 0) and early.accepts(3, 0)
    h.cycle = start + 2 * bound
    count = h.read(Reg.PARITY_ERR_CNT)
    assert count.accepts(1, 0) and count.accepts(5, 0) and not count.accepts(0, 0)
    h.model.observe(Reg.PARITY_ERR_CNT, 2, (h.cycle, h.cycle + 4))
    h.cycle += 4 * bound + 16
    later = h.read(Reg.PARITY_ERR_CNT)
    assert later.accepts(5, 0) and not later.accepts(4, 0)
    assert h.read(Reg.SHADOW_ERR_CNT).value == 1
    assert h.read(Reg.PARITY_ERR_SLOT).value == SLOT


def test_rewrite_of_a_lost_route_and_a_failed_move():
    h = Harness()
    h.run(table_mode(1, Table.R4, True))
    h.run(bank_move(2, 1, Table.R4))
    h.model.write_register(Reg.ERR_INJECT, LOST)
    h.model.planted_slot = (1, 0)
    placed = Completion(Opcode.ROUTE_INSERT, Status.OK, 0x10, h.seq, moves=0)
    h.run(route_insert(0x10, Table.R4, 8, 1, 0x01000000, 0x88), seen=placed)
    h.lookup(HEADER)
    h.model.refresh_taken(1, 0, h.cycle)
    assert h.read(Reg.SHADOW_ERR_CNT).value == 1

    # A move of the lost route fails and is not counted again
    failed = Completion(Opcode.ROUTE_INSERT, Status.SHADOW_ERROR, 0x11, h.seq, detail=0x100)
    assert h.run(route_insert(0x11, Table.R4, 16, 1, 0x01020000, 0x99), seen=failed) == failed
    assert h.read(Reg.SHADOW_ERR_CNT).value == 1
    h.cycle += 2 * REFRESH_SEEN
    assert h.lookup(HEADER).result == POISONED

    # The rewrite of the present key ends the poison, and a move of the route is allowed again
    h.run(route_insert(0x12, Table.R4, 8, 1, 0x01000000, 0x89))
    assert h.lookup(HEADER).result == result_word(0, 0x89, 0, True, False, False, False)
    route = h.model.routes[Table.R4][make_key(Table.R4, 1, 0x01000000, 8)]
    assert not route.lost and not route.shadow_bad and not route.poisoned
    assert h.run(route_insert(0x13, Table.R4, 16, 1, 0x01020000, 0x99)).status == Status.OK


def byte_rule(position, value):
    shift = 160 - 8 - 8 * position
    return value << shift, 0xFF << shift


def test_acl_shift_over_a_lost_rule():
    h = Harness()
    h.run(table_mode(1, Table.A4, True))
    h.run(bank_move(2, 0, Table.A4))
    value, mask = byte_rule(0, 0x11)
    h.model.write_register(Reg.ERR_INJECT, LOST)
    h.model.planted_slot = (0, 4)
    placed = Completion(Opcode.ACL_INSERT, Status.OK, 0x40, h.seq, moves=0)
    h.run(acl_insert(0x40, Table.A4, 5, 7, 0xAA, value, mask), seen=placed)
    h.lookup(0x11, A4_PROFILE)
    assert h.model.refresh_taken(0, 4, h.cycle) == ("poisoned", True)

    # Class 5 holds only the lost rule, so an insert into class 2 must move it
    other, other_mask = byte_rule(0, 0x22)
    refused = h.run(acl_insert(0x41, Table.A4, 2, 8, 0xBB, other, other_mask))
    assert refused.status == Status.SHADOW_ERROR and refused.detail == 0x004 and refused.moves == 0
    assert 8 not in h.model.rules
    assert h.read(Reg.SHADOW_ERR_CNT).value == 1

    # A replace of the same id and class ends the loss, and the shift goes through
    assert h.run(acl_insert(0x42, Table.A4, 5, 7, 0xAB, value, mask)).status == Status.OK
    assert h.run(acl_insert(0x43, Table.A4, 2, 8, 0xBB, other, other_mask)).moves == 1
    assert h.run(acl_delete(0x44, Table.A4, 7)).status == Status.OK
