"""Unit tests of sol_keybld against the reference model."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

from keybld_model import (
    ACL_KEY_BYTES,
    HDR_BYTES,
    MAX_GROUP,
    NUM_PROFILES,
    NUM_RANGES,
    PKT_LEN_W,
    REQ_USER_W,
    ROW_W,
    SEL_DST_RANGE_HI,
    SEL_DST_RANGE_LO,
    SEL_PROFILE,
    SEL_SRC_RANGE_HI,
    SEL_SRC_RANGE_LO,
    TBL_A4,
    TBL_A6,
    TBL_R4,
    TBL_R6,
    Inputs,
    KeybldModel,
    Profile,
    bank_index_width,
    pack_bank_map,
    pack_profiles,
    pack_ranges,
)

CLOCK_NS = 2.5
NO_MATCH = (1, 0)  # lo above hi
META_FIELDS = [
    ("valid", 1),
    ("seq", 32),
    ("tag", 16),
    ("route_en", 1),
    ("route_table", 2),
    ("acl_en", 1),
    ("acl_table", 2),
    ("default_next_hop", 20),
    ("default_action", 24),
    ("pkt_len", PKT_LEN_W),
]


def infer_banks(map_width):
    for banks in range(1, 65):
        if banks * (3 + bank_index_width(banks)) == map_width:
            return banks
    raise AssertionError(f"no bank count gives a map of {map_width} bits")


def header_with(values):
    """Header from a {byte index: value} map, other bytes zero."""
    tdata = 0
    for index, value in values.items():
        tdata |= value << (8 * index)
    return tdata


def set_field16(tdata, offset, value):
    for i, byte in enumerate((value >> 8, value & 0xFF)):
        if offset + i < HDR_BYTES:
            tdata &= ~(0xFF << (8 * (offset + i)))
            tdata |= byte << (8 * (offset + i))
    return tdata


class Bits:
    """Bit string of a port, read once per check."""

    def __init__(self, handle):
        self.text = str(handle.value)
        self.width = len(self.text)

    def field(self, low, width):
        chunk = self.text[self.width - low - width:self.width - low]
        if any(c not in "01" for c in chunk):
            return None
        return int(chunk, 2)


class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.num_banks = infer_banks(len(dut.bankmap_keybld_map))
        self.model = KeybldModel(self.num_banks)
        self.profiles = [Profile() for _ in range(NUM_PROFILES)]
        self.ranges = [NO_MATCH] * (2 * NUM_RANGES)
        self.bank_map = [(0, TBL_R4, 0)] * self.num_banks
        self.rst_n = 0
        self.pending = None
        self.packed = {}
        self.lookups_checked = 0
        self.idle_rng = None  # random payload under tvalid low
        self.len_rng = random.Random(97)  # packet lengths of requests that name none
        self.held_checks = 0
        self.lane_checks = 0

    async def start(self):
        Clock(self.dut.clk, CLOCK_NS, unit="ns").start(start_high=False)
        self.drive(None)
        await self.reset()

    def write_packed(self, name, value):
        if self.packed.get(name) != value:
            getattr(self.dut, name).value = value
            self.packed[name] = value

    def drive(self, req):
        """Drive the inputs that the next clock edge samples."""
        dut = self.dut
        if req is None:
            tvalid, tdata, tuser = 0, 0, 0
            if self.idle_rng is not None:
                tdata = self.idle_rng.getrandbits(8 * HDR_BYTES)
                tuser = self.idle_rng.getrandbits(REQ_USER_W)
        else:
            tdata, profile_id, tag, *length = req
            pkt_len = length[0] if length else self.len_rng.getrandbits(PKT_LEN_W)
            tvalid, tuser = 1, (pkt_len << 20) | (tag << 4) | profile_id
        dut.rst_n.value = self.rst_n
        dut.s_axis_req_tvalid.value = tvalid
        dut.s_axis_req_tdata.value = tdata
        dut.s_axis_req_tuser.value = tuser
        self.write_packed("csr_keybld_profiles", pack_profiles(self.profiles))
        self.write_packed("csr_keybld_ranges", pack_ranges(self.ranges))
        self.write_packed("bankmap_keybld_map", pack_bank_map(self.bank_map, self.num_banks))
        self.pending = Inputs(
            rst_n=self.rst_n,
            tvalid=tvalid,
            tdata=tdata,
            tuser=tuser,
            profiles=tuple(self.profiles),
            ranges=tuple(self.ranges),
            bank_map=tuple(self.bank_map),
        )

    async def step(self, req=None):
        """One clock: the edge, then the next inputs, then the check."""
        await RisingEdge(self.dut.clk)
        self.model.edge(self.pending)
        self.drive(req)
        if not self.rst_n:
            self.model.reset()
        await ReadOnly()
        self.check()

    async def reset(self, cycles=3):
        self.rst_n = 0
        for _ in range(cycles):
            await self.step()
        self.rst_n = 1
        await self.step()

    async def idle(self, cycles):
        for _ in range(cycles):
            await self.step()

    async def drain(self):
        await self.idle(6)

    def check(self):
        dut = self.dut
        model = self.model
        ready = Bits(dut.s_axis_req_tready).field(0, 1)
        assert ready == model.ready, f"tready {ready}, expected {model.ready}"
        next_seq = Bits(dut.keybld_csr_next_seq).field(0, 32)
        assert next_seq == model.next_seq, f"next_seq {next_seq}, expected {model.next_seq}"
        valid_q4 = Bits(dut.keybld_bankmap_valid_q4).field(0, 1)
        assert valid_q4 == int(model.stage[3] is not None), "bankmap_valid_q4 wrong"

        meta_bits = Bits(dut.keybld_result_meta_q5)
        meta = {}
        low = meta_bits.width
        for name, width in META_FIELDS:
            low -= width
            meta[name] = meta_bits.field(low, width)
        expected = model.meta()
        assert meta["valid"] == int(expected is not None), f"meta valid {meta['valid']}"
        if expected is not None:
            for name, value in expected.items():
                assert meta[name] == value, f"seq {expected['seq']}: meta {name} {meta[name]}, expected {value}"
            self.lookups_checked += 1

        keys = Bits(dut.keybld_bank_keys_q5)
        key_w = 1 + MAX_GROUP * ROW_W
        assert keys.width == key_w * self.num_banks
        for bank in range(self.num_banks):
            base = bank * key_w
            en = keys.field(base + MAX_GROUP * ROW_W, 1)
            assert en == model.bank_en[bank], f"bank {bank} en {en}, expected {model.bank_en[bank]}"
            if model.lanes[bank] is None:
                continue
            if not en:
                self.held_checks += 1
            for lane in range(MAX_GROUP):
                got = keys.field(base + lane * ROW_W, ROW_W)
                want = model.lanes[bank][lane]
                assert got == want, (
                    f"bank {bank} lane {lane}: got {got if got is None else hex(got)}, expected {want:#x}"
                )
                self.lane_checks += 1


def full_profile(**changes):
    base = dict(route_en=1, route_v6=0, acl_en=1, acl_v6=0)
    base.update(changes)
    return Profile(**base)


def assign_tables(bench, tables):
    """Assign banks to the given tables in turn, ranked in bank order."""
    ranks = {}
    bench.bank_map = []
    for bank in range(bench.num_banks):
        table = tables[bank % len(tables)]
        if table is None:
            bench.bank_map.append((0, TBL_R4, 0))
            continue
        rank = ranks.get(table, 0)
        ranks[table] = rank + 1
        bench.bank_map.append((1, table, rank % bench.num_banks))


async def run_lookups(bench, lookups):
    """Issue lookups back to back and wait for the last to leave stage 5."""
    for req in lookups:
        await bench.step(req)
    await bench.drain()


# DIRECTED TESTS


@cocotb.test()
async def test_packet_length(dut):
    """A one walks through the packet length of TUSER, next to a tag and
    profile of all ones, and reaches the stage-5 fields unchanged."""
    bench = Bench(dut)
    await bench.start()
    assign_tables(bench, [TBL_R4, TBL_A6])
    bench.profiles[15] = full_profile()
    lengths = [0, (1 << PKT_LEN_W) - 1] + [1 << bit for bit in range(PKT_LEN_W)]
    await run_lookups(bench, [(header_with({0: index}), 15, 0xFFFF, length)
                              for index, length in enumerate(lengths)])
    await run_lookups(bench, [(header_with({0: index}), 0, 0, length)
                              for index, length in enumerate(lengths)])
    assert bench.lookups_checked == 2 * len(lengths)


@cocotb.test()
async def test_reset_and_ready(dut):
    bench = Bench(dut)
    await bench.start()
    assign_tables(bench, [TBL_R4, TBL_A6])
    bench.profiles[1] = full_profile(default_next_hop=0x12345, default_action=0xABCDEF)

    # Request held across the end of reset, taken one edge after release
    bench.rst_n = 0
    await bench.step((header_with({0: 0x11}), 1, 0x0101))
    bench.rst_n = 1
    await bench.step((header_with({0: 0x22}), 1, 0x0202))
    await bench.step((header_with({0: 0x33}), 1, 0x0303))
    await bench.drain()
    assert bench.lookups_checked == 1

    # Reset with lookups in every stage
    for tag in range(5):
        await bench.step((header_with({1: tag}), 1, 0x1000 + tag))
    await bench.reset(cycles=2)
    assert bench.model.stage == [None] * 5
    for tag in range(7):
        await bench.step((header_with({2: tag}), 1, 0x2000 + tag))
    await bench.drain()
    assert bench.model.next_seq == 7


@cocotb.test()
async def test_acl_byte_sources(dut):
    bench = Bench(dut)
    await bench.start()
    assign_tables(bench, [TBL_A4, TBL_A6])
    bench.ranges = [(100 + 10 * i, 104 + 10 * i) for i in range(NUM_RANGES)] * 2

    # Every selector value once, in two profiles
    selectors = list(range(64))
    low = tuple(selectors[:ACL_KEY_BYTES])
    high = tuple(selectors[64 - ACL_KEY_BYTES:])
    for profile_id, sel in ((3, low), (12, high)):
        bench.profiles[profile_id] = full_profile(
            acl_v6=1, acl_byte_sel=sel, src_port_offset=4, dst_port_offset=6
        )
    tdata = header_with({b: 0xA0 ^ b for b in range(HDR_BYTES)})
    tdata = set_field16(tdata, 4, 112)  # source range 1
    tdata = set_field16(tdata, 6, 150)  # destination range 5

    await run_lookups(bench, [(tdata, 3, 1), (tdata, 12, 2)])

    # Range bytes with bits in both halves, every profile id
    bench.ranges = [(0, 0xFFFF) if i % 3 == 0 else NO_MATCH for i in range(NUM_RANGES)]
    bench.ranges += [(0x50, 0x60) if i % 5 != 0 else NO_MATCH for i in range(NUM_RANGES)]
    sel = tuple([SEL_SRC_RANGE_HI, SEL_SRC_RANGE_LO, SEL_DST_RANGE_HI, SEL_DST_RANGE_LO, SEL_PROFILE] * 8)
    for profile_id in range(NUM_PROFILES):
        bench.profiles[profile_id] = full_profile(acl_v6=profile_id % 2, acl_byte_sel=sel, dst_port_offset=9)
    tdata = set_field16(0, 9, 0x55)
    await run_lookups(bench, [(tdata, p, p) for p in range(NUM_PROFILES)])
    assert bench.lookups_checked == 2 + NUM_PROFILES


@cocotb.test()
async def test_route_keys(dut):
    bench = Bench(dut)
    await bench.start()
    assign_tables(bench, [TBL_R4, TBL_R6])
    rng = random.Random(11)
    tdata = rng.getrandbits(8 * HDR_BYTES)
    addr_offsets = (0, 1, 13, 16, 17, 27, 28, 29, 30, 31)
    cases = [(v6, vrf, addr) for v6 in (0, 1) for vrf in (0, 7, 29, 30, 31) for addr in addr_offsets]
    for index, (v6, vrf, addr) in enumerate(cases):
        profile_id = index % NUM_PROFILES
        bench.profiles[profile_id] = full_profile(route_v6=v6, vrf_offset=vrf, addr_offset=addr, acl_en=0)
        await bench.step((tdata, profile_id, index))
        # Hold each profile until its lookup has read it
        await bench.step()
    await bench.drain()
    assert bench.lookups_checked == len(cases)


@cocotb.test()
async def test_range_edges(dut):
    bench = Bench(dut)
    await bench.start()
    assign_tables(bench, [TBL_A4])
    ranges = [
        (1000, 2000),
        (0, 0),
        (0xFFFF, 0xFFFF),
        (0, 0xFFFF),
        (2000, 1000),  # lo above hi
        (1500, 1500),
        (999, 1001),
        (2001, 2001),
        (1, 0xFFFE),
        (0x8000, 0x8000),
        (0x7FFF, 0x8001),
        (5, 4),
        (1000, 1000),
        (2000, 2000),
        (1999, 2000),
        (0, 999),
    ]
    bench.ranges = ranges + list(reversed(ranges))
    sel = tuple([SEL_SRC_RANGE_HI, SEL_SRC_RANGE_LO, SEL_DST_RANGE_HI, SEL_DST_RANGE_LO] * 10)
    bench.profiles[5] = full_profile(acl_byte_sel=sel, src_port_offset=0, dst_port_offset=31)
    bench.profiles[6] = full_profile(acl_byte_sel=sel, src_port_offset=30, dst_port_offset=2)
    ports = set()
    for lo, hi in ranges:
        for port in (lo - 1, lo, lo + 1, hi - 1, hi, hi + 1):
            if 0 <= port <= 0xFFFF:
                ports.add(port)
    lookups = []
    for port in sorted(ports):
        other = (port * 7 + 3) & 0xFFFF
        tdata = set_field16(set_field16(0, 0, port), 31, other)
        lookups.append((tdata, 5, port & 0xFFFF))
        tdata = set_field16(set_field16(0, 30, port), 2, other)
        lookups.append((tdata, 6, port & 0xFFFF))

    # A port field at the last byte takes a zero low byte, never byte 0
    bench.profiles[7] = full_profile(acl_byte_sel=sel, src_port_offset=31, dst_port_offset=31)
    for high in (0x80, 0x00, 0xFF, 0x03):
        lookups.append((header_with({0: 0xFF, 31: high}), 5, high))
        lookups.append((header_with({0: 0xFF, 31: high}), 7, high))
    await run_lookups(bench, lookups)
    assert bench.lookups_checked == len(lookups)


@cocotb.test()
async def test_lane_patterns(dut):
    bench = Bench(dut)
    await bench.start()
    rng = random.Random(5)
    sel = tuple(rng.randrange(HDR_BYTES) for _ in range(ACL_KEY_BYTES))
    combos = [(re, rv6, ae, av6) for re in (0, 1) for rv6 in (0, 1) for ae in (0, 1) for av6 in (0, 1)]
    for profile_id, (re, rv6, ae, av6) in enumerate(combos):
        bench.profiles[profile_id] = Profile(
            route_en=re, route_v6=rv6, acl_en=ae, acl_v6=av6, vrf_offset=3, addr_offset=8, acl_byte_sel=sel
        )
    layouts = [
        [TBL_R4, TBL_R6, TBL_A4, TBL_A6, None],
        [TBL_A6, TBL_A4, TBL_R6, TBL_R4],
        [None, TBL_R4, None, TBL_A6],
        [TBL_R6, TBL_A4],
        [TBL_A4, TBL_R6],
        [TBL_R4, TBL_A6],
        [TBL_A6, TBL_R4],
    ]
    for layout in layouts:
        assign_tables(bench, layout)
        lookups = [(rng.getrandbits(8 * HDR_BYTES), p, p) for p in range(len(combos))]
        await run_lookups(bench, lookups)

    # Map change in each cycle around the bank key select
    base = [TBL_R4, TBL_A4]
    other = [TBL_A6, TBL_R6]
    for offset in range(7):
        assign_tables(bench, base)
        for cycle in range(7):
            if cycle == offset:
                assign_tables(bench, other)
            req = (rng.getrandbits(8 * HDR_BYTES), 15, 100 + offset) if cycle == 0 else None
            await bench.step(req)
        await bench.drain()
    assert bench.lookups_checked == len(layouts) * len(combos) + 7
    assert bench.model.enabled_tables == {TBL_R4, TBL_R6, TBL_A4, TBL_A6}


@cocotb.test()
async def test_disabled_banks(dut):
    bench = Bench(dut)
    await bench.start()
    assign_tables(bench, [TBL_R4, TBL_A4, TBL_R6, TBL_A6])
    rng = random.Random(8)
    bench.profiles[0] = full_profile()
    bench.profiles[1] = full_profile(route_v6=1, acl_v6=1)
    bench.profiles[2] = Profile()
    bench.profiles[3] = full_profile(acl_en=0)
    bench.profiles[4] = full_profile(route_en=0, acl_v6=1)

    # Load every bank, then lookups that leave some banks alone
    await run_lookups(bench, [(rng.getrandbits(256), 0, 1), (rng.getrandbits(256), 1, 2)])
    for profile_id in (2, 3, 4, 2, 0, 2):
        await bench.step((rng.getrandbits(256), profile_id, 10 + profile_id))
        await bench.idle(rng.randrange(3))
    await bench.drain()

    # Unassigned banks keep their lanes
    bench.bank_map = [(0, table, rank) for _, table, rank in bench.bank_map]
    await run_lookups(bench, [(rng.getrandbits(256), p, p) for p in range(2)])
    assert bench.held_checks > 0


@cocotb.test()
async def test_profile_change_at_read(dut):
    bench = Bench(dut)
    await bench.start()
    assign_tables(bench, [TBL_R6, TBL_A6, TBL_R4, TBL_A4])
    rng = random.Random(21)
    bench.ranges = [(rng.randrange(0x8000), 0x8000 + rng.randrange(0x8000)) for _ in range(2 * NUM_RANGES)]
    old = Profile(
        route_en=1, route_v6=0, acl_en=1, acl_v6=0,
        vrf_offset=1, addr_offset=2, src_port_offset=3, dst_port_offset=4,
        default_next_hop=0x11111, default_action=0x222222,
        acl_byte_sel=tuple(k for k in range(ACL_KEY_BYTES)),
    )
    new = Profile(
        route_en=1, route_v6=1, acl_en=1, acl_v6=1,
        vrf_offset=20, addr_offset=10, src_port_offset=25, dst_port_offset=27,
        default_next_hop=0xEEEEE, default_action=0xDDDDDD,
        acl_byte_sel=tuple(63 - k for k in range(ACL_KEY_BYTES)),
    )

    # The write lands k cycles after the request is driven; the lookup reads
    # its profile at the edge after acceptance, so k <= 1 sees the new one.
    for write_cycle in range(5):
        bench.profiles[7] = old
        await bench.idle(2)
        tdata = rng.getrandbits(8 * HDR_BYTES)
        for cycle in range(7):
            if cycle == write_cycle:
                bench.profiles[7] = new
            await bench.step((tdata, 7, write_cycle) if cycle == 0 else None)
            if cycle == 5:
                meta = bench.model.meta()
                seen = new if write_cycle <= 1 else old
                assert meta is not None and meta["default_next_hop"] == seen.default_next_hop
        await bench.drain()
    assert bench.lookups_checked == 5


@cocotb.test()
async def test_seq_wrap(dut):
    bench = Bench(dut)
    await bench.start()
    assign_tables(bench, [TBL_R4])
    bench.profiles[0] = full_profile()

    # Preset the counter and its increment in the cycle after reset release,
    # while the checker is still disabled, to reach the wrap without four
    # billion requests.
    bench.rst_n = 0
    await bench.idle(2)
    bench.rst_n = 1
    await RisingEdge(dut.clk)
    bench.model.edge(bench.pending)
    bench.drive(None)
    dut.seq_next_q.value = 0xFFFFFFFD
    dut.seq_plus_q.value = 0xFFFFFFFE
    bench.model.set_next_seq(0xFFFFFFFD)
    await ReadOnly()
    bench.check()

    await bench.idle(1)
    await run_lookups(bench, [(i, 0, i) for i in range(6)])
    assert bench.model.next_seq == 3
    assert bench.lookups_checked == 6


# RANDOM TEST


def random_profile(rng):
    def offset():
        return rng.randrange(26, 32) if rng.random() < 0.25 else rng.randrange(32)

    def selector():
        roll = rng.random()
        if roll < 0.3:
            return rng.randrange(32, 37)
        if roll < 0.4:
            return rng.randrange(37, 64)
        return rng.randrange(32)

    return Profile(
        route_en=int(rng.random() < 0.8),
        route_v6=rng.randrange(2),
        acl_en=int(rng.random() < 0.8),
        acl_v6=rng.randrange(2),
        vrf_offset=offset(),
        addr_offset=offset(),
        src_port_offset=offset(),
        dst_port_offset=offset(),
        default_next_hop=rng.getrandbits(20),
        default_action=rng.getrandbits(24),
        acl_byte_sel=tuple(selector() for _ in range(ACL_KEY_BYTES)),
    )


def random_range(rng):
    kind = rng.random()
    lo = rng.randrange(0x10000)
    if kind < 0.15:
        return (lo, rng.randrange(lo)) if lo else (1, 0)
    if kind < 0.3:
        return (lo, lo)
    if kind < 0.4:
        return (0, 0xFFFF)
    return (lo, min(0xFFFF, lo + rng.randrange(1, 4096)))


def random_map(rng, num_banks):
    ranks = list(range(num_banks))
    rng.shuffle(ranks)
    return [
        (int(rng.random() < 0.85), rng.randrange(4), ranks[bank])
        for bank in range(num_banks)
    ]


@cocotb.test()
async def test_random(dut):
    bench = Bench(dut)
    await bench.start()
    rng = random.Random(20240601)
    bench.profiles = [random_profile(rng) for _ in range(NUM_PROFILES)]
    bench.ranges = [random_range(rng) for _ in range(2 * NUM_RANGES)]
    bench.bank_map = random_map(rng, bench.num_banks)
    bench.idle_rng = random.Random(7)
    total = 2000
    issued = 0
    while issued < total:
        roll = rng.random()
        if roll < 0.02:
            bench.profiles[rng.randrange(NUM_PROFILES)] = random_profile(rng)
        elif roll < 0.04:
            bench.ranges[rng.randrange(2 * NUM_RANGES)] = random_range(rng)
        elif roll < 0.07:
            bench.bank_map = random_map(rng, bench.num_banks)

        if rng.random() < 0.75:
            profile_id = rng.randrange(NUM_PROFILES)
            profile = bench.profiles[profile_id]
            tdata = rng.getrandbits(8 * HDR_BYTES)
            # Put range edges on the port fields most of the time
            for offset, table in ((profile.src_port_offset, 0), (profile.dst_port_offset, NUM_RANGES)):
                if rng.random() < 0.7:
                    lo, hi = bench.ranges[table + rng.randrange(NUM_RANGES)]
                    port = rng.choice((lo - 1, lo, hi, hi + 1)) & 0xFFFF
                    tdata = set_field16(tdata, offset, port)
            await bench.step((tdata, profile_id, rng.getrandbits(16)))
            issued += 1
        else:
            await bench.step()
    await bench.drain()
    assert bench.lookups_checked == total
    assert bench.model.enabled_tables == {TBL_R4, TBL_R6, TBL_A4, TBL_A6}
