import cocotb

from tcam_env import TcamEnv
from solgen import HeaderBuilder, prefix_mask, prefix_value, set_field
from solgen.profiles import STANDARD_PAIRS
from solmodel import (
    ROWS_PER_ENTRY,
    PortRange,
    Profile,
    Reg,
    Table,
    acl_key,
    bank_move,
    range_bits,
    route_key,
    slot_write,
    table_key,
)
from solmodel.spec import ROW_BITS

ACL_SOURCES_LOW = 8
ACL_SOURCES_HIGH = 9
ACL_SOURCES_A4 = 10
ROUTE_V4_EDGE = 11
ROUTE_V6_EDGE = 12
ROUTE_V4_MID = 13
RANGE_PROFILE = 14
SWITCH_PROFILE = 15


def width_of(table):
    return ROWS_PER_ENTRY[table] * ROW_BITS


def lookups_for(tables, ranges, table, value, mask, count=2):
    """Requests on every standard profile that searches the table, aimed at one entry."""
    requests = []
    for number, pair in STANDARD_PAIRS.items():
        if table.name not in pair or number not in tables.profiles:
            continue
        profile = tables.profiles[number]
        for _ in range(count):
            tuser = number | tables.rng.getrandbits(16) << 4
            if table in (Table.R4, Table.R6):
                header = tables.headers.route_header(profile, table, value, mask)
            else:
                header = tables.headers.acl_header(profile, ranges, table, value, mask)
            requests.append((header, tuser))
    return requests


@cocotb.test(timeout_time=800, timeout_unit="us")
async def table_order(dut):
    """Overlapping entries across banks of permuted rank, in all four tables."""
    env = TcamEnv(dut, seed=31)
    await env.reset()
    await env.wait_init()
    tables, ranges = await env.setup_standard()
    rng = env.rng
    rows = env.config.bank_rows

    if env.config.num_banks >= 16:
        placement = {
            Table.R4: [(5, 0), (1, 0), (9, 1)],
            Table.R6: [(2, 0), (14, 0), (6, 2)],
            Table.A4: [(0, 0), (13, 1), (3, 0)],
            Table.A6: [(15, 0), (4, 0), (8, 1)],
        }
        spare = [7, 10, 11, 12]
    else:
        placement = {Table.R4: [(1, 0), (0, 0)]}
        spare = []
    for table, moves in placement.items():
        for bank, rank in moves:
            await env.command(tables.move(bank, table, rank))
    for word in range(env.config.bank_map_words):
        await env.check_read(Reg.BANK_MAP + 4 * word)

    for table in placement:
        banks = tables.banks_of(table)
        step = ROWS_PER_ENTRY[table]
        last = rows - step
        for _ in range(6):
            value, mask = tables.random_entry(table, tables.acl_selectors(table))
            copies = []
            for bank in banks:
                row = rng.choice([0, last, rng.randrange(0, rows, step)])
                while (bank, row) in tables.slots:
                    row = rng.randrange(0, rows, step)
                copies.append((bank, row))
                await env.command(tables.write(table, bank, row, value, mask, rng.getrandbits(24)))
            requests = lookups_for(tables, ranges, table, value, mask)
            for header, tuser in requests:
                env.lookup(header, tuser)
            rng.shuffle(copies)
            for bank, row in copies:
                await env.command(tables.invalidate(table, bank, row))
                for header, tuser in requests:
                    env.lookup(header, tuser)
                if rng.random() < 0.5:
                    await env.command(tables.write(table, bank, row, value, mask, rng.getrandbits(24)))
                    for header, tuser in requests:
                        env.lookup(header, tuser)

    # An empty bank spliced in at rank 0 takes over the key
    for table, bank in zip(placement, spare):
        entries = tables.entries_of(table)
        if not entries:
            continue
        _, entry = rng.choice(entries)
        requests = lookups_for(tables, ranges, table, entry.value, entry.mask)
        await env.command(tables.move(bank, table, 0))
        await env.command(tables.write(table, bank, rows - ROWS_PER_ENTRY[table], entry.value, entry.mask, 0x5A5A5A))
        for header, tuser in requests:
            env.lookup(header, tuser)
        await env.command(tables.invalidate(table, bank, rows - ROWS_PER_ENTRY[table]))
        await env.command(tables.move(bank, table, 9))
        await env.command(tables.write(table, bank, 0, entry.value, entry.mask, 0xA5A5A5))
        for header, tuser in requests:
            env.lookup(header, tuser)

    # Random fill with lookups on two tables at once
    for _ in range(60):
        await env.command(tables.random_command(tables=tuple(placement)))
        for _ in range(4):
            env.lookup(*tables.lookup(ranges))
    await env.quiet()
    for bank in range(env.config.num_banks):
        await env.check_read(Reg.VALID_COUNT + 4 * bank)
    await env.finish()


def source_profiles():
    low = Profile(acl_en=True, acl_v6=True, src_port_offset=18, dst_port_offset=20,
                  default_action=0x0A0008, acl_byte_sel=list(range(40)))
    high = Profile(acl_en=True, acl_v6=True, src_port_offset=18, dst_port_offset=20,
                   default_action=0x0A0009, acl_byte_sel=[24 + k for k in range(40)])
    narrow = Profile(acl_en=True, acl_v6=False, src_port_offset=3, dst_port_offset=30,
                     default_action=0x0A000A, acl_byte_sel=[36 - k for k in range(20)] + [37] * 20)
    return {ACL_SOURCES_LOW: low, ACL_SOURCES_HIGH: high, ACL_SOURCES_A4: narrow}


def route_profiles():
    return {
        ROUTE_V4_EDGE: Profile(route_en=True, vrf_offset=30, addr_offset=28, default_next_hop=0x0B00B),
        ROUTE_V6_EDGE: Profile(route_en=True, route_v6=True, vrf_offset=31, addr_offset=20,
                               default_next_hop=0x0B00C),
        ROUTE_V4_MID: Profile(route_en=True, vrf_offset=7, addr_offset=8, default_next_hop=0x0B00D),
    }


def mutate_source(rng, header, profile, k):
    """Change whatever key byte k is built from, where it comes from the header."""
    selector = profile.acl_byte_sel[k]
    if selector <= 31:
        return header ^ (1 << (8 * selector + rng.randrange(8)))
    if selector in (32, 33):
        return set_field(header, profile.src_port_offset, 2, rng.getrandbits(16))
    if selector in (34, 35):
        return set_field(header, profile.dst_port_offset, 2, rng.getrandbits(16))
    return None


@cocotb.test(timeout_time=1500, timeout_unit="us")
async def keys(dut):
    """Every ACL byte source, route key layouts, comparator edges, profile switch in traffic."""
    env = TcamEnv(dut, seed=32)
    await env.reset()
    await env.wait_init()
    _, ranges = await env.setup_standard(numbers=[0])
    rng = env.rng
    builder = HeaderBuilder(rng)
    banks = list(range(env.config.num_banks))
    rows = env.config.bank_rows

    # ACL BYTE SOURCES
    acl_profiles = source_profiles()
    for number, profile in acl_profiles.items():
        await env.write_profile(number, profile)
    a6_bank, a4_bank = banks[-1], banks[-2]
    await env.command(bank_move(1, a6_bank, Table.A6, 0))
    await env.command(bank_move(2, a4_bank, Table.A4, 0))
    interesting_ports = [80, 443, 1023, 1024, 53, 0, 65535, 8050]
    row_a6 = row_a4 = 0
    for round_index in range(4):
        header = builder.random_header()
        header = set_field(header, 18, 2, rng.choice(interesting_ports))
        header = set_field(header, 20, 2, rng.choice(interesting_ports))
        header = set_field(header, 3, 2, rng.choice(interesting_ports))
        header = set_field(header, 30, 2, rng.choice(interesting_ports))
        requests = []
        for number, profile in acl_profiles.items():
            table = profile.acl_table
            key = table_key(table, 0, acl_key(header, number, profile, ranges))
            full = (1 << width_of(table)) - 1
            if table == Table.A6:
                await env.command(slot_write(3, table, a6_bank, row_a6, key, full, 0x600000 | 16 * round_index | number))
                row_a6 = (row_a6 + 4) % rows
            else:
                await env.command(slot_write(4, table, a4_bank, row_a4, key, full, 0x400000 | 16 * round_index | number))
                row_a4 = (row_a4 + 2) % rows
            requests.append((header, number))
            for k in range(width_of(table) // 8):
                mutated = mutate_source(rng, header, profile, k)
                if mutated is not None:
                    requests.append((mutated, number))
        for header_value, number in requests:
            env.lookup(header_value, number | rng.getrandbits(16) << 4)
    await env.quiet()

    # ROUTE KEY LAYOUTS
    for number, profile in route_profiles().items():
        await env.write_profile(number, profile)
    r4_bank, r6_bank = banks[0], banks[1]
    await env.command(bank_move(5, r4_bank, Table.R4, 0))
    await env.command(bank_move(6, r6_bank, Table.R6, 0))
    row_r4 = row_r6 = 0
    for length in (32, 31, 24, 8, 1, 0):
        value = prefix_value(Table.R4, rng.getrandbits(12), rng.getrandbits(32), length)
        await env.command(slot_write(7, Table.R4, r4_bank, row_r4, value, prefix_mask(Table.R4, length), 0x40000 | length))
        row_r4 += 1
    for length in (128, 127, 96, 64, 48, 1, 0):
        value = prefix_value(Table.R6, rng.getrandbits(12), rng.getrandbits(128), length)
        await env.command(slot_write(8, Table.R6, r6_bank, row_r6, value, prefix_mask(Table.R6, length), 0x60000 | length))
        row_r6 += 2
    for number, profile in route_profiles().items():
        table = profile.route_table
        for _ in range(24):
            header = builder.random_header()
            key = table_key(table, route_key(header, profile), 0)
            env.lookup(header, number | rng.getrandbits(16) << 4)
            # The same key with a matching entry written just before
            if rng.random() < 0.5:
                mask = prefix_mask(table, rng.choice([0, 8, 32 if table == Table.R4 else 128]))
                row = rows - ROWS_PER_ENTRY[table]
                bank = r4_bank if table == Table.R4 else r6_bank
                await env.command(slot_write(9, table, bank, row, key & mask, mask, 0x7F000 | number))
                env.lookup(header, number | rng.getrandbits(16) << 4)
    await env.quiet()

    # COMPARATOR EDGES
    edge_ranges = [PortRange(rng.getrandbits(16), rng.getrandbits(16)) for _ in range(32)]
    edge_ranges[0] = PortRange(0, 0)
    edge_ranges[1] = PortRange(65535, 65535)
    edge_ranges[2] = PortRange(0, 65535)
    edge_ranges[3] = PortRange(300, 299)
    edge_ranges[16] = PortRange(1000, 1000)
    edge_ranges[17] = PortRange(1, 65534)
    edge_ranges[18] = PortRange(65535, 0)
    for index, port_range in enumerate(edge_ranges):
        await env.write(Reg.RANGE + 4 * index, port_range.to_word())
    range_profile = Profile(acl_en=True, src_port_offset=12, dst_port_offset=14, default_action=0x0E0E0E,
                            acl_byte_sel=[32, 33, 34, 35] + [37] * 36)
    await env.write_profile(RANGE_PROFILE, range_profile)
    ports = set()
    for port_range in edge_ranges:
        for port in (port_range.lo - 1, port_range.lo, port_range.hi, port_range.hi + 1):
            if 0 <= port <= 0xFFFF:
                ports.add(port)
    ports = sorted(ports)
    patterns = []
    for port in ports:
        src = range_bits(port, edge_ranges[:16])
        dst = range_bits(port, edge_ranges[16:])
        for pattern in ((src << 16) | rng.choice([0, dst]), (rng.choice([0, src]) << 16) | dst):
            if pattern not in patterns:
                patterns.append(pattern)
    capacity = rows // 2
    a4_rows = iter(range(0, rows, 2))
    for row in range(0, row_a4, 2):
        await env.command(slot_write(10, Table.A4, a4_bank, row, 0, 0, 0, valid=False))
    for index, pattern in enumerate(patterns[:capacity]):
        row = next(a4_rows)
        await env.command(slot_write(11, Table.A4, a4_bank, row, pattern << 128, 0xFFFFFFFF << 128, 0x300000 | index))
    for port in ports:
        for other in (rng.choice(ports), rng.getrandbits(16)):
            header = set_field(set_field(builder.random_header(), 12, 2, port), 14, 2, other)
            env.lookup(header, RANGE_PROFILE)
            header = set_field(set_field(builder.random_header(), 12, 2, other), 14, 2, port)
            env.lookup(header, RANGE_PROFILE)
    await env.quiet()

    # PROFILE SWITCH IN TRAFFIC
    old = Profile(route_en=True, route_v6=False, vrf_offset=0, addr_offset=2, default_next_hop=0x0DEF0)
    new = Profile(route_en=True, route_v6=True, vrf_offset=0, addr_offset=10, default_next_hop=0x0DEF0)
    await env.write_profile(SWITCH_PROFILE, old)
    header = builder.random_header()
    old_key = table_key(Table.R4, route_key(header, old), 0)
    new_key = table_key(Table.R6, route_key(header, new), 0)
    await env.command(slot_write(12, Table.R4, r4_bank, 2, old_key, (1 << 80) - 1, 0x01111))
    await env.command(slot_write(13, Table.R6, r6_bank, 2, new_key, (1 << 160) - 1, 0x02222))
    env.start_traffic(lambda: (header, SWITCH_PROFILE | rng.getrandbits(16) << 4))
    word0 = [old.to_words()[0], new.to_words()[0]]
    for flip in range(16):
        await env.write(Reg.PROFILE + 64 * SWITCH_PROFILE, word0[(flip + 1) % 2])
        await env.write(Reg.PROFILE + 64 * SWITCH_PROFILE + 8, 0x0DEF0 + flip)
        await env.cycles(rng.randrange(0, 12))
        await env.write(Reg.RANGE + 4 * rng.randrange(32), rng.getrandbits(32))
    env.stop_traffic()
    await env.finish()
