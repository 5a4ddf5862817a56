import pytest

from solmodel import (
    LAYOUT,
    ChainForest,
    Completion,
    ModelError,
    Placement,
    Profile,
    Reason,
    Reg,
    Splice,
    Status,
    Table,
    TcamModel,
    bank_move,
    decode_route,
    make_key,
    route_delete,
    route_insert,
    route_mask,
    route_value,
    slot_write,
    table_mode,
)
from solmodel.commands import Command, beat0
from solmodel.spec import Opcode

R4_PROFILE = 2
R6_PROFILE = 1
VRF_OFFSET = 0
ADDR_OFFSET = 2


def route_query(tag, table, length, vrf, address, clear=False):
    extra = (length & 0xFF) << 40 | (vrf & 0xFFF) << 48 | int(clear) << 63
    return [beat0(Opcode.HIT_QUERY, tag, table, extra), address]


def header(vrf, address, table=Table.R4):
    value = vrf.to_bytes(2, "big")
    value += address.to_bytes(4 if table == Table.R4 else 16, "big")
    return int.from_bytes(value, "little")


class Harness:
    def __init__(self, config=LAYOUT, banks=((0, Table.R4),)):
        self.model = TcamModel(config)
        self.model.set_profile(R4_PROFILE, Profile(route_en=True, vrf_offset=VRF_OFFSET, addr_offset=ADDR_OFFSET,
                                                   default_next_hop=0xDEF))
        self.model.set_profile(R6_PROFILE, Profile(route_en=True, route_v6=True, vrf_offset=VRF_OFFSET,
                                                   addr_offset=ADDR_OFFSET, default_next_hop=0xDE6))
        self.seq = 0
        self.cycle = 100
        for table in (Table.R4, Table.R6):
            assert self.run(table_mode(1, table, True)).status == Status.OK
        for bank, table in banks:
            assert self.run(bank_move(2, bank, table, 9)).status == Status.OK

    def run(self, beats, seen=None, placement=None):
        return self.model.command(beats, self.seq, seen=seen, placement=placement)

    def next_hop(self, vrf, address, table=Table.R4):
        profile = R4_PROFILE if table == Table.R4 else R6_PROFILE
        answers = self.model.answers(self.cycle, header(vrf, address, table), profile)
        assert len(answers) == 1
        self.model.accept_lookup(self.seq, self.cycle, answers[0])
        self.seq += 1
        self.cycle += 1
        return answers[0].result >> 16 & 0xFFFFF


def insert(h, length, vrf, address, hop, table=Table.R4, seen=None):
    return h.run(route_insert(0x10, table, length, vrf, address, hop), seen=seen)


def delete(h, length, vrf, address, table=Table.R4, seen=None):
    return h.run(route_delete(0x11, table, length, vrf, address), seen=seen)


def test_key_layout_round_trip():
    key = make_key(Table.R4, 5, 0x0A0B0C0D, 16)
    assert key.address == 0x0A0B0000
    assert route_value(Table.R4, key) == (5 << 68) | (0x0A0B << 52)
    assert route_mask(Table.R4, 0) == 0xFFF << 68
    assert decode_route(Table.R4, route_value(Table.R4, key), route_mask(Table.R4, 16)) == key
    wide = make_key(Table.R6, 0xFFF, (0x20010DB8 << 96) | 1, 128)
    assert decode_route(Table.R6, route_value(Table.R6, wide), route_mask(Table.R6, 128)) == wide
    assert decode_route(Table.R4, 0, 0xFF) is None
    assert decode_route(Table.R4, 0, (0xFFF << 68) | (0x5 << 60)) is None


def test_chains_and_distance():
    keys = [make_key(Table.R4, 1, 0x0A000000, n) for n in (8, 16, 24)] + [make_key(Table.R4, 1, 0x0B000000, 8),
                                                                          make_key(Table.R4, 2, 0x0A000000, 8)]
    forest = ChainForest(Table.R4, keys)
    assert forest.longest_chain() == 3
    assert sorted(forest.chain_lengths()) == [1, 1, 3]
    # The /24 above the pool with two ancestors above it lapses: 2 * 2 > 3
    position = {keys[0]: 1, keys[1]: 2, keys[2]: 0, keys[3]: 3, keys[4]: 4}
    assert forest.distance_lapses(position, 5, 8) == (1, 1)
    position = {keys[0]: 7, keys[1]: 1, keys[2]: 0, keys[3]: 2, keys[4]: 3}
    assert forest.distance_lapses(position, 4, 7) == (0, 0)


def test_longest_prefix_per_vrf_at_the_commit():
    h = Harness()
    assert h.next_hop(1, 0x0A010203) == 0xDEF
    assert insert(h, 8, 1, 0x0A000000, 0x108).status == Status.OK
    assert insert(h, 24, 1, 0x0A010200, 0x124).status == Status.OK
    assert insert(h, 0, 2, 0, 0x200).status == Status.OK
    assert h.next_hop(1, 0x0A010203) == 0x124
    assert h.next_hop(1, 0x0A020203) == 0x108
    assert h.next_hop(1, 0x0B000000) == 0xDEF
    assert h.next_hop(2, 0x0A010203) == 0x200
    assert h.next_hop(3, 0x0A010203) == 0xDEF
    assert delete(h, 24, 1, 0x0A010200).status == Status.OK
    assert h.next_hop(1, 0x0A010203) == 0x108
    assert h.model.read_register(Reg.UPDATE_CNT).value == 4


def test_ipv6_host_and_default():
    h = Harness(banks=((1, Table.R6),))
    address = (0x20010DB8 << 96) | 0x42
    assert insert(h, 128, 7, address, 0x6128, Table.R6).status == Status.OK
    assert insert(h, 0, 7, 0, 0x6000, Table.R6).status == Status.OK
    assert h.next_hop(7, address, Table.R6) == 0x6128
    assert h.next_hop(7, address ^ 1, Table.R6) == 0x6000
    assert h.model.read_register(Reg.VALID_COUNT + 4).value == 4


def test_rewrite_keeps_the_hit_bit_and_makes_no_move():
    h = Harness()
    insert(h, 16, 1, 0x0A0B0000, 0x1)
    h.next_hop(1, 0x0A0B0C0D)
    seen = Completion(Opcode.ROUTE_INSERT, Status.OK, 0x10, h.seq, moves=3)
    done = insert(h, 16, 1, 0x0A0B0000, 0x2, seen=seen)
    assert done.status == Status.OK and done.moves == 0
    assert h.next_hop(1, 0x0A0B0C0D) == 0x2
    query = h.run(route_query(3, Table.R4, 16, 1, 0x0A0B0000, clear=True))
    assert query.status == Status.OK and query.hit == 1
    assert h.run(route_query(4, Table.R4, 16, 1, 0x0A0B0000)).hit == 0
    missing = h.run(route_query(5, Table.R4, 17, 1, 0x0A0B0000))
    assert missing.status == Status.KEY_MISSING and missing.hit == 0
    assert h.run(route_query(6, Table.R4, 33, 1, 0)).detail == Reason.PREFIX_LENGTH
    assert h.run(route_query(7, Table.R4, 8, 1, 0x0A0B0000)).detail == Reason.ADDRESS_PAST_PREFIX


def test_full_table_and_missing_key():
    h = Harness()
    capacity = LAYOUT.entries_per_bank(Table.R4)
    for index in range(capacity):
        assert insert(h, 32, 1, index, index).status == Status.OK
    full = insert(h, 8, 1, 0x0A000000, 0x5, seen=Completion(Opcode.ROUTE_INSERT, Status.TABLE_FULL, 0x10, h.seq, 2))
    assert full.status == Status.TABLE_FULL and full.moves == 0
    assert insert(h, 32, 1, 3, 0x77).status == Status.OK
    missing = delete(h, 32, 1, capacity)
    assert missing.status == Status.KEY_MISSING and missing.moves == 0
    assert h.model.read_register(Reg.VALID_COUNT).value == capacity
    no_bank = insert(h, 8, 1, 0x0A << 120, 0x5, Table.R6)
    assert no_bank.status == Status.TABLE_FULL


def test_route_moves_are_left_to_the_bank_writes():
    h = Harness()
    lengths = (8, 16, 20, 24, 28)
    for length in lengths[:2]:
        insert(h, length, 1, 0x0A0B0C00 & ~((1 << (32 - length)) - 1), length)
    seen = Completion(Opcode.ROUTE_INSERT, Status.OK, 0x10, h.seq, moves=3)
    assert insert(h, 20, 1, 0x0A0B0000, 20, seen=seen).moves is None
    assert h.model.moves_bound == 3
    assert insert(h, 24, 1, 0x0A0B0C00, 24).moves is None
    seen = Completion(Opcode.ROUTE_DELETE, Status.OK, 0x11, h.seq, moves=4)
    assert delete(h, 8, 1, 0x0A000000, seen=seen).moves is None
    assert h.model.moves_bound == 4
    seen = Completion(Opcode.ROUTE_DELETE, Status.KEY_MISSING, 0x11, h.seq, moves=1)
    assert delete(h, 8, 1, 0x0A000000, seen=seen).moves == 0


def test_bank_moves_of_managed_route_tables():
    h = Harness()
    assert h.run(bank_move(1, 1, Table.R4, 0)).status == Status.OK
    assert h.model.capacity(Table.R4) == 2 * LAYOUT.bank_rows
    assert h.run(bank_move(2, 1, 4)).status == Status.OK
    assert h.model.capacity(Table.R4) == LAYOUT.bank_rows
    insert(h, 8, 1, 0x0A000000, 0x5)
    rows = LAYOUT.bank_rows

    # The route lies on one side of the pool, and either side gives a boundary that meets it
    join = bank_move(3, 1, Table.R4, 0)
    assert h.model.splice_choices(Command(join)) == [Splice(rank=0), Splice(rank=1)]
    joined = h.run(join, placement=Placement(pools={Table.R4: [(1, rows)]}, valid={0: 1}))
    assert joined.status == Status.OK and joined.moves == 0
    assert h.model.banks[0].rank == 0 and h.model.banks[1].rank == 1
    assert h.model.capacity(Table.R4) == 2 * rows
    assert insert(h, 16, 1, 0x0A0B0000, 0x6).status == Status.OK
    assert h.next_hop(1, 0x0A0B0C0D) == 0x6

    both_in_bank_0 = Placement(pools={Table.R4: [(2, 2 * rows)]}, valid={0: 2, 1: 0})
    assert h.run(bank_move(4, 0, 4), placement=both_in_bank_0).detail == Reason.BANK_NOT_EMPTY
    assert h.run(slot_write(5, Table.R4, 0, 0, 0, 0, 0)).detail == Reason.TABLE_MODE
    assert h.run(table_mode(6, Table.R4, False)).detail == Reason.TABLE_OWNS_BANKS
    delete(h, 16, 1, 0x0A0B0000)
    delete(h, 8, 1, 0x0A000000)
    assert h.run(bank_move(7, 1, 4)).status == Status.OK
    assert h.run(bank_move(8, 0, 4)).status == Status.OK
    assert h.run(table_mode(9, Table.R4, False)).status == Status.OK
    assert h.run(route_insert(10, Table.R4, 8, 1, 0x0A000000, 1)).detail == Reason.TABLE_MODE


def test_reset_empties_the_route_tables():
    h = Harness()
    insert(h, 8, 1, 0x0A000000, 0x5)
    h.model.reset()
    assert h.model.routes[Table.R4] == {}
    assert h.model.read_register(Reg.TABLE_MODES).value == 0


def test_shadow_error_leaves_the_table_unchanged():
    h = Harness()
    h.model.write_register(Reg.ERR_INJECT, 0x8)
    first = Completion(Opcode.ROUTE_INSERT, Status.OK, 0x10, h.seq, moves=0)
    assert insert(h, 8, 1, 0x0A000000, 0x8, seen=first).status == Status.OK
    assert h.model.err_inject == 0
    assert h.model.routes[Table.R4][make_key(Table.R4, 1, 0x0A000000, 8)].shadow_bad
    seen = Completion(Opcode.ROUTE_INSERT, Status.SHADOW_ERROR, 0x10, h.seq, detail=0x0000)
    done = insert(h, 16, 1, 0x0A0B0000, 0x16, seen=seen)
    assert done == seen
    assert h.next_hop(1, 0x0A0B0C0D) == 0x8
    assert h.model.read_register(Reg.CMD_ERR_CNT).value == 1
    h.model.write_register(Reg.ERR_INJECT, 0x1)
    with pytest.raises(ModelError):
        insert(h, 16, 1, 0x0B0B0000, 0x16, seen=first)
