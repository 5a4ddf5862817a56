from dataclasses import dataclass, field as dc_field

from .spec import (
    ACL_KEY_BITS,
    ACL_KEY_BYTES,
    HEADER_BYTES,
    NUM_RANGES,
    PROFILE_WORDS,
    ROUTE_KEY_BITS,
    Table,
    field,
    ones,
)

SEL_HEADER_LAST = 31
SEL_SRC_RANGE_HIGH = 32
SEL_SRC_RANGE_LOW = 33
SEL_DST_RANGE_HIGH = 34
SEL_DST_RANGE_LOW = 35
SEL_PROFILE = 36
SEL_ZERO = 37
SEL_MAX = 63

VRF_BITS = 12
IPV4_BYTES = 4
IPV6_BYTES = 16
ROUTE_ADDR_TOP = 147


@dataclass
class Profile:
    route_en: bool = False
    route_v6: bool = False
    acl_en: bool = False
    acl_v6: bool = False
    vrf_offset: int = 0
    addr_offset: int = 0
    src_port_offset: int = 0
    dst_port_offset: int = 0
    default_next_hop: int = 0
    default_action: int = 0
    acl_byte_sel: list = dc_field(default_factory=lambda: [0] * ACL_KEY_BYTES)

    @property
    def route_table(self):
        if not self.route_en:
            return None
        return Table.R6 if self.route_v6 else Table.R4

    @property
    def acl_table(self):
        if not self.acl_en:
            return None
        return Table.A6 if self.acl_v6 else Table.A4

    def to_words(self):
        words = [0] * PROFILE_WORDS
        words[0] = (
            int(self.route_en)
            | int(self.route_v6) << 1
            | int(self.acl_en) << 2
            | int(self.acl_v6) << 3
            | (self.vrf_offset & 0x1F) << 8
            | (self.addr_offset & 0x1F) << 16
            | (self.src_port_offset & 0x1F) << 24
        )
        words[1] = self.dst_port_offset & 0x1F
        words[2] = self.default_next_hop & ones(20)
        words[3] = self.default_action & ones(24)
        for k, selector in enumerate(self.acl_byte_sel):
            words[4 + k // 4] |= (selector & 0x3F) << (8 * (k % 4))
        return words

    @classmethod
    def from_words(cls, words):
        profile = cls(
            route_en=bool(field(words[0], 0, 0)),
            route_v6=bool(field(words[0], 1, 1)),
            acl_en=bool(field(words[0], 2, 2)),
            acl_v6=bool(field(words[0], 3, 3)),
            vrf_offset=field(words[0], 12, 8),
            addr_offset=field(words[0], 20, 16),
            src_port_offset=field(words[0], 28, 24),
            dst_port_offset=field(words[1], 4, 0),
            default_next_hop=field(words[2], 19, 0),
            default_action=field(words[3], 23, 0),
        )
        profile.acl_byte_sel = [
            field(words[4 + k // 4], 8 * (k % 4) + 5, 8 * (k % 4)) for k in range(ACL_KEY_BYTES)
        ]
        return profile


# Readable bits of each profile word (words 14 and 15 are reserved)
PROFILE_WORD_MASKS = [0x1F1F1F0F, 0x1F, ones(20), ones(24)] + [0x3F3F3F3F] * 10 + [0, 0]


@dataclass
class PortRange:
    lo: int = 0
    hi: int = 0

    def to_word(self):
        return (self.lo & 0xFFFF) | (self.hi & 0xFFFF) << 16

    @classmethod
    def from_word(cls, word):
        return cls(lo=field(word, 15, 0), hi=field(word, 31, 16))

    def contains(self, port):
        return self.lo <= port <= self.hi


def header_byte(header, index):
    if index >= HEADER_BYTES:
        return 0
    return (header >> (8 * index)) & 0xFF


def header_field(header, offset, length):
    value = 0
    for index in range(offset, offset + length):
        value = (value << 8) | header_byte(header, index)
    return value


def route_key(header, profile):
    vrf = header_field(header, profile.vrf_offset, 2) & ones(VRF_BITS)
    key = vrf << (ROUTE_KEY_BITS - VRF_BITS)
    if profile.route_v6:
        address = header_field(header, profile.addr_offset, IPV6_BYTES)
        key |= address << (ROUTE_ADDR_TOP + 1 - 8 * IPV6_BYTES)
    else:
        address = header_field(header, profile.addr_offset, IPV4_BYTES)
        key |= address << (ROUTE_ADDR_TOP + 1 - 8 * IPV4_BYTES)
    return key


def range_bits(port, ranges):
    bits = 0
    for index, port_range in enumerate(ranges):
        if port_range.lo <= port <= port_range.hi:
            bits |= 1 << index
    return bits


def acl_key(header, profile_number, profile, ranges):
    assert len(ranges) == NUM_RANGES
    src_port = header_field(header, profile.src_port_offset, 2)
    dst_port = header_field(header, profile.dst_port_offset, 2)
    src_bits = range_bits(src_port, ranges[:16])
    dst_bits = range_bits(dst_port, ranges[16:])
    key = 0
    for k in range(ACL_KEY_BYTES):
        selector = profile.acl_byte_sel[k]
        if selector <= SEL_HEADER_LAST:
            byte = header_byte(header, selector)
        elif selector == SEL_SRC_RANGE_HIGH:
            byte = src_bits >> 8
        elif selector == SEL_SRC_RANGE_LOW:
            byte = src_bits & 0xFF
        elif selector == SEL_DST_RANGE_HIGH:
            byte = dst_bits >> 8
        elif selector == SEL_DST_RANGE_LOW:
            byte = dst_bits & 0xFF
        elif selector == SEL_PROFILE:
            byte = profile_number
        else:
            byte = 0
        key |= byte << (ACL_KEY_BITS - 8 - 8 * k)
    return key


def table_key(table, route, acl):
    """Bits of the route or ACL key that the table's entries are compared with."""
    if table == Table.R4:
        return route >> 80
    if table == Table.R6:
        return route
    if table == Table.A4:
        return acl >> 160
    return acl
