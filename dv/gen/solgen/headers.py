from solmodel import Table, range_bits
from solmodel.keys import (
    HEADER_BYTES,
    SEL_DST_RANGE_HIGH,
    SEL_DST_RANGE_LOW,
    SEL_HEADER_LAST,
    SEL_SRC_RANGE_HIGH,
    SEL_SRC_RANGE_LOW,
)

HEADER_BITS = 8 * HEADER_BYTES


def set_byte(header, index, value, care=0xFF):
    if index >= HEADER_BYTES:
        return header
    old = (header >> (8 * index)) & 0xFF
    new = (old & ~care) | (value & care)
    return (header & ~(0xFF << (8 * index))) | (new << (8 * index))


def set_field(header, offset, length, value):
    for i in range(length):
        byte = (value >> (8 * (length - 1 - i))) & 0xFF
        header = set_byte(header, offset + i, byte)
    return header


class HeaderBuilder:
    """Builds header vectors whose keys hit a given ternary entry under a profile."""

    def __init__(self, rng):
        self.rng = rng

    def random_header(self):
        return self.rng.getrandbits(HEADER_BITS)

    def _target(self, value, mask, width):
        return value | (self.rng.getrandbits(width) & ~mask)

    def route_header(self, profile, table, value, mask, base=None):
        header = self.random_header() if base is None else base
        if table == Table.R4:
            key = self._target(value, mask, 80) << 80
        else:
            key = self._target(value, mask, 160)
        vrf = key >> 148
        top = self.rng.getrandbits(4)
        header = set_field(header, profile.vrf_offset, 2, top << 12 | vrf)
        if profile.route_v6:
            header = set_field(header, profile.addr_offset, 16, (key >> 20) & ((1 << 128) - 1))
        else:
            header = set_field(header, profile.addr_offset, 4, (key >> 116) & 0xFFFFFFFF)
        return header

    def _port_for(self, wanted, care, ranges):
        """A port whose range bits equal wanted on every cared bit, if one is found."""
        candidates = []
        for port_range in ranges:
            for port in (port_range.lo, port_range.hi, port_range.lo - 1, port_range.hi + 1):
                if 0 <= port <= 0xFFFF:
                    candidates.append(port)
        candidates += [self.rng.getrandbits(16) for _ in range(8)]
        self.rng.shuffle(candidates)
        for port in candidates:
            if (range_bits(port, ranges) ^ wanted) & care == 0:
                return port
        return None

    def acl_header(self, profile, ranges, table, value, mask, base=None):
        header = self.random_header() if base is None else base
        key_bytes = 20 if table == Table.A4 else 40
        width = 8 * key_bytes
        target = self._target(value, mask, width)
        src_want = src_care = dst_want = dst_care = 0
        placements = []
        for k in range(key_bytes):
            shift = width - 8 - 8 * k
            byte = (target >> shift) & 0xFF
            care = (mask >> shift) & 0xFF
            selector = profile.acl_byte_sel[k]
            if selector <= SEL_HEADER_LAST:
                placements.append((selector, byte, care))
            elif selector == SEL_SRC_RANGE_HIGH:
                src_want |= byte << 8
                src_care |= care << 8
            elif selector == SEL_SRC_RANGE_LOW:
                src_want |= byte
                src_care |= care
            elif selector == SEL_DST_RANGE_HIGH:
                dst_want |= byte << 8
                dst_care |= care << 8
            elif selector == SEL_DST_RANGE_LOW:
                dst_want |= byte
                dst_care |= care
        if src_care:
            port = self._port_for(src_want, src_care, ranges[:16])
            if port is not None:
                header = set_field(header, profile.src_port_offset, 2, port)
        if dst_care:
            port = self._port_for(dst_want, dst_care, ranges[16:])
            if port is not None:
                header = set_field(header, profile.dst_port_offset, 2, port)
        for index, byte, care in placements:
            header = set_byte(header, index, byte, care)
        return header
