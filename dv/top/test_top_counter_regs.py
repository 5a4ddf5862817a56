from dataclasses import dataclass

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

from tcam_env import TcamEnv
from solgen import prefix_mask, prefix_value
from solgen.headers import set_field
from solmodel import Cause, Profile, Reg, Table, bank_move, slot_write
from solmodel.keys import header_field
from solmodel.spec import ones, seq_diff
from test_top_reg_edges import raw_write
import tcam_coverage as coverage

CNT_SEL = Reg.CNT_SEL
CNT_CMD = Reg.CNT_CMD
CNT_STATUS = Reg.CNT_STATUS
CNT_BOUNDARY = Reg.CNT_BOUNDARY
CNT_ERR_CNT = Reg.CNT_ERR_CNT
CNT_ERR_SLOT = Reg.CNT_ERR_SLOT
COUNTER_REGISTERS = [Reg.CNT_SEL, Reg.CNT_CMD, Reg.CNT_STATUS, Reg.CNT_BOUNDARY, Reg.CNT_PKT_LO, Reg.CNT_PKT_HI,
                     Reg.CNT_BYTE_LO, Reg.CNT_BYTE_HI, Reg.CNT_ERR_CNT, Reg.CNT_ERR_SLOT]
READ_ONLY = [Reg.CNT_STATUS, Reg.CNT_BOUNDARY, Reg.CNT_PKT_LO, Reg.CNT_PKT_HI, Reg.CNT_BYTE_LO, Reg.CNT_BYTE_HI,
             Reg.CNT_ERR_SLOT]

SEL_MASK = 0x00010FFF
READ = 0x1
READ_CLEAR = 0x2
CLEAR_KIND = 0x4
BUSY = 0x1
DONE = 0x2
ERROR = 0x4
DONE_BOUND = 40
WALK_MARGIN = 64  # pipeline cycles on top of one counter per free cycle

ROUTE = 0
ACL = 1
KIND_NAMES = ("route", "ACL")
PACKET_BITS = 40
BYTE_BITS = 56
LENGTH_SHIFT = 20
LENGTH_BITS = 14
MAX_LENGTH = 16383

VERSION_1_1 = 0x00000101
CAUSE_COUNTER = Cause.COUNTER_UNCORRECTABLE
IRQ_CAUSES = 0x7F
INJECT_COUNTER_FLIPS = 5
INJECT_COPY1 = 1 << 7
INJECT_COPY2 = 1 << 8
INJECT_FLIPS_MASK = 0x60
INJECT_KEPT_MASK = 0x19F  # every field but the counter flips

# BENCH ENTRIES
# Entry i is an R4 /32 in bank 0 row i and an exact A4 rule in bank 1 row 2i,
# both hit by header(i) under COUNT_PROFILE.
COUNT_PROFILE = 1
ROUTE_BANK = 0
ACL_BANK = 1
VRF = 0x021
BASE_ADDRESS = 0x0A140000
MISS_VRF = 0x7FF
ACL_KEY_BYTES = 20
ZERO_SELECTOR = 37
ROUTE_IDS = [0x010, 0x011, 0x012, 0x013, 0x014, 0x015, 0xABC, 0x7FF]
ACL_IDS = [0x010, 0x111, 0x222, 0x333, 0x444, 0x555, 0xDEF, 0xFFF]


def counting_profile():
    selectors = list(range(ACL_KEY_BYTES)) + [ZERO_SELECTOR] * (40 - ACL_KEY_BYTES)
    return Profile(route_en=True, acl_en=True, vrf_offset=0, addr_offset=2, default_next_hop=0xD0C01,
                   default_action=0xDAC001, acl_byte_sel=selectors)


@dataclass
class CounterRead:
    command: int
    status: int
    boundary: int
    packets: int
    bytes: int
    w_cycle: int


class CounterBench:
    """Entries with known counter ids, lookups aimed at them, and the counts they must leave."""

    def __init__(self, env):
        self.env = env
        self.counters = env.config.total_rows
        self.walk_cycles = self.counters + WALK_MARGIN
        self.entry_of = {self.header(entry): entry for entry in range(len(ROUTE_IDS))}
        self.counter_start = {}
        self.kind_start = [0, 0]
        self.tag = 0

    @staticmethod
    def header(entry):
        return set_field(set_field(0, 0, 2, VRF), 2, 4, BASE_ADDRESS + entry)

    @staticmethod
    def miss_header():
        return set_field(0, 0, 2, MISS_VRF)

    def tuser(self, length, profile=COUNT_PROFILE):
        self.tag = (self.tag + 1) & 0xFFFF
        return profile | self.tag << 4 | (length & ones(LENGTH_BITS)) << LENGTH_SHIFT

    def ids(self, entry):
        return ROUTE_IDS[entry], ACL_IDS[entry]

    def index(self, counter_id):
        return counter_id % self.counters

    async def setup(self):
        env = self.env
        await env.write_profile(COUNT_PROFILE, counting_profile())
        await env.command(bank_move(1, ROUTE_BANK, Table.R4))
        await env.command(bank_move(2, ACL_BANK, Table.A4))
        for entry, (route_id, acl_id) in enumerate(zip(ROUTE_IDS, ACL_IDS)):
            header = self.header(entry)
            value = prefix_value(Table.R4, VRF, BASE_ADDRESS + entry, 32)
            await env.command(slot_write(0x10 + entry, Table.R4, ROUTE_BANK, entry, value, prefix_mask(Table.R4, 32),
                                         0x0C000 + entry, counter_id=route_id))
            rule = header_field(header, 0, ACL_KEY_BYTES)
            await env.command(slot_write(0x20 + entry, Table.A4, ACL_BANK, 2 * entry, rule, ones(8 * ACL_KEY_BYTES),
                                         0xAC0000 + entry, counter_id=acl_id))

    def lookup(self, entry, length):
        header = self.miss_header() if entry is None else self.header(entry)
        self.env.lookup(header, self.tuser(length))

    @staticmethod
    def length(rng):
        """A packet length, the shortest and the longest one time in four."""
        if rng.random() < 0.25:
            return rng.choice((0, MAX_LENGTH))
        return rng.randint(0, MAX_LENGTH)

    def burst(self, entries, rng):
        for entry in entries:
            self.lookup(entry, self.length(rng))

    # EXPECTED COUNTS

    def start_of(self, kind, counter_id):
        return max(self.kind_start[kind], self.counter_start.get((kind, self.index(counter_id)), 0))

    def restart(self, kind, counter_id, lookup_index):
        """The counter counts again from this lookup (a clear, or an error restart the model is told of)."""
        self.counter_start[(kind, self.index(counter_id))] = lookup_index

    def counted(self, record, kind):
        """Counter index a lookup counted into, None when it counted nothing of this kind."""
        if record.tuser & 0xF != COUNT_PROFILE:
            return None
        entry = self.entry_of.get(record.header)
        if entry is None:
            return None
        return self.index(self.ids(entry)[kind])

    def expected(self, kind, counter_id, boundary):
        env = self.env
        index = self.index(counter_id)
        stop = env.index_of(boundary)
        packets = total = 0
        for record in env.lookups[self.start_of(kind, counter_id):stop]:
            if self.counted(record, kind) == index:
                packets += 1
                total += record.tuser >> LENGTH_SHIFT
        return packets & ones(PACKET_BITS), total & ones(BYTE_BITS)

    def lookups_of(self, kind, counter_id, first=0):
        """Indices of the lookups from first on that counted into the counter."""
        index = self.index(counter_id)
        return [record.index for record in self.env.lookups[first:] if self.counted(record, kind) == index]

    # HOST ACCESS

    async def expect(self, addr, value, what=""):
        env = self.env
        seen, resp = await env.read(addr)
        if resp != 0 or seen != value:
            env.error(f"{what or f'read of 0x{addr:04x}'}: 0x{seen:08x} response {resp}, expected 0x{value:08x} OKAY")
        return seen

    async def expect_write(self, addr, data, resp, strb=0xF):
        env = self.env
        writes = len(env.writes)
        if strb == 0xF and not addr % 4:
            await env.write(addr, data)
        else:
            await raw_write(env, addr, data, strb)
        write = env.writes[writes]
        await env.wait_until(lambda: write.resp is not None, 64, f"write response of 0x{addr:04x}")
        if write.resp != resp:
            env.error(f"write 0x{data:08x} to 0x{addr:04x} strobe 0x{strb:x}: response {write.resp}, expected {resp}")
        return write

    async def select(self, kind, counter_id):
        await self.env.write(CNT_SEL, kind << 16 | counter_id)

    async def issue(self, bits):
        """Write CNT_CMD with any bits; returns the command the env follows, None when it is ignored."""
        env = self.env
        before = {id(op) for op in env.counter_ops}
        await env.write(CNT_CMD, bits)
        opened = [op for op in env.counter_ops if id(op) not in before]
        return opened[0] if opened else None

    async def collect(self, op, bits):
        """Wait for the command and take its response as the env checked it against the model."""
        await self.env.collect_counter(op)
        seen = op.seen
        status = DONE | (ERROR if seen.error else 0)
        return CounterRead(bits, status, seen.boundary, seen.packets, seen.bytes, op.w_cycle)

    async def command(self, kind, counter_id, bits, select=True):
        if select:
            await self.select(kind, counter_id)
        op = await self.issue(bits)
        if op is None:
            self.env.error(f"CNT_CMD 0x{bits:x} of {KIND_NAMES[kind]} counter 0x{counter_id:03x} started nothing")
            self.env.raise_errors()
        return await self.collect(op, bits)

    # MODEL UPDATES
    # The model does not time the use of ERR_INJECT[8:5], so the tests tell it
    # what a planted fault did once the registers have shown it.

    def model_restart(self, kind, counter_id, lookup_index):
        """Rebuild the model's word of a restarted counter from the lookups it counted since."""
        env = self.env
        stats = env.model.stats
        index = self.index(counter_id)
        stats.apply(kind, counter_id, READ_CLEAR, env.scored)
        for record in env.lookups[lookup_index:env.scored]:
            if self.counted(record, kind) == index:
                stats.add(kind, counter_id, record.index, record.tuser >> LENGTH_SHIFT & ones(LENGTH_BITS))

    def model_error(self, kind, counter_id):
        model = self.env.model
        model.cnt_err_cnt = (model.cnt_err_cnt + 1) & ones(32)
        model.cnt_err_slot = 1 << 31 | kind << 16 | self.index(counter_id)
        model.irq_status |= 1 << CAUSE_COUNTER

    def check(self, read, kind, counter_id, error=False, what=""):
        """Compare a finished command with the lookups below its boundary, and apply its clear."""
        env = self.env
        label = what or f"{KIND_NAMES[kind]} counter 0x{counter_id:03x}"
        if read.status != DONE | (ERROR if error else 0):
            env.error(f"{label}: CNT_STATUS 0x{read.status:x}, expected 0x{DONE | (ERROR if error else 0):x}")
        if seq_diff(env.seq_of(env.req_count), read.boundary) < 0:
            env.error(f"{label}: boundary {read.boundary} beyond the {env.req_count} lookups accepted")
        clear_kind = read.command & CLEAR_KIND
        if error or clear_kind:
            packets, total = 0, 0
        else:
            packets, total = self.expected(kind, counter_id, read.boundary)
        if (read.packets, read.bytes) != (packets, total):
            env.error(f"{label}: read {read.packets} packets and {read.bytes} bytes below boundary "
                      f"{read.boundary}, expected {packets} and {total}")
        stop = env.index_of(read.boundary)
        if clear_kind:
            self.kind_start[kind] = stop
        elif read.command & READ_CLEAR and not error:
            self.restart(kind, counter_id, stop)

    async def read_counter(self, kind, counter_id, bits=READ, error=False):
        read = await self.command(kind, counter_id, bits)
        self.check(read, kind, counter_id, error)
        return read

    async def read_all(self, kinds=(ROUTE, ACL)):
        for kind in kinds:
            for route_id, acl_id in zip(ROUTE_IDS, ACL_IDS):
                await self.read_counter(kind, (route_id, acl_id)[kind])

    async def irq_level(self):
        await ClockCycles(self.env.dut.clk, 2)
        await RisingEdge(self.env.dut.clk)
        return self.env.level(self.env.dut.irq)


async def started(dut, seed):
    env = TcamEnv(dut, seed=seed)
    await env.reset()
    await env.wait_init()
    bench = CounterBench(env)
    await bench.setup()
    return env, bench


# TESTS


@cocotb.test(timeout_time=300, timeout_unit="us")
async def counter_reset_values(dut):
    """Reset values from E3, a counter read before the initialization ends, VERSION."""
    env = TcamEnv(dut, seed=91)
    await env.reset()
    await env.wait_until(lambda: env.post_reset >= 3, 8, "E3")
    bench = CounterBench(env)

    for addr in COUNTER_REGISTERS:
        await bench.expect(addr, 0, f"reset value of 0x{addr:04x}")
    await bench.expect(Reg.ERR_INJECT, 0, "reset value of ERR_INJECT")
    await bench.expect(Reg.VERSION, VERSION_1_1, "VERSION")
    await bench.expect(Reg.IRQ_STATUS, 0, "reset value of IRQ_STATUS")

    # Counters read zero from the first cycles after reset
    for kind, counter_id in ((ROUTE, 0x005), (ACL, 0xFFF), (ROUTE, 0x000)):
        read = await bench.command(kind, counter_id, READ)
        bench.check(read, kind, counter_id, what=f"{KIND_NAMES[kind]} counter 0x{counter_id:03x} after reset")
        if read.boundary != 0:
            env.error(f"boundary {read.boundary} of a read before any lookup")
    await env.wait_init()

    for addr in (Reg.CNT_PKT_LO, Reg.CNT_PKT_HI, Reg.CNT_BYTE_LO, Reg.CNT_BYTE_HI, CNT_ERR_CNT, CNT_ERR_SLOT, CNT_CMD):
        await bench.expect(addr, 0)
    await bench.expect(CNT_STATUS, DONE, "CNT_STATUS after a read")
    await bench.expect(CNT_SEL, 0, "CNT_SEL of the last read")
    await bench.expect(Reg.VERSION, VERSION_1_1, "VERSION")
    await bench.expect_write(Reg.VERSION, 0xFFFFFFFF, 0)
    await bench.expect(Reg.VERSION, VERSION_1_1, "VERSION after a write")
    await env.finish()


@cocotb.test(timeout_time=400, timeout_unit="us")
async def counter_select_and_map(dut):
    """CNT_SEL read-back, write-only CNT_CMD, read-only writes, partial strobes, unaligned and gap addresses."""
    env, bench = await started(dut, 92)
    rng = env.rng
    bench.burst([0, 1, 1, 2, 2, 2, None], rng)
    await env.quiet()
    read = await bench.read_counter(ROUTE, ROUTE_IDS[2])

    # CNT_SEL
    for value in [0xFFFFFFFF, 0x00010ABC, 0xFFFEF000, 0x00000FFF, 0x00010000] + [rng.getrandbits(32) for _ in range(6)]:
        await bench.expect_write(CNT_SEL, value, 0)
        await bench.expect(CNT_SEL, value & SEL_MASK, f"CNT_SEL after writing 0x{value:08x}")

    # CNT_CMD reads 0, and writes with no command bit change nothing
    await bench.select(ROUTE, ROUTE_IDS[1])
    for value in (0, 0x8, 0xFFFFFFF8, 0x80000000):
        await bench.expect_write(CNT_CMD, value, 0)
        await ClockCycles(dut.clk, DONE_BOUND)
        await bench.expect(CNT_CMD, 0, "CNT_CMD")
        await bench.expect(CNT_STATUS, DONE, f"CNT_STATUS after CNT_CMD 0x{value:08x}")
        await bench.expect(CNT_BOUNDARY, read.boundary, f"CNT_BOUNDARY after CNT_CMD 0x{value:08x}")
        await bench.expect(Reg.CNT_PKT_LO, read.packets, f"CNT_PKT_LO after CNT_CMD 0x{value:08x}")
    coverage.counter_command("ignored_none")

    # Read-only registers
    for addr in READ_ONLY:
        before, _ = await env.read(addr)
        await bench.expect_write(addr, 0xFFFFFFFF, 0)
        await bench.expect(addr, before, f"0x{addr:04x} after a write")

    # Partial strobes change nothing, CNT_CMD starts nothing
    await bench.select(ACL, ACL_IDS[3])
    for addr, data in ((CNT_SEL, 0x00010123), (CNT_CMD, 0xFFFFFFFF), (CNT_CMD, READ), (Reg.ERR_INJECT, 0x1FF),
                       (CNT_ERR_CNT, 0), (CNT_STATUS, 0), (Reg.VERSION, 0)):
        for strobe in (0x1, 0x2, 0x4, 0x8, 0x3, 0xC, 0x7, 0xE, 0x5, 0x0):
            await bench.expect_write(addr, data, 2, strb=strobe)
    await ClockCycles(dut.clk, DONE_BOUND)
    await bench.expect(CNT_SEL, ACL << 16 | ACL_IDS[3], "CNT_SEL after partial writes")
    await bench.expect(CNT_STATUS, DONE, "CNT_STATUS after partial CNT_CMD writes")
    await bench.expect(CNT_BOUNDARY, read.boundary, "CNT_BOUNDARY after partial CNT_CMD writes")
    coverage.counter_command("refused_strobe")
    await bench.expect(Reg.ERR_INJECT, 0, "ERR_INJECT after partial writes")
    await bench.read_all()

    # Unaligned addresses and the gap behind the counter registers
    # Select again before each write because read_all leaves the last ACL counter selected
    for addr in (CNT_SEL + 1, CNT_SEL + 2, CNT_SEL + 3, CNT_CMD + 3, CNT_ERR_CNT + 2, CNT_ERR_SLOT + 1):
        await bench.select(ACL, ACL_IDS[3])
        await bench.expect_write(addr, 0xFFFFFFFF, 2)
        await bench.expect(CNT_SEL, ACL << 16 | ACL_IDS[3], f"CNT_SEL after a write to 0x{addr:04x}")
        await bench.expect(CNT_STATUS, DONE, f"CNT_STATUS after a write to 0x{addr:04x}")
    for addr in (0x0188, 0x018C, 0x01C0, 0x01FC):
        await bench.expect_write(addr, 0xFFFFFFFF, 2)
        seen, resp = await env.read(addr)
        if (seen, resp) != (0, 2):
            env.error(f"read of 0x{addr:04x} outside the map: 0x{seen:08x} response {resp}, expected 0 SLVERR")
    await bench.expect(CNT_SEL, ACL << 16 | ACL_IDS[3], "CNT_SEL after unaligned writes")
    await env.finish()


@cocotb.test(timeout_time=600, timeout_unit="us")
async def counter_command_bits(dut):
    """Read, read with clear, clear of a kind, the highest set bit acting, ids past the build's counters."""
    env, bench = await started(dut, 93)
    rng = env.rng
    bench.burst([rng.randrange(len(ROUTE_IDS)) for _ in range(60)] + [None] * 4, rng)
    await env.quiet()
    await bench.read_all()
    coverage.counter_command("read")

    # Read with clear, and the lookups after it
    for bits in (READ_CLEAR, READ_CLEAR | READ):
        for kind in (ROUTE, ACL):
            await bench.read_counter(kind, bench.ids(0)[kind], bits)
            await bench.read_counter(kind, bench.ids(0)[kind])
        bench.burst([0, 0, 3], rng)
        await env.quiet()
        await bench.read_counter(ROUTE, ROUTE_IDS[0])
    coverage.counter_command("read_clear")

    # Ids that differ above the build's counter index share a counter
    for kind, counter_id in ((ROUTE, ROUTE_IDS[3]), (ACL, ACL_IDS[5]), (ROUTE, ROUTE_IDS[6])):
        for alias in {(counter_id + bench.counters) & 0xFFF, (counter_id - bench.counters) & 0xFFF}:
            if alias != counter_id:
                await bench.read_counter(kind, alias)

    # Clear of a kind, with every combination whose highest bit is [2]
    for kind, bits in ((ROUTE, CLEAR_KIND), (ACL, CLEAR_KIND | READ), (ROUTE, CLEAR_KIND | READ_CLEAR),
                       (ACL, 0xFFFFFFFF)):
        bench.burst([rng.randrange(len(ROUTE_IDS)) for _ in range(20)], rng)
        await env.quiet()
        await bench.read_all((1 - kind,))
        await bench.read_counter(kind, bench.ids(rng.randrange(len(ROUTE_IDS)))[kind], bits)
        await bench.read_all()
    coverage.counter_command("clear_kind")
    await env.finish()


@cocotb.test(timeout_time=400, timeout_unit="us")
async def counter_command_while_busy(dut):
    """A CNT_CMD write while CNT_STATUS.busy is set is ignored."""
    env, bench = await started(dut, 94)
    rng = env.rng
    bench.burst([rng.randrange(len(ROUTE_IDS)) for _ in range(30)], rng)
    await env.quiet()

    # Busy window of a lone read, polled back to back
    await bench.select(ROUTE, ROUTE_IDS[4])
    op = await bench.issue(READ)
    busy_until = None
    while True:
        status, _ = await env.read(CNT_STATUS)
        if not status & BUSY:
            break
        busy_until = env.reads[-1].ar_cycle - op.w_cycle
        if busy_until > DONE_BOUND:
            break
    read = await bench.collect(op, READ)
    bench.check(read, ROUTE, ROUTE_IDS[4])
    env.log.info("a lone read was still busy in a status read %s cycles after its W transfer", busy_until)

    # A second command written right behind the first
    for first, second in ((READ, CLEAR_KIND), (READ, READ_CLEAR), (READ_CLEAR, CLEAR_KIND)):
        await bench.select(ROUTE, ROUTE_IDS[4])
        writes = len(env.writes)
        before = {id(op) for op in env.counter_ops}
        tasks = [cocotb.start_soon(env.write(CNT_CMD, bits)) for bits in (first, second)]
        for task in tasks:
            await task
        gap = env.writes[writes + 1].w_cycle - env.writes[writes].w_cycle
        if busy_until is None or busy_until < gap:
            env.error(f"the second CNT_CMD write came {gap} cycles after the first, outside the busy window "
                      f"seen ({busy_until} cycles), so the case was not reached")
        opened = [op for op in env.counter_ops if id(op) not in before]
        read = await bench.collect(opened[0], first)
        bench.check(read, ROUTE, ROUTE_IDS[4], what=f"CNT_CMD 0x{first:x} followed by 0x{second:x}")
        await bench.read_all()
        coverage.counter_command("ignored_busy")
    await env.finish()


@cocotb.test(timeout_time=600, timeout_unit="us")
async def counter_error_registers(dut):
    """ERR_INJECT[8:5] read-back and self-clearing, CNT_ERR_CNT, CNT_ERR_SLOT and cause 6."""
    env, bench = await started(dut, 95)
    rng = env.rng
    bench.burst([6, 7] * 3 + [rng.randrange(len(ROUTE_IDS)) for _ in range(18)], rng)
    await env.quiet()

    # Read-back of every field, unnamed bits ignored. CNT_SEL names no entry's
    # counter here, and no value plants more than a single error.
    for value in (0xFFFFFE7F, 0x19F, 0x180, 0x0A0, 0x120, 0xFFFFFE00, 0):
        await bench.expect_write(Reg.ERR_INJECT, value, 0)
        if value & INJECT_FLIPS_MASK:
            # The walk can use [6:5] at once, so only the other fields are exact here
            seen, _ = await env.read(Reg.ERR_INJECT)
            flips = seen & INJECT_FLIPS_MASK
            if seen & ~INJECT_FLIPS_MASK != value & INJECT_KEPT_MASK or flips not in (0, value & INJECT_FLIPS_MASK):
                env.error(f"ERR_INJECT 0x{seen:08x} after writing 0x{value:08x}")
        else:
            await bench.expect(Reg.ERR_INJECT, value & 0x1FF, f"ERR_INJECT after writing 0x{value:08x}")

    # Every slot-operation field stays armed while the walk uses [6:5]
    walk_bound = bench.walk_cycles
    await bench.expect_write(Reg.IRQ_ENABLE, 1 << CAUSE_COUNTER, 0)
    cases = [(ACL, ACL_IDS[6], 0x15 | 3 << INJECT_COUNTER_FLIPS | INJECT_COPY1 | INJECT_COPY2),
             (ROUTE, ROUTE_IDS[7], 2 << INJECT_COUNTER_FLIPS | INJECT_COPY1 | INJECT_COPY2)]
    for number, (kind, counter_id, inject) in enumerate(cases):
        before = await bench.read_counter(kind, counter_id)
        await bench.select(kind, counter_id)
        await bench.expect_write(Reg.ERR_INJECT, inject, 0)
        start = env.cycle
        while True:
            seen, _ = await env.read(Reg.ERR_INJECT)
            if seen == inject & ~INJECT_FLIPS_MASK:
                break
            if seen != inject or env.cycle - start > walk_bound:
                env.error(f"ERR_INJECT 0x{seen:08x} {env.cycle - start} cycles after arming 0x{inject:03x}")
                env.raise_errors()
        env.log.info("ERR_INJECT[6:5] used %d cycles after arming", env.cycle - start)

        # The walk finds the word it wrote uncorrectable in both copies and restarts the counter
        while True:
            errors, _ = await env.read(CNT_ERR_CNT)
            if errors:
                break
            if env.cycle - start > 2 * walk_bound:
                env.error(f"CNT_ERR_CNT still 0 {env.cycle - start} cycles after arming a double error in both copies")
                env.raise_errors()
        await bench.expect(CNT_ERR_CNT, 1, "CNT_ERR_CNT after one restart")
        slot = 1 << 31 | kind << 16 | bench.index(counter_id)
        await bench.expect(CNT_ERR_SLOT, slot, "CNT_ERR_SLOT")
        status, _ = await env.read(Reg.IRQ_STATUS)
        if status != 1 << CAUSE_COUNTER:
            env.error(f"IRQ_STATUS 0x{status:02x} after a counter restart, expected cause 6 alone")
        if await bench.irq_level() != 1:
            env.error("irq low after a counter restart with cause 6 enabled")
        bench.restart(kind, counter_id, env.req_count)
        bench.model_restart(kind, counter_id, env.req_count)
        bench.model_error(kind, counter_id)
        env.model.counter_inject_open = False
        read = await bench.read_counter(kind, counter_id)
        if not before.packets:
            env.error(f"{KIND_NAMES[kind]} counter 0x{counter_id:03x} held no counts, so its restart shows nothing")

        # CNT_ERR_CNT is cleared by full writes only, and reads never clear it
        await bench.expect(CNT_ERR_CNT, 1, "CNT_ERR_CNT read again")
        for strobe in (0x1, 0x7, 0x0):
            await bench.expect_write(CNT_ERR_CNT, 0, 2, strb=strobe)
        await bench.expect(CNT_ERR_CNT, 1, "CNT_ERR_CNT after partial writes")
        await bench.expect_write(CNT_ERR_CNT, 0xFFFFFFFF if number else 0, 0)
        await bench.expect(CNT_ERR_CNT, 0, "CNT_ERR_CNT after its clear")
        await bench.expect(CNT_ERR_SLOT, slot, "CNT_ERR_SLOT after the clear of CNT_ERR_CNT")
        await bench.expect_write(CNT_ERR_SLOT, 0, 0)
        await bench.expect(CNT_ERR_SLOT, slot, "CNT_ERR_SLOT after a write")
        await bench.expect(Reg.ERR_INJECT, inject & ~INJECT_FLIPS_MASK, "ERR_INJECT after the restart")
        await bench.expect_write(Reg.ERR_INJECT, 0, 0)
        await bench.expect_write(Reg.IRQ_STATUS, 1 << CAUSE_COUNTER, 0)
        if await bench.irq_level() != 0:
            env.error("irq high after cause 6 was cleared")

        # Counting goes on from zero
        bench.burst([6, 7, 6, 7, 6], rng)
        await env.quiet()
        await bench.read_counter(kind, counter_id)
        if read.packets:
            env.error(f"{KIND_NAMES[kind]} counter 0x{counter_id:03x} read {read.packets} packets after its restart")
    await bench.read_all()
    await bench.expect(CNT_ERR_CNT, 0, "CNT_ERR_CNT at the end")
    await env.finish()


@cocotb.test(timeout_time=200, timeout_unit="us")
async def counter_interrupt(dut):
    """Cause 6 through IRQ_TEST, IRQ_ENABLE, IRQ_STATUS and irq."""
    env = TcamEnv(dut, seed=96)
    await env.reset()
    await env.wait_init()
    bench = CounterBench(env)
    cause = 1 << CAUSE_COUNTER

    await bench.expect_write(Reg.IRQ_ENABLE, 0xFFFFFFFF, 0)
    await bench.expect(Reg.IRQ_ENABLE, IRQ_CAUSES, "IRQ_ENABLE of every cause")
    await bench.expect_write(Reg.IRQ_ENABLE, 0, 0)
    await bench.expect_write(Reg.IRQ_TEST, cause, 0)
    await bench.expect(Reg.IRQ_STATUS, cause, "IRQ_STATUS after IRQ_TEST of cause 6")
    await bench.expect(Reg.IRQ_TEST, 0, "IRQ_TEST")
    if await bench.irq_level() != 0:
        env.error("irq high with cause 6 set and not enabled")

    await bench.expect_write(Reg.IRQ_ENABLE, cause, 0)
    if await bench.irq_level() != 1:
        env.error("irq low with cause 6 set and enabled")
    await bench.expect_write(Reg.IRQ_STATUS, ~cause & 0xFFFFFFFF, 0)
    await bench.expect(Reg.IRQ_STATUS, cause, "IRQ_STATUS after clearing the other causes")
    await bench.expect_write(Reg.IRQ_STATUS, cause, 0)
    await bench.expect(Reg.IRQ_STATUS, 0, "IRQ_STATUS after clearing cause 6")
    if await bench.irq_level() != 0:
        env.error("irq high after cause 6 was cleared")

    await bench.expect_write(Reg.IRQ_TEST, 0xFFFFFFFF, 0)
    await bench.expect(Reg.IRQ_STATUS, IRQ_CAUSES, "IRQ_STATUS after IRQ_TEST of every bit")
    await bench.expect_write(Reg.IRQ_TEST, cause, 2, strb=0x1)
    await bench.expect_write(Reg.IRQ_STATUS, cause, 2, strb=0x1)
    await bench.expect(Reg.IRQ_STATUS, IRQ_CAUSES, "IRQ_STATUS after a partial clear")
    if await bench.irq_level() != 1:
        env.error("irq low with cause 6 set and enabled")
    await bench.expect_write(Reg.IRQ_ENABLE, 0x3F, 0)
    await bench.expect_write(Reg.IRQ_STATUS, 0x3F, 0)
    if await bench.irq_level() != 0:
        env.error("irq high with only cause 6 set, which is not enabled")
    await bench.expect_write(Reg.IRQ_STATUS, 0xFFFFFFFF, 0)
    await bench.expect(Reg.IRQ_STATUS, 0, "IRQ_STATUS after clearing every cause")
    await env.finish()
