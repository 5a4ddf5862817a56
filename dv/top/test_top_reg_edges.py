import cocotb
from cocotb.triggers import ClockCycles, Event, RisingEdge
from cocotbext.axi.axil_master import AxiLiteWriteRespCmd
from cocotbext.axi.constants import AxiProt

from tcam_env import TcamEnv
from solgen import prefix_mask, prefix_value, standard_profile
from solgen.headers import set_field
from solmodel import PortRange, Profile, Reg, Table, bank_move, hit_query, slot_write
from solmodel.spec import RELEASE

MISS_VRF = 0x7FF
STREAM_LEAD = 24

# Edge cases around a HIT clear: (name, anchor, offset, bit expected after it)
HIT_CASES = [
    ("9 before W", "w", -9, 0),
    ("8 before W", "w", -8, 0),
    ("7 before W", "w", -7, None),
    ("1 before W", "w", -1, None),
    ("at W", "w", 0, None),
    ("at B", "b", 0, None),
    ("1 after B", "b", 1, 1),
    ("2 after B", "b", 2, 1),
]

# Profile 4 moves both of its route fields, so a lookup that took one field
# of the new word and one of the old would find neither entry.
OLD_ROUTE = Profile(route_en=True, vrf_offset=0, addr_offset=2, default_next_hop=0xDEF04)
NEW_ROUTE = Profile(route_en=True, vrf_offset=8, addr_offset=12, default_next_hop=0xDEF04)
ROUTE_A = (3, 0x0B000001, 0xAAAA1)
ROUTE_B = (5, 0x0C000002, 0xBBBB2)

# Profile 5 keys its A4 rule on source comparator 3 alone
RANGE_INDEX = 3
SRC_PORT_OFFSET = 20
RANGE_SELECTOR = 33
ZERO_SELECTOR = 37
OLD_RANGE = PortRange(100, 200)
NEW_RANGE = PortRange(300, 400)
RANGE_PORTS = (150, 350)


def route_entry(vrf, address):
    return prefix_value(Table.R4, vrf, address, 32), prefix_mask(Table.R4, 32)


def exact_header(vrf, address):
    return set_field(set_field(0, 0, 2, vrf), 2, 4, address)


def miss_header():
    return exact_header(MISS_VRF, 0)


def acl_profile():
    selectors = [RANGE_SELECTOR] + [ZERO_SELECTOR] * 39
    return Profile(acl_en=True, src_port_offset=SRC_PORT_OFFSET, default_action=0xDA005, acl_byte_sel=selectors)


async def raw_write(env, addr, data, strb=0xF):
    """One write transfer with any address and strobe, which the lite master would align or split."""
    master = env.axil.write_if
    event = Event()
    master.in_flight_operations += 1
    master._idle.clear()
    await master.int_write_resp_command_queue.put(AxiLiteWriteRespCmd(addr, 4, 1, AxiProt.NONSECURE, event))
    aw = master.aw_channel._transaction_obj()
    aw.awaddr = addr
    aw.awprot = AxiProt.NONSECURE
    w = master.w_channel._transaction_obj()
    w.wdata = data
    w.wstrb = strb
    await master.aw_channel.send(aw)
    await master.w_channel.send(w)
    await event.wait()
    await RisingEdge(env.dut.clk)


async def raw_check_read(env, addr):
    """One read transfer at any address, compared on the whole data bus with the model."""
    await env.quiet()
    await env.axil.read(addr, 4 - addr % 4)
    await RisingEdge(env.dut.clk)
    read = env.reads[-1]
    expect = env.model.read_register(addr, seq=env.seq_of(env.req_count), cycles=(read.ar_cycle, read.r_cycle))
    if read.addr != addr or not expect.accepts(read.data, read.resp):
        env.error(
            f"read of 0x{addr:04x} gave 0x{read.data:08x} response {read.resp}, "
            f"expected {expect.describe()} response {expect.resp}"
        )


async def stream_with_write(env, requests, addr, data):
    """Send requests back to back and start a register write STREAM_LEAD cycles after the first is taken."""
    base = env.req_count
    for request in requests:
        env.lookup(*request)
    await env.wait_until(lambda: env.req_count > base, 64, "first request of the stream")
    await ClockCycles(env.dut.clk, STREAM_LEAD)
    writes = len(env.writes)
    await env.write(addr, data)
    await env.quiet()
    if len(env.writes) != writes + 1:
        env.error(f"expected one register write in the stream, saw {len(env.writes) - writes}")
    write = env.writes[-1]
    cycles = [record.cycle for record in env.lookups[base:]]
    if cycles != list(range(cycles[0], cycles[0] + len(requests))):
        env.error("the request stream was not taken back to back")
    return base, write


def check_edges_covered(env, base, write, before, after):
    """Every cycle from before cycles ahead of W to after cycles past B carries a lookup."""
    cycles = {record.cycle for record in env.lookups[base:]}
    missing = [c for c in range(write.w_cycle - before, write.b_cycle + after + 1) if c not in cycles]
    if missing:
        env.error(f"no lookup in cycles {missing} around the write of 0x{write.addr:04x}")


def log_switch(env, base, write, what):
    """Log where the lookups changed from the old register value to the new one."""
    taken = [(r.cycle, r.answer.config_version) for r in env.lookups[base:] if r.answer is not None]
    newest = max(version for _, version in taken)
    first_new = min(cycle for cycle, version in taken if version == newest)
    env.log.info(
        "%s: W in cycle %d, B in cycle %d, first lookup on the new value accepted at W%+d",
        what, write.w_cycle, write.b_cycle, first_new - write.w_cycle,
    )


# TESTS


@cocotb.test(timeout_time=400, timeout_unit="us")
async def hit_clear_edges(dut):
    """One aimed hit per entry at each edge cycle around a HIT register clear."""
    env = TcamEnv(dut, seed=61)
    await env.reset()
    await env.wait_init()
    route = standard_profile(2)
    await env.write_profile(2, route)
    await env.command(bank_move(1, 0, Table.R4))
    entries = []
    for row, _ in enumerate(HIT_CASES):
        vrf, address = 1, 0x0A000001 + row
        value, mask = route_entry(vrf, address)
        await env.command(slot_write(2 + row, Table.R4, 0, row, value, mask, 0x100 + row))
        entries.append(exact_header(vrf, address))

    # Calibrate the W and B cycles against the stream with a clear of no bits
    length = STREAM_LEAD + 32
    fillers = [(miss_header(), 2)] * length
    base, write = await stream_with_write(env, fillers, Reg.HIT, 0)
    w_index = write.w_cycle - env.lookups[base].cycle
    b_index = write.b_cycle - env.lookups[base].cycle

    # One aimed lookup per case
    requests = list(fillers)
    positions = []
    for row, (_, anchor, offset, _) in enumerate(HIT_CASES):
        position = (w_index if anchor == "w" else b_index) + offset
        requests[position] = (entries[row], 2)
        positions.append(position)
    clear_bits = (1 << len(HIT_CASES)) - 1
    base, write = await stream_with_write(env, requests, Reg.HIT, clear_bits)
    env.log.info("HIT clear: W in cycle %d, B in cycle %d", write.w_cycle, write.b_cycle)

    # The stimulus must sit exactly on its edges
    for row, (name, anchor, offset, _) in enumerate(HIT_CASES):
        record = env.lookups[base + positions[row]]
        edge = write.w_cycle if anchor == "w" else write.b_cycle
        if record.cycle - edge != offset or record.header != entries[row]:
            env.error(f"aimed hit '{name}' was accepted {record.cycle - edge} cycles from its edge, not {offset}")

    # Read back, then HIT_QUERY of each entry
    seen = await env.check_read(Reg.HIT)
    for row, (name, _, _, expected) in enumerate(HIT_CASES):
        bit = seen >> row & 1
        env.log.info("HIT clear case '%s': bit %d", name, bit)
        if expected is not None and bit != expected:
            env.error(f"HIT clear case '{name}' (row {row}): bit {bit}, the Hit bits rule gives {expected}")
    for row, _ in enumerate(HIT_CASES):
        await env.command(hit_query(0x40 + row, Table.R4, 0, row))
    for row, _ in enumerate(HIT_CASES):
        await env.command(hit_query(0x50 + row, Table.R4, 0, row, clear=True))
    await env.check_read(Reg.HIT)
    await env.finish()


@cocotb.test(timeout_time=400, timeout_unit="us")
async def profile_write_edges(dut):
    """A lookup in every cycle around a profile word 0 write that moves two route fields."""
    env = TcamEnv(dut, seed=62)
    await env.reset()
    await env.wait_init()
    await env.write_profile(4, OLD_ROUTE)
    await env.command(bank_move(1, 0, Table.R4))
    for row, (vrf, address, next_hop) in enumerate((ROUTE_A, ROUTE_B)):
        value, mask = route_entry(vrf, address)
        await env.command(slot_write(2 + row, Table.R4, 0, row, value, mask, next_hop))
    header = exact_header(ROUTE_A[0], ROUTE_A[1])
    header = set_field(set_field(header, 8, 2, ROUTE_B[0]), 12, 4, ROUTE_B[1])

    requests = [(header, 4)] * (STREAM_LEAD + 32)
    word_address = Reg.PROFILE + 64 * 4
    for what, profile in (("route profile new", NEW_ROUTE), ("route profile back", OLD_ROUTE)):
        base, write = await stream_with_write(env, requests, word_address, profile.to_words()[0])
        check_edges_covered(env, base, write, 4, 4)
        log_switch(env, base, write, what)
    await env.check_read(word_address)
    await env.finish()


@cocotb.test(timeout_time=400, timeout_unit="us")
async def range_write_edges(dut):
    """A lookup in every cycle around a RANGE write, on an A4 rule keyed on that comparator."""
    env = TcamEnv(dut, seed=63)
    await env.reset()
    await env.wait_init()
    await env.write_profile(5, acl_profile())
    await env.write(Reg.RANGE + 4 * RANGE_INDEX, OLD_RANGE.to_word())
    await env.command(bank_move(1, 1, Table.A4))
    bit = 1 << (152 + RANGE_INDEX)
    await env.command(slot_write(2, Table.A4, 1, 0, bit, bit, 0xAC7003))
    headers = [set_field(0, SRC_PORT_OFFSET, 2, port) for port in RANGE_PORTS]

    requests = [(headers[index % 2], 5) for index in range(STREAM_LEAD + 32)]
    address = Reg.RANGE + 4 * RANGE_INDEX
    for what, port_range in (("range new", NEW_RANGE), ("range back", OLD_RANGE)):
        base, write = await stream_with_write(env, requests, address, port_range.to_word())
        check_edges_covered(env, base, write, 4, 4)
        log_switch(env, base, write, what)
    await env.check_read(address)
    await env.finish()


def array_edges(env):
    """First, last and one-past addresses of every register array, with the build's own last word."""
    config = env.config
    arrays = [
        (Reg.RANGE, 32, 32),
        (Reg.PROFILE, 256, 256),
        (Reg.BANK_MAP, RELEASE.bank_map_words, config.bank_map_words),
        (Reg.VALID_COUNT, RELEASE.num_banks, config.num_banks),
        (Reg.HIT, RELEASE.hit_words, config.hit_words),
    ]
    addresses = []
    for base, release_words, build_words in arrays:
        words = sorted({0, build_words - 1, build_words, release_words - 1, release_words})
        addresses += [base + 4 * word for word in words]
    return addresses


@cocotb.test(timeout_time=600, timeout_unit="us")
async def register_map_edges(dut):
    """Array ends, reserved words, gaps, unaligned addresses, partial strobes and arrays past the build."""
    env = TcamEnv(dut, seed=64)
    await env.reset()
    await env.wait_init()
    rng = env.rng
    config = env.config

    # Hits in the build's first and last HIT words
    route = standard_profile(2)
    await env.write_profile(2, route)
    last_bank = config.num_banks - 1
    await env.command(bank_move(1, 0, Table.R4))
    await env.command(bank_move(2, last_bank, Table.R4, 1))
    hit_rows = [(0, 0), (0, 5), (last_bank, config.bank_rows - 1)]
    for number, (bank, row) in enumerate(hit_rows):
        value, mask = route_entry(1, 0x0A000100 + number)
        await env.command(slot_write(3 + number, Table.R4, bank, row, value, mask, 0x200 + number))

    async def set_hits():
        for number, _ in enumerate(hit_rows):
            env.lookup(exact_header(1, 0x0A000100 + number), 2)
        await env.check_read(Reg.HIT)
        await env.check_read(Reg.HIT + 4 * (config.hit_words - 1))

    await set_hits()

    # ARRAY ENDS
    for addr in array_edges(env):
        await env.check_read(addr)
        await env.write(addr, 0xFFFFFFFF)
        await env.check_read(addr)
        await env.write(addr, rng.getrandbits(32))
        await env.check_read(addr)
    await set_hits()

    # Array words past the build must not alias onto its own words
    own = config.hit_words
    past = {own, 2 * own - 1, RELEASE.hit_words - own, RELEASE.hit_words - 1}
    for word in sorted(w for w in past if own <= w < RELEASE.hit_words):
        await env.check_read(Reg.HIT + 4 * word)
        await env.write(Reg.HIT + 4 * word, 0xFFFFFFFF)
        await env.check_read(Reg.HIT)
        await env.check_read(Reg.HIT + 4 * (word % own))

    # PROFILE WORDS 14 AND 15
    for profile in (0, 7, 15):
        for word in (13, 14, 15):
            addr = Reg.PROFILE + 64 * profile + 4 * word
            await env.write(addr, 0xFFFFFFFF)
            await env.check_read(addr)
            await env.check_read(addr - 4)

    # GAPS AND ADDRESSES OUTSIDE THE MAP
    gaps = [0x0028, 0x002C, 0x010C, 0x013C, 0x015C, 0x01FC, 0x0280, 0x03FC, 0x0800, 0x0FFC, 0x1200,
            0x2000, 0x8000, 0xFFFC]
    for addr in gaps:
        await env.write(addr, 0xFFFFFFFF)
        await env.check_read(addr)
    await env.check_read(Reg.RANGE)
    await env.check_read(Reg.PROFILE)

    # UNALIGNED ADDRESSES
    await env.write(Reg.LOOKUP_CNT + 16 * Table.R4, 0)
    for number, _ in enumerate(hit_rows):
        env.lookup(exact_header(1, 0x0A000100 + number), 2)
    await env.quiet()
    targets = [Reg.RANGE, Reg.RANGE + 4 * 31, Reg.PROFILE, Reg.IRQ_ENABLE, Reg.IRQ_TEST, Reg.IRQ_STATUS,
               Reg.HIT, Reg.LOOKUP_CNT, Reg.SCRUB_CTRL, Reg.ID]
    await env.write(Reg.IRQ_TEST, 0x3)
    for target in targets:
        for offset in (1, 2, 3):
            await raw_write(env, target + offset, 0xFFFFFFFF)
            await raw_check_read(env, target + offset)
        await raw_write(env, target + 2, 0xFFFFFFFF, strb=0xC)
        await env.check_read(target if target != Reg.IRQ_TEST else Reg.IRQ_STATUS)

    # PARTIAL STROBES
    for target in targets:
        for strobe in (0x1, 0x2, 0x4, 0x8, 0x5, 0xA, 0x7, 0xE, 0x0):
            await raw_write(env, target, 0xFFFFFFFF, strb=strobe)
        await env.check_read(target if target != Reg.IRQ_TEST else Reg.IRQ_STATUS)
    for addr in (Reg.PROFILE + 4 * 14, Reg.HIT + 4 * (config.hit_words - 1), 0x0028, 0x8000):
        await raw_write(env, addr, 0xFFFFFFFF, strb=0x3)
        await env.check_read(addr)

    # WRITE-ONLY AND READ-ONLY REGISTERS
    await env.check_read(Reg.IRQ_TEST)
    for addr in (Reg.ID, Reg.CONFIG, Reg.STATUS, Reg.TABLE_MODES, Reg.BANK_MAP, Reg.VALID_COUNT,
                 Reg.AD_ERR_SLOT, Reg.SHADOW_ERR_SLOT, Reg.PARITY_ERR_SLOT, Reg.VERSION):
        await env.write(addr, 0xFFFFFFFF)
        await env.check_read(addr)
    await env.finish()
