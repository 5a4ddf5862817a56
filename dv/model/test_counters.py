import pytest

from solmodel import (
    COMPACT,
    CounterAction,
    CounterKind,
    ModelError,
    Profile,
    Reg,
    Table,
    TcamModel,
    acl_insert,
    bank_move,
    route_insert,
    slot_write,
    table_mode,
    with_counter_id,
)
from solmodel.commands import Command
from solmodel.spec import seq_add

VRF_MASK_R4 = ((1 << 12) - 1) << 68
ACL_MASK = 0xFF << 152


def r4_value(vrf, address):
    return (vrf << 68) | (address << 36)


def r4_mask(length):
    return VRF_MASK_R4 | ((((1 << length) - 1) << (32 - length)) << 36)


def header_v4(vrf, address, protocol=0):
    return (vrf >> 8) | (vrf & 0xFF) << 8 | int.from_bytes(address.to_bytes(4, "big"), "little") << 16 | protocol << 48


def both_profile():
    selectors = [6] + [37] * 39
    return Profile(route_en=True, acl_en=True, vrf_offset=0, addr_offset=2, default_next_hop=0x777,
                   default_action=0x55, acl_byte_sel=selectors)


class Harness:
    def __init__(self, config=None):
        self.model = TcamModel(config) if config else TcamModel()
        self.model.set_profile(0, both_profile())
        self.seq = 0
        self.cycle = 100

    def run(self, beats):
        return self.model.command(beats, self.seq)

    def lookup(self, header, length=0, tuser=None):
        answers = self.model.answers(self.cycle, header, length << 20)
        self.model.accept_lookup(self.seq, self.cycle, answers[0], length << 20, tuser)
        self.seq = seq_add(self.seq, 1)
        self.cycle += 1
        return answers[0]

    def counter(self, kind, counter_id, action=CounterAction.READ):
        self.model.cnt_sel = counter_id | int(kind) << 16
        return self.model.counter_command(kind, counter_id, action, self.seq)


@pytest.fixture
def tables():
    h = Harness()
    h.run(bank_move(1, 0, Table.R4))
    h.run(bank_move(2, 1, Table.A4))
    h.run(slot_write(3, Table.R4, 0, 0, r4_value(1, 0x0A000000), r4_mask(8), 0x111, counter_id=0x123))
    h.run(slot_write(4, Table.A4, 1, 0, 6 << 152, ACL_MASK, 0xAC, counter_id=0xFFF))
    return h


def test_builders_carry_the_id():
    beats = route_insert(1, Table.R4, 8, 1, 0x0A000000, 0x10, counter_id=0xABC)
    assert Command(beats).counter_id == 0xABC
    assert Command(with_counter_id(beats, 7)).counter_id == 7
    assert Command(slot_write(1, Table.A4, 0, 0, 0, 0, 0, counter_id=0x801)).counter_id == 0x801


def test_lookups_count_both_kinds(tables):
    h = tables
    answer = h.lookup(header_v4(1, 0x0A010203, 6), length=100)
    assert h.model.expected_tuser(answer) == 0x123 | 0xFFF << 12
    h.lookup(header_v4(1, 0x0A010203, 6), length=1500)
    h.lookup(header_v4(2, 0x0A010203, 7), length=64)
    route = h.counter(CounterKind.ROUTE, 0x123)
    acl = h.counter(CounterKind.ACL, 0xFFF)
    assert (route.packets, route.bytes) == (2, 1600)
    assert (acl.packets, acl.bytes) == (2, 1600)


def test_boundary_and_clear(tables):
    h = tables
    for length in (10, 20, 30):
        h.lookup(header_v4(1, 0x0A000001), length=length)
    assert h.model.counter_command(CounterKind.ROUTE, 0x123, CounterAction.READ, 2).packets == 2
    cleared = h.model.counter_command(CounterKind.ROUTE, 0x123, CounterAction.READ_CLEAR, 1)
    assert (cleared.packets, cleared.bytes) == (1, 10)
    after = h.counter(CounterKind.ROUTE, 0x123)
    assert (after.packets, after.bytes) == (2, 50)
    h.counter(CounterKind.ROUTE, 0, CounterAction.CLEAR_KIND)
    assert h.counter(CounterKind.ROUTE, 0x123).packets == 0


def test_horizon_refuses_an_older_boundary(tables):
    h = tables
    h.lookup(header_v4(1, 0x0A000001), length=1)
    h.model.stats.advance(1)
    with pytest.raises(ModelError):
        h.model.counter_command(CounterKind.ROUTE, 0x123, CounterAction.READ, 0)


def test_error_flag_and_miss_count_nothing(tables):
    h = tables
    answer = h.lookup(header_v4(3, 0x0B000000), length=9)
    assert h.model.expected_tuser(answer) == 0
    assert h.counter(CounterKind.ROUTE, 0x123).packets == 0


def test_rewrite_changes_the_id():
    h = Harness()
    h.model.set_profile(0, Profile(route_en=True, vrf_offset=0, addr_offset=2))
    h.run(table_mode(1, Table.R4, True))
    h.run(bank_move(2, 0, Table.R4))
    h.run(route_insert(3, Table.R4, 8, 1, 0x0A000000, 0x10, counter_id=5))
    h.lookup(header_v4(1, 0x0A000001), length=7)
    h.run(route_insert(4, Table.R4, 8, 1, 0x0A000000, 0x11, counter_id=6))
    h.lookup(header_v4(1, 0x0A000001), length=8)
    assert (h.counter(CounterKind.ROUTE, 5).bytes, h.counter(CounterKind.ROUTE, 6).bytes) == (7, 8)


def test_compact_ids_alias():
    h = Harness(COMPACT)
    h.run(bank_move(1, 0, Table.R4))
    h.run(slot_write(2, Table.R4, 0, 0, r4_value(1, 0x0A000000), r4_mask(8), 1, counter_id=3))
    h.run(slot_write(3, Table.R4, 0, 1, r4_value(2, 0x0A000000), r4_mask(8), 1, counter_id=3 + 512))
    h.lookup(header_v4(1, 0x0A000001), length=1)
    h.lookup(header_v4(2, 0x0A000001), length=2)
    assert h.counter(CounterKind.ROUTE, 3 + 512).bytes == 3


def test_tie_counts_the_named_rule():
    h = Harness()
    h.run(table_mode(1, Table.A4, True))
    h.run(bank_move(2, 0, Table.A4))
    h.run(acl_insert(3, Table.A4, 5, 10, 0xAC, 6 << 152, ACL_MASK))
    h.run(acl_insert(4, Table.A4, 5, 11, 0xAC, 6 << 152, ACL_MASK))
    answer = h.lookup(header_v4(1, 0, 6), length=4, tuser=11 << 12)
    assert h.model.counted_ids(answer)[1] == {10, 11}
    assert h.model.tuser_allowed(answer, 11 << 12)
    assert not h.model.tuser_allowed(answer, 12 << 12)
    assert h.counter(CounterKind.ACL, 11).packets == 1
    assert h.counter(CounterKind.ACL, 10).packets == 0


def test_counter_registers():
    model = TcamModel()
    model.write_register(Reg.CNT_SEL, 0xFFFFFFFF)
    assert model.read_register(Reg.CNT_SEL).value == 0x10FFF
    model.write_register(Reg.ERR_INJECT, 0x1FF)
    assert model.read_register(Reg.ERR_INJECT).accepts(0x19F, 0)
    legacy = TcamModel(counters=False)
    assert legacy.read_register(Reg.CNT_SEL).resp == 2
    assert legacy.read_register(Reg.VERSION).value == 0x100
