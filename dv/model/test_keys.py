from solmodel import PortRange, Profile, acl_key, header_field, range_bits, route_key, table_key
from solmodel.keys import PROFILE_WORD_MASKS
from solmodel.spec import Table


def header_from(byte_values):
    header = 0
    for index, value in byte_values.items():
        header |= value << (8 * index)
    return header


def test_header_field_is_network_order():
    header = header_from({4: 0x12, 5: 0x34, 6: 0x56})
    assert header_field(header, 4, 2) == 0x1234
    assert header_field(header, 5, 2) == 0x3456


def test_bytes_past_31_read_zero():
    header = header_from({31: 0xEE})
    assert header_field(header, 31, 2) == 0xEE00
    assert header_field(header, 30, 4) == 0x00EE0000


def test_ipv4_route_key():
    header = header_from({0: 0xAB, 1: 0xCD, 2: 10, 3: 1, 4: 2, 5: 3})
    profile = Profile(route_en=True, vrf_offset=0, addr_offset=2)
    key = route_key(header, profile)
    assert key >> 148 == 0xBCD
    assert (key >> 116) & 0xFFFFFFFF == 0x0A010203
    assert key & ((1 << 116) - 1) == 0
    assert table_key(Table.R4, key, 0) == 0xBCD0A010203000000000


def test_ipv6_route_key():
    address = bytes(range(0x10, 0x20))
    header = header_from({6: 0x0F, 7: 0xFF, **{8 + i: b for i, b in enumerate(address)}})
    profile = Profile(route_en=True, route_v6=True, vrf_offset=6, addr_offset=8)
    key = route_key(header, profile)
    assert key >> 148 == 0xFFF
    assert (key >> 20) & ((1 << 128) - 1) == int.from_bytes(address, "big")
    assert key & 0xFFFFF == 0
    assert table_key(Table.R6, key, 0) == key


def test_ipv6_address_past_header_end_reads_zero():
    header = header_from({28: 0xAA, 29: 0xBB, 30: 0xCC, 31: 0xDD})
    profile = Profile(route_en=True, route_v6=True, vrf_offset=0, addr_offset=28)
    key = route_key(header, profile)
    assert (key >> 20) & ((1 << 128) - 1) == 0xAABBCCDD << 96


def test_range_bits_edges():
    ranges = [PortRange(80, 80), PortRange(1024, 65535), PortRange(10, 5), PortRange(0, 0)]
    assert range_bits(80, ranges) == 0b0001
    assert range_bits(79, ranges) == 0
    assert range_bits(1023, ranges) == 0
    assert range_bits(1024, ranges) == 0b0010
    assert range_bits(65535, ranges) == 0b0010
    assert range_bits(7, ranges) == 0
    assert range_bits(0, ranges) == 0b1000


def test_acl_key_byte_sources():
    selectors = [0] * 40
    selectors[0] = 5
    selectors[1] = 32
    selectors[2] = 33
    selectors[3] = 34
    selectors[4] = 35
    selectors[5] = 36
    selectors[6] = 37
    selectors[7] = 63
    selectors[39] = 31
    profile = Profile(acl_en=True, src_port_offset=20, dst_port_offset=22, acl_byte_sel=selectors)
    ranges = [PortRange(1, 0)] * 32
    ranges[0] = PortRange(80, 80)
    ranges[9] = PortRange(0, 100)
    ranges[16 + 3] = PortRange(443, 443)
    ranges[16 + 12] = PortRange(400, 500)
    header = header_from({5: 0x77, 20: 0, 21: 80, 22: 0x01, 23: 0xBB, 31: 0x99})
    key = acl_key(header, 9, profile, ranges)
    key_bytes = key.to_bytes(40, "big")
    assert key_bytes[0] == 0x77
    assert key_bytes[1] == 0x02
    assert key_bytes[2] == 0x01
    assert key_bytes[3] == 0x10
    assert key_bytes[4] == 0x08
    assert key_bytes[5] == 9
    assert key_bytes[6] == 0
    assert key_bytes[7] == 0
    assert key_bytes[39] == 0x99
    assert table_key(Table.A4, 0, key) == int.from_bytes(key_bytes[:20], "big")


def test_profile_words_round_trip():
    profile = Profile(
        route_en=True,
        route_v6=False,
        acl_en=True,
        acl_v6=True,
        vrf_offset=3,
        addr_offset=17,
        src_port_offset=30,
        dst_port_offset=31,
        default_next_hop=0xABCDE,
        default_action=0x123456,
        acl_byte_sel=[(7 * k) % 64 for k in range(40)],
    )
    words = profile.to_words()
    assert words[0] == 0x1E11030D
    assert words[1] == 31
    assert words[4] == 0x150E0700
    assert all(w & ~m == 0 for w, m in zip(words, PROFILE_WORD_MASKS))
    assert Profile.from_words(words) == profile
