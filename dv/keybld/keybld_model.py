"""Reference model of the key builder, cycle by cycle at its ports."""

from dataclasses import dataclass, field, replace

HDR_BYTES = 32
ROW_W = 80
ROUTE_KEY_W = 2 * ROW_W
ACL_KEY_W = 4 * ROW_W
ACL_KEY_BYTES = 40
NUM_RANGES = 16
NUM_PROFILES = 16
MAX_GROUP = 4
SEQ_MASK = (1 << 32) - 1
TAG_W = 16
PKT_LEN_W = 14
REQ_USER_W = 4 + TAG_W + PKT_LEN_W  # profile, tag, packet length
STAGES = 5

TBL_R4, TBL_R6, TBL_A4, TBL_A6 = 0, 1, 2, 3

SEL_SRC_RANGE_HI = 32
SEL_SRC_RANGE_LO = 33
SEL_DST_RANGE_HI = 34
SEL_DST_RANGE_LO = 35
SEL_PROFILE = 36


def pack(fields):
    """Pack (value, width) pairs, the first one most significant."""
    word = 0
    for value, width in fields:
        assert 0 <= value < (1 << width), (value, width)
        word = (word << width) | value
    return word


@dataclass(frozen=True)
class Profile:
    route_en: int = 0
    route_v6: int = 0
    acl_en: int = 0
    acl_v6: int = 0
    vrf_offset: int = 0
    addr_offset: int = 0
    src_port_offset: int = 0
    dst_port_offset: int = 0
    default_next_hop: int = 0
    default_action: int = 0
    acl_byte_sel: tuple = field(default_factory=lambda: tuple([63] * ACL_KEY_BYTES))

    WIDTH = 4 + 4 * 5 + 20 + 24 + ACL_KEY_BYTES * 6

    def pack(self):
        sel = 0
        for k, value in enumerate(self.acl_byte_sel):
            assert 0 <= value < 64
            sel |= value << (6 * k)
        return pack([
            (self.route_en, 1),
            (self.route_v6, 1),
            (self.acl_en, 1),
            (self.acl_v6, 1),
            (self.vrf_offset, 5),
            (self.addr_offset, 5),
            (self.src_port_offset, 5),
            (self.dst_port_offset, 5),
            (self.default_next_hop, 20),
            (self.default_action, 24),
            (sel, 6 * ACL_KEY_BYTES),
        ])


def pack_profiles(profiles):
    word = 0
    for index, profile in enumerate(profiles):
        word |= profile.pack() << (index * Profile.WIDTH)
    return word


def pack_ranges(ranges):
    """ranges: 32 (lo, hi) pairs, 0 to 15 source, 16 to 31 destination."""
    word = 0
    for index, (lo, hi) in enumerate(ranges):
        word |= pack([(hi, 16), (lo, 16)]) << (32 * index)
    return word


def bank_index_width(num_banks):
    return max(1, (num_banks - 1).bit_length())


def pack_bank_map(bank_map, num_banks):
    """bank_map: one (assigned, table, rank) triple per bank."""
    rank_w = bank_index_width(num_banks)
    entry_w = 3 + rank_w
    word = 0
    for bank, (assigned, table, rank) in enumerate(bank_map):
        word |= pack([(assigned, 1), (table, 2), (rank, rank_w)]) << (entry_w * bank)
    return word


def header_bytes(tdata):
    return [(tdata >> (8 * b)) & 0xFF for b in range(HDR_BYTES)]


def header_byte(header, index):
    return header[index] if index < HDR_BYTES else 0


def field16(header, offset):
    return (header_byte(header, offset) << 8) | header_byte(header, offset + 1)


def range_bits(port, ranges):
    bits = 0
    for i, (lo, hi) in enumerate(ranges):
        if lo <= port <= hi:
            bits |= 1 << i
    return bits


def route_key(header, profile):
    key = (field16(header, profile.vrf_offset) & 0xFFF) << (ROUTE_KEY_W - 12)
    addr_bytes = 16 if profile.route_v6 else 4
    for i in range(addr_bytes):
        key |= header_byte(header, profile.addr_offset + i) << (ROUTE_KEY_W - 12 - 8 * (i + 1))
    return key


def acl_key(header, profile, profile_id, src_bits, dst_bits):
    key = 0
    for k, sel in enumerate(profile.acl_byte_sel):
        if sel < HDR_BYTES:
            value = header[sel]
        elif sel == SEL_SRC_RANGE_HI:
            value = src_bits >> 8
        elif sel == SEL_SRC_RANGE_LO:
            value = src_bits & 0xFF
        elif sel == SEL_DST_RANGE_HI:
            value = dst_bits >> 8
        elif sel == SEL_DST_RANGE_LO:
            value = dst_bits & 0xFF
        elif sel == SEL_PROFILE:
            value = profile_id
        else:
            value = 0
        key |= value << (ACL_KEY_W - 8 * (k + 1))
    return key


def segments(key, width):
    mask = (1 << ROW_W) - 1
    return [(key >> (width - ROW_W * (j + 1))) & mask for j in range(width // ROW_W)]


def bank_lanes(table, rkey, akey):
    rseg = segments(rkey, ROUTE_KEY_W)
    aseg = segments(akey, ACL_KEY_W)
    if table == TBL_R4:
        return [rseg[0]] * MAX_GROUP
    if table == TBL_R6:
        return [rseg[j % 2] for j in range(MAX_GROUP)]
    if table == TBL_A4:
        return [aseg[j % 2] for j in range(MAX_GROUP)]
    return [aseg[j] for j in range(MAX_GROUP)]


@dataclass(frozen=True)
class Lookup:
    seq: int
    tag: int
    profile_id: int
    header: tuple
    pkt_len: int = 0
    profile: Profile = None
    src_port: int = 0
    dst_port: int = 0
    src_bits: int = 0
    dst_bits: int = 0
    rkey: int = 0
    akey: int = 0


@dataclass
class Inputs:
    """Port values sampled at one clock edge."""
    rst_n: int
    tvalid: int
    tdata: int
    tuser: int
    profiles: tuple
    ranges: tuple
    bank_map: tuple


class KeybldModel:
    def __init__(self, num_banks):
        self.num_banks = num_banks
        self.lanes = [None] * num_banks
        self.enabled_tables = set()
        self.reset()

    def reset(self):
        self.ready = 0
        self.next_seq = 0
        self.stage = [None] * STAGES
        self.bank_en = [0] * self.num_banks

    def set_next_seq(self, value):
        self.next_seq = value & SEQ_MASK

    def edge(self, inp):
        """Advance by one clock edge with the sampled inputs."""
        if not inp.rst_n:
            self.reset()
            return
        s1, s2, s3, s4, _ = self.stage

        new1 = None
        if inp.tvalid and self.ready:
            new1 = Lookup(
                seq=self.next_seq,
                tag=(inp.tuser >> 4) & 0xFFFF,
                profile_id=inp.tuser & 0xF,
                header=tuple(header_bytes(inp.tdata)),
                pkt_len=(inp.tuser >> (4 + TAG_W)) & ((1 << PKT_LEN_W) - 1),
            )
            self.next_seq = (self.next_seq + 1) & SEQ_MASK

        new2 = None
        if s1 is not None:
            profile = inp.profiles[s1.profile_id]
            new2 = replace(
                s1,
                profile=profile,
                src_port=field16(s1.header, profile.src_port_offset),
                dst_port=field16(s1.header, profile.dst_port_offset),
            )

        new3 = None
        if s2 is not None:
            new3 = replace(
                s2,
                src_bits=range_bits(s2.src_port, inp.ranges[:NUM_RANGES]),
                dst_bits=range_bits(s2.dst_port, inp.ranges[NUM_RANGES:]),
            )

        new4 = None
        if s3 is not None:
            new4 = replace(
                s3,
                rkey=route_key(s3.header, s3.profile),
                akey=acl_key(s3.header, s3.profile, s3.profile_id, s3.src_bits, s3.dst_bits),
            )

        bank_en = [0] * self.num_banks
        if s4 is not None:
            prof = s4.profile
            route_table = TBL_R6 if prof.route_v6 else TBL_R4
            acl_table = TBL_A6 if prof.acl_v6 else TBL_A4
            for bank, (assigned, table, _) in enumerate(inp.bank_map):
                wanted = (prof.route_en and table == route_table) or (prof.acl_en and table == acl_table)
                if assigned and wanted:
                    bank_en[bank] = 1
                    self.enabled_tables.add(table)
                    self.lanes[bank] = bank_lanes(table, s4.rkey, s4.akey)

        self.ready = 1
        self.stage = [new1, new2, new3, new4, s4]
        self.bank_en = bank_en

    def meta(self):
        """Expected result fields of the lookup in stage 5, or None."""
        s5 = self.stage[4]
        if s5 is None:
            return None
        prof = s5.profile
        return {
            "seq": s5.seq,
            "tag": s5.tag,
            "route_en": prof.route_en,
            "route_table": TBL_R6 if prof.route_v6 else TBL_R4,
            "acl_en": prof.acl_en,
            "acl_table": TBL_A6 if prof.acl_v6 else TBL_A4,
            "default_next_hop": prof.default_next_hop,
            "default_action": prof.default_action,
            "pkt_len": s5.pkt_len,
        }
