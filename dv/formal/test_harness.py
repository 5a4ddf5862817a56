import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

CLOCK_NS = 2.5
CYCLES = 3000
RESET_CYCLES = 3
MAX_GROUP = 4
ROW_W = 4
BANK_ROWS = 8
AD_W = 24
OWNER_W = 13
TAG_W = 16

# Package encodings
TBL_R4, TBL_R6, TBL_A4, TBL_A6 = range(4)
TABLE_WIDTH_LOG2 = [0, 1, 1, 2]
(SOP_WRITE, SOP_MOVE, SOP_INVALIDATE, SOP_AD_WRITE, SOP_REFRESH, SOP_CHECK,
 SOP_HIT_QUERY, SOP_SHADOW_FIX) = range(8)


def lanes(values, width=ROW_W):
    word = 0
    for index, value in enumerate(values):
        word |= value << (index * width)
    return word


def ternary_row(rng):
    """x and y of one row: mostly a clean ternary value, sometimes 11."""
    care = rng.getrandbits(ROW_W)
    value = rng.getrandbits(ROW_W) & care
    x = value & care
    y = ~value & care & ((1 << ROW_W) - 1)
    if rng.random() < 0.05:
        x |= 1 << rng.randrange(ROW_W)
        y |= x
    return x, y


def aligned(rng, width_log2):
    return rng.randrange(BANK_ROWS) & ~((1 << width_log2) - 1)


class Harness:
    def __init__(self, dut):
        self.dut = dut
        self.rng = random.Random(cocotb.RANDOM_SEED)
        self.cycle = 0
        self.checked = 0
        self.failures = []
        self.in_reset = True

    async def start(self):
        self.dut.rst_n.value = 0
        self.idle()
        Clock(self.dut.clk, CLOCK_NS, unit="ns").start(start_high=False)
        await self.reset()

    async def reset(self, cycles=RESET_CYCLES):
        self.in_reset = True
        self.dut.rst_n.value = 0
        for _ in range(cycles):
            await RisingEdge(self.dut.clk)
        await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 1
        self.in_reset = False
        self.after_reset()

    def idle(self):
        raise NotImplementedError

    def after_reset(self):
        pass

    def drive(self):
        raise NotImplementedError

    def sample(self):
        """Called in the read-only phase of each cycle, after the drive."""

    async def run(self, cycles=CYCLES, reset_every=None):
        for _ in range(cycles):
            await FallingEdge(self.dut.clk)
            if reset_every and self.rng.random() < 1.0 / reset_every:
                self.idle()
                await self.reset(self.rng.randint(1, 3))
                continue
            self.drive()
            await ReadOnly()
            self.check()
            self.sample()
            self.cycle += 1
            if len(self.failures) > 20:
                break
        assert self.checked > 0, "no cycle was checked"
        assert not self.failures, f"harness checks failed in cycles {self.failures}"

    def check(self):
        # Failures are collected so that the harness assertions report too.
        ok = self.dut.checks_ok.value
        if not ok.is_resolvable or int(ok) != 1:
            self.failures.append(self.cycle)
        self.checked += 1


# BANK AND PRIORITY
class BankPrio(Harness):
    def idle(self):
        dut = self.dut
        for name in ("search_en", "search_key", "map_assigned", "map_table", "map_rank",
                     "write_en", "write_row", "write_width_log2", "write_valid", "write_x",
                     "write_y", "write_parity_invert"):
            getattr(dut, name).value = 0

    def drive(self):
        dut = self.dut
        rng = self.rng
        dut.search_en.value = int(rng.random() < 0.7)
        dut.search_key.value = rng.getrandbits(MAX_GROUP * ROW_W)
        if rng.random() < 0.02:
            dut.map_assigned.value = int(rng.random() < 0.85)
            dut.map_table.value = rng.randrange(4)
            dut.map_rank.value = rng.getrandbits(1)
        dut.write_en.value = int(rng.random() < 0.3)
        dut.write_row.value = rng.randrange(BANK_ROWS)
        dut.write_width_log2.value = rng.randrange(3)
        dut.write_valid.value = rng.getrandbits(MAX_GROUP) | rng.getrandbits(MAX_GROUP)
        rows = [ternary_row(rng) for _ in range(MAX_GROUP)]
        dut.write_x.value = lanes([x for x, _ in rows])
        dut.write_y.value = lanes([y for _, y in rows])
        dut.write_parity_invert.value = int(rng.random() < 0.1)


# RESULT STAGE
class Result(Harness):
    def idle(self):
        dut = self.dut
        for name in ("lookup_valid", "lookup_tag", "lookup_route_en", "lookup_route_table",
                     "lookup_acl_en", "lookup_acl_table", "lookup_default_next_hop",
                     "lookup_default_action", "route_win", "acl_win", "route_data", "acl_data",
                     "route_error", "acl_error"):
            getattr(dut, name).value = 0

    def drive(self):
        dut = self.dut
        rng = self.rng
        dut.lookup_valid.value = int(rng.random() < 0.8)
        dut.lookup_tag.value = rng.getrandbits(TAG_W)
        dut.lookup_route_en.value = int(rng.random() < 0.8)
        dut.lookup_route_table.value = rng.choice((TBL_R4, TBL_R6))
        dut.lookup_acl_en.value = int(rng.random() < 0.8)
        dut.lookup_acl_table.value = rng.choice((TBL_A4, TBL_A6))
        dut.lookup_default_next_hop.value = rng.getrandbits(20)
        dut.lookup_default_action.value = rng.getrandbits(24)
        winner_bits = len(dut.route_win)
        dut.route_win.value = rng.getrandbits(winner_bits)
        dut.acl_win.value = rng.getrandbits(winner_bits)
        dut.route_data.value = rng.getrandbits(AD_W)
        dut.acl_data.value = rng.getrandbits(AD_W)
        dut.route_error.value = int(rng.random() < 0.1)
        dut.acl_error.value = int(rng.random() < 0.1)


# LOOKUP PATH
class Lookup(Harness):
    """Lookups mostly search the bank's table, with keys taken from the
    rows written last, so that hits and write collisions are frequent."""

    def after_reset(self):
        self.row_keys = [0] * BANK_ROWS

    def idle(self):
        dut = self.dut
        for name in ("lookup_valid", "lookup_tag", "lookup_route_en", "lookup_route_v6",
                     "lookup_acl_en", "lookup_acl_v6", "lookup_default_next_hop",
                     "lookup_default_action", "search_key", "write_en", "write_row",
                     "write_valid", "write_x", "write_y", "write_ad"):
            getattr(dut, name).value = 0
        # The map changes only while reset is asserted.
        dut.map_assigned.value = int(self.rng.random() < 0.9)
        dut.map_table.value = self.rng.randrange(4)

    def drive(self):
        dut = self.dut
        rng = self.rng
        table = int(dut.map_table.value)
        width_log2 = TABLE_WIDTH_LOG2[table]
        dut.lookup_valid.value = int(rng.random() < 0.8)
        dut.lookup_tag.value = rng.getrandbits(TAG_W)
        dut.lookup_route_en.value = int(rng.random() < 0.7)
        dut.lookup_route_v6.value = int(table == TBL_R6) if rng.random() < 0.9 else rng.getrandbits(1)
        dut.lookup_acl_en.value = int(rng.random() < 0.7)
        dut.lookup_acl_v6.value = int(table == TBL_A6) if rng.random() < 0.9 else rng.getrandbits(1)
        dut.lookup_default_next_hop.value = rng.getrandbits(20)
        dut.lookup_default_action.value = rng.getrandbits(24)
        base = aligned(rng, width_log2)
        keys = [self.row_keys[base + (lane & ((1 << width_log2) - 1))] for lane in range(MAX_GROUP)]
        if rng.random() < 0.2:
            keys = [rng.getrandbits(ROW_W) for _ in range(MAX_GROUP)]
        dut.search_key.value = lanes(keys)
        write = rng.random() < 0.25
        row = aligned(rng, width_log2)
        valid = rng.getrandbits(MAX_GROUP) | rng.getrandbits(MAX_GROUP) | rng.getrandbits(MAX_GROUP)
        rows = [ternary_row(rng) for _ in range(MAX_GROUP)]
        dut.write_en.value = int(write)
        dut.write_row.value = row
        dut.write_valid.value = valid
        dut.write_x.value = lanes([x for x, _ in rows])
        dut.write_y.value = lanes([y for _, y in rows])
        dut.write_ad.value = rng.getrandbits(AD_W)
        if write:
            for part in range(1 << width_log2):
                self.row_keys[row + part] = rows[part][0] | (rng.getrandbits(ROW_W) & ~(rows[part][0] | rows[part][1]))


# SHADOW STORE
class Shadow(Harness):
    """Writes every word once after reset, as the initialization does, then
    mixes reads and writes, one access a cycle."""

    def idle(self):
        dut = self.dut
        for name in ("read_en", "read_row", "read_width_log2", "write_en", "write_row",
                     "write_width_log2", "write_row_en", "write_rows", "filler_rows", "code_data"):
            getattr(dut, name).value = 0

    def after_reset(self):
        self.to_clear = list(range(0, BANK_ROWS, MAX_GROUP))
        self.wrote = False

    def drive(self):
        dut = self.dut
        rng = self.rng
        row_bits = len(dut.code_data)
        dut.write_rows.value = rng.getrandbits(MAX_GROUP * row_bits)
        dut.filler_rows.value = rng.getrandbits(MAX_GROUP * row_bits)
        dut.code_data.value = rng.getrandbits(row_bits)
        dut.read_en.value = 0
        dut.write_en.value = 0
        dut.write_row_en.value = (1 << MAX_GROUP) - 1
        wrote, self.wrote = self.wrote, False
        if self.to_clear:
            dut.write_en.value = 1
            dut.write_row.value = self.to_clear.pop()
            dut.write_width_log2.value = 2
            self.wrote = True
            return
        choice = rng.random()
        width_log2 = rng.randrange(3)
        if choice < 0.4:
            dut.write_en.value = 1
            dut.write_row.value = aligned(rng, width_log2)
            dut.write_width_log2.value = width_log2
            # A shadow fix leaves its uncorrectable words out
            if rng.random() < 0.2:
                dut.write_row_en.value = rng.getrandbits(MAX_GROUP)
            self.wrote = True
        # The write stage holds the RAM port in the cycle after a write, as the writer's read hold does
        elif choice < 0.8 and not wrote:
            dut.read_en.value = 1
            dut.read_row.value = aligned(rng, width_log2)
            dut.read_width_log2.value = width_log2


# SLOT WRITER
class Writer(Harness):
    """Engine operations and repair requests hold until taken."""

    def idle(self):
        dut = self.dut
        for name in ("op_valid", "op_code", "op_dst", "op_src", "op_width_log2", "op_row_valid",
                     "op_x", "op_y", "op_ad", "op_owner", "op_hit_clear", "op_retire_moved",
                     "op_moved_to", "adram_refresh_valid", "adram_refresh_row",
                     "scrub_refresh_valid", "scrub_refresh_row", "scrub_fix_valid",
                     "scrub_fix_row", "search_valid", "hit_bit"):
            getattr(dut, name).value = 0
        self.dut.map_table.value = self.rng.randrange(4)
        self.op_waiting = False
        self.repair_waiting = [False] * 3

    def new_op(self):
        dut = self.dut
        rng = self.rng
        code = rng.choices(range(8), weights=(6, 5, 3, 2, 1, 3, 2, 1))[0]
        width_log2 = 2 if code == SOP_SHADOW_FIX else rng.randrange(3)
        dst = aligned(rng, width_log2)
        src = dst if code in (SOP_REFRESH, SOP_SHADOW_FIX) else aligned(rng, width_log2)
        rows = [ternary_row(rng) for _ in range(MAX_GROUP)]
        dut.op_code.value = code
        dut.op_dst.value = dst
        dut.op_src.value = src
        dut.op_width_log2.value = width_log2
        dut.op_row_valid.value = rng.getrandbits(MAX_GROUP) | rng.getrandbits(MAX_GROUP)
        dut.op_x.value = lanes([x for x, _ in rows])
        dut.op_y.value = lanes([y for _, y in rows])
        dut.op_ad.value = rng.getrandbits(AD_W)
        dut.op_owner.value = rng.getrandbits(OWNER_W)
        dut.op_hit_clear.value = rng.getrandbits(1)
        dut.op_retire_moved.value = int(rng.random() < 0.3)
        dut.op_moved_to.value = aligned(rng, width_log2)

    def drive(self):
        dut = self.dut
        rng = self.rng
        if not self.op_waiting:
            valid = rng.random() < 0.6
            dut.op_valid.value = int(valid)
            if valid:
                self.new_op()
        ports = (("adram_refresh_valid", "adram_refresh_row"),
                 ("scrub_refresh_valid", "scrub_refresh_row"),
                 ("scrub_fix_valid", "scrub_fix_row"))
        for port, (valid_name, row_name) in enumerate(ports):
            if not self.repair_waiting[port]:
                valid = rng.random() < 0.15
                getattr(dut, valid_name).value = int(valid)
                getattr(dut, row_name).value = rng.randrange(BANK_ROWS)
        if rng.random() < 0.01:
            dut.map_table.value = rng.randrange(4)
        dut.search_valid.value = int(rng.random() < 0.7)
        dut.hit_bit.value = rng.getrandbits(1)

    def sample(self):
        dut = self.dut
        self.op_waiting = bool(dut.op_valid.value) and not bool(dut.writer_cmd_op_ready.value)
        readies = (dut.writer_adram_refresh_ready, dut.writer_scrub_refresh_ready,
                   dut.writer_scrub_fix_ready)
        valids = (dut.adram_refresh_valid, dut.scrub_refresh_valid, dut.scrub_fix_valid)
        self.repair_waiting = [bool(valid.value) and not bool(ready.value)
                               for valid, ready in zip(valids, readies)]


class WriterRepairStream(Writer):
    """The engine is idle, the shadow fix request holds, and the scrub
    refresh port asks again in the cycle after each grant."""

    def drive(self):
        dut = self.dut
        dut.op_valid.value = 0
        dut.adram_refresh_valid.value = 0
        dut.scrub_fix_valid.value = 1
        dut.scrub_fix_row.value = 4
        dut.scrub_refresh_valid.value = 1
        dut.scrub_refresh_row.value = 0
        dut.search_valid.value = int(self.rng.random() < 0.7)
        dut.hit_bit.value = 0


# ROUTE ENGINE
class Route(Harness):
    """Route commands on R4 over a small key space, mostly VRF 0 and short
    prefixes, so that chains form and the table fills and drains."""

    KINDS = (0, 1, 2)
    KIND_WEIGHTS = (4, 3, 1)

    def after_reset(self):
        # Half of the runs keep to the routes under 00/2, so that chains of
        # four and five form in the eight slots.
        self.narrow = self.rng.random() < 0.5

    def idle(self):
        dut = self.dut
        for name in ("cmd_valid", "cmd_kind", "cmd_vrf", "cmd_len", "cmd_addr", "cmd_hit_clear",
                     "op_ready", "answer", "check_fail", "query_hit"):
            getattr(dut, name).value = 0

    def drive(self):
        dut = self.dut
        rng = self.rng
        kind = rng.choices(self.KINDS, weights=self.KIND_WEIGHTS)[0]
        dut.cmd_valid.value = int(rng.random() < 0.5)
        dut.cmd_kind.value = kind
        dut.cmd_vrf.value = int(rng.random() < 0.2)
        dut.cmd_len.value = rng.choices(range(8), weights=(2, 3, 4, 4, 3, 1, 1, 1))[0]
        dut.cmd_addr.value = rng.getrandbits(len(dut.cmd_addr))
        if self.narrow:
            dut.cmd_vrf.value = 0
            dut.cmd_addr.value = rng.getrandbits(2)
        if kind != 0 and rng.random() < 0.7:
            self.live_route()
        dut.cmd_hit_clear.value = rng.getrandbits(1)
        dut.op_ready.value = int(rng.random() < 0.7)
        dut.answer.value = int(rng.random() < 0.6)
        dut.check_fail.value = int(rng.random() < 0.02)
        dut.query_hit.value = rng.getrandbits(1)

    def live_route(self):
        """Names a route of the harness record, so that deletes and queries
        mostly find their key."""
        dut = self.dut
        addr_bits = len(dut.cmd_addr)
        tree = (2 << addr_bits) - 1
        record = int(dut.record_q.value)
        live = [index for index in range(len(dut.record_q)) if record >> index & 1]
        if not live:
            return
        vrf, index = divmod(self.rng.choice(live), tree)
        length = (index + 1).bit_length() - 1
        top = index + 1 - (1 << length)
        dut.cmd_vrf.value = vrf
        dut.cmd_len.value = length
        dut.cmd_addr.value = top << (addr_bits - length)


# TESTS
# One test module serves every harness, so only the matching tests are declared.
HARNESSES = {
    "sol_fv_bank_prio": (BankPrio, 200),
    "sol_fv_result": (Result, 300),
    "sol_fv_lookup": (Lookup, 400),
    "sol_fv_shadow": (Shadow, None),
    "sol_fv_writer": (Writer, 500),
    "sol_fv_route": (Route, 5000),
}
ROUTE_CYCLES = 30000

TOPLEVEL = os.environ.get("COCOTB_TOPLEVEL", "")

if TOPLEVEL in HARNESSES:
    harness_class, reset_every = HARNESSES[TOPLEVEL]

    @cocotb.test(name=f"random_{TOPLEVEL.removeprefix('sol_fv_')}")
    async def random_stimulus(dut):
        harness = harness_class(dut)
        await harness.start()
        cycles = ROUTE_CYCLES if TOPLEVEL == "sol_fv_route" else CYCLES
        await harness.run(cycles=cycles, reset_every=reset_every)

if TOPLEVEL == "sol_fv_writer":

    @cocotb.test()
    async def repair_stream_fix_waits(dut):
        harness = WriterRepairStream(dut)
        await harness.start()
        await harness.run(cycles=200)
