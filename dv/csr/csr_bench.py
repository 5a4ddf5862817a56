import logging
import random
import warnings
from collections import Counter, defaultdict, deque
from dataclasses import fields, replace

import cocotb
from cocotb.clock import Clock
from cocotb.simtime import get_sim_time
from cocotb.triggers import RisingEdge
from cocotb.types import LogicArray
from cocotbext.axi import AxiLiteBus, AxiLiteMaster

import csr_model as cm

CLOCK_NS = 2.5
CYCLE_LIMIT = 400_000
RESET_CYCLES = 4
# STATUS[1] cycles before a valid count may move, as the bound checker requires
COUNT_LEAD = 8
TABLE_CHECK_PERIOD = 64

# Field order of the packed structs, most significant first
OFFSET_W = 5
PROFILE_STRUCT = [
    ("route_en", 1),
    ("route_v6", 1),
    ("acl_en", 1),
    ("acl_v6", 1),
    ("vrf_offset", OFFSET_W),
    ("addr_offset", OFFSET_W),
    ("src_port_offset", OFFSET_W),
    ("dst_port_offset", OFFSET_W),
    ("default_next_hop", 20),
    ("default_action", 24),
]
PROFILE_BITS = sum(width for _, width in PROFILE_STRUCT) + cm.ACL_KEY_BYTES * cm.BYTE_SEL_W
RANGE_BITS = 32

EVENT_PORTS = {
    "lookup": "result_csr_lookup_q11",
    "hit": "result_csr_hit_q11",
    "update": "cmd_csr_update",
    "cmd_error": "cmd_csr_error",
    "ad_corrected": "adram_csr_corrected_q10",
    "ad_uncorrectable": "adram_csr_uncorrectable_q10",
    "refresh_drop": "adram_csr_refresh_drop",
    "shadow_err": "writer_csr_shadow_err",
    "shadow_fixed": "writer_csr_shadow_fixed",
    "parity_err": "scrub_csr_parity_err",
    "bank_pass": "scrub_csr_bank_pass",
    "inject_used": "writer_csr_inject_used",
    "stats_resp_valid": "stats_csr_resp_valid",
    "stats_inject_used": "stats_csr_inject_used",
    "stats_uncorrectable": "stats_csr_uncorrectable",
}
SLOT_PORTS = {
    "ad_err_slot": "adram_csr_err_slot_q10",
    "shadow_err_slot": "writer_csr_shadow_err_slot",
    "parity_slot": "scrub_csr_parity_slot",
}
WINNER_PORTS = {
    "route_win": "prio_csr_route_win_q8",
    "acl_win": "prio_csr_acl_win_q8",
}

# Register written and counter cleared by each event field
EVENT_COUNTER = {
    "cmd_error": "CMD_ERR_CNT",
    "ad_corrected": "AD_CORR_CNT",
    "ad_uncorrectable": "AD_UNCORR_CNT",
    "refresh_drop": "REFRESH_DROP_CNT",
    "shadow_err": "SHADOW_ERR_CNT",
    "bank_pass": "SCRUB_PASSES",
    "parity_err": "PARITY_ERR_CNT",
    "stats_uncorrectable": "CNT_ERR_CNT",
}
TABLE_EVENT = {"LOOKUP_CNT": "lookup", "HIT_CNT": "hit", "UPDATE_CNT": "update"}


class BenchError(AssertionError):
    pass


def pack_stats_resp(resp):
    word = resp.error
    word = (word << cm.SEQ_W) | resp.boundary
    word = (word << cm.CNT_PKT_W) | resp.pkts
    return (word << cm.CNT_BYTE_W) | resp.bytes


def unpack_stats_req(word):
    return cm.StatsReq(kind=word >> (cm.CNT_ID_W + 2) & 1, id=word >> 2 & 0xFFF, clear=word >> 1 & 1,
                       clear_kind=word & 1)


def unpack_stats_inject(word):
    """(flips, copies, kind, id)"""
    return (word >> (cm.CNT_ID_W + 3) & 3, word >> (cm.CNT_ID_W + 1) & 3, word >> cm.CNT_ID_W & 1,
            word & 0xFFF)


def detect_size(dut):
    winner_bits = len(dut.prio_csr_route_win_q8)
    count_bits = len(dut.writer_valid_count)
    for size in (cm.RELEASE, cm.LAYOUT):
        if winner_bits == 1 + size.slot_bits and count_bits == size.banks * (size.row_bits + 1):
            return size
    raise BenchError(f"no known build size has a {winner_bits}-bit winner and {count_bits}-bit counts")


def pack_profile(values):
    word = 0
    for name, width in PROFILE_STRUCT:
        word = (word << width) | values[name]
    for index in reversed(range(cm.ACL_KEY_BYTES)):
        word = (word << cm.BYTE_SEL_W) | values["acl_byte_sel"][index]
    return word


def unpack_profile(word):
    values = {}
    selects = []
    for _ in range(cm.ACL_KEY_BYTES):
        selects.append(word & ((1 << cm.BYTE_SEL_W) - 1))
        word >>= cm.BYTE_SEL_W
    for name, width in reversed(PROFILE_STRUCT):
        values[name] = word & ((1 << width) - 1)
        word >>= width
    values["acl_byte_sel"] = selects
    return values


class CsrBench:
    # The model steps at every edge on the inputs the design samples there.
    # Outputs are compared with the state before that edge.

    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.size = detect_size(dut)
        self.model = cm.CsrModel(self.size)
        banks = self.size.banks
        self.status = cm.Status(bank_map=[(0, 0, 0)] * banks, valid_count=[0] * banks)
        if len(dut.csr_keybld_profiles) != cm.NUM_PROFILES * PROFILE_BITS:
            raise BenchError(f"profile table is {len(dut.csr_keybld_profiles)} bits")
        if len(dut.csr_keybld_ranges) != cm.NUM_RANGES * RANGE_BITS:
            raise BenchError(f"range table is {len(dut.csr_keybld_ranges)} bits")

        warnings.filterwarnings("ignore", category=DeprecationWarning, module=r"cocotbext\..*")
        logging.getLogger(f"cocotb.{dut._name}.s_axil").setLevel(logging.WARNING)
        self.axil = AxiLiteMaster(AxiLiteBus.from_prefix(dut, "s_axil"), dut.clk, dut.rst_n,
                                  reset_active_level=False)

        self.port_values = {}
        self.cycle = 0
        self.in_reset = True
        self.write_delay = None
        self.irq_lag = None
        self.background = None
        self.hit_words_busy = Counter()
        self.coincide = Counter()
        self.stats_latency = lambda: self.rng.choice((1, 2, 3, 7, 24, 40))
        self.stats_answer = self.random_answer
        self.clear_state()

    def clear_state(self):
        self.scheduled = defaultdict(dict)
        self.driven = cm.Inputs()
        self.due_writes = {}
        self.expected_b = deque()
        self.active_read = None
        self.irq_history = deque(maxlen=4)
        self.write_log = []
        self.read_log = []
        self.tables_dirty = {"profiles": True, "ranges": True}
        self.tables_expected = None
        self.query_results = {}
        self.next_status = None
        self.status_edge = None  # first edge that samples the status on the ports
        self.busy_since = None  # first edge of the current STATUS[1] run
        self.requests = []

    # SIGNALS
    def value(self, handle):
        value = handle.value
        if not value.is_resolvable:
            raise BenchError(f"cycle {self.cycle}: {handle._name} is unknown ({value})")
        return value.to_unsigned() if isinstance(value, LogicArray) else int(value)

    def slot_value(self, slot):
        return (slot.bank << self.size.row_bits) | slot.row

    def winner_value(self, win):
        return (win.hit << self.size.slot_bits) | self.slot_value(win.slot)

    def hit_op_value(self, op):
        bits = self.size.slot_bits
        word = (op.op << 1) | op.clear
        word = (word << bits) | self.slot_value(op.dst)
        return (word << bits) | self.slot_value(op.src)

    def drive_inputs(self, inputs):
        values = {}
        for name, port in EVENT_PORTS.items():
            values[port] = getattr(inputs, name)
        for name, port in SLOT_PORTS.items():
            values[port] = self.slot_value(getattr(inputs, name))
        for name, port in WINNER_PORTS.items():
            values[port] = self.winner_value(getattr(inputs, name))
        values["writer_csr_hit_op"] = self.hit_op_value(inputs.hit_op)
        values["stats_csr_resp"] = pack_stats_resp(inputs.stats_resp)
        route_index, acl_index = inputs.stats_err_index
        values["stats_csr_err_index"] = (acl_index << cm.CNT_ID_W) | route_index
        for port, value in values.items():
            if self.port_values.get(port) != value:
                getattr(self.dut, port).value = value
                self.port_values[port] = value
        self.driven = inputs

    def drive_status(self):
        dut = self.dut
        size = self.size
        status = self.status
        entry_bits = 3 + size.bank_bits
        bank_map = 0
        for bank, (assigned, table, rank) in enumerate(status.bank_map):
            entry = (assigned << (2 + size.bank_bits)) | (table << size.bank_bits) | rank
            bank_map |= entry << (bank * entry_bits)
        counts = 0
        for bank, count in enumerate(status.valid_count):
            counts |= count << (bank * (size.row_bits + 1))
        dut.keybld_csr_next_seq.value = status.next_seq
        dut.writer_init_done.value = status.init_done
        dut.cmd_csr_busy.value = status.busy
        dut.cmd_csr_table_managed.value = status.managed
        dut.cmd_csr_table_frozen.value = status.frozen
        dut.bankmap_csr_map.value = bank_map
        dut.writer_valid_count.value = counts

    def set_status(self, **changes):
        """Status inputs change at the next edge the loop drives."""
        base = self.next_status or self.status
        self.next_status = replace(base, **changes)

    async def change_status(self, **changes):
        """Drive a status change and wait until it is on the ports.
        Returns the first edge that samples it."""
        self.set_status(**changes)
        while self.next_status is not None:
            await self.edges()
        return self.status_edge

    def counts_free(self):
        """The valid counts may move in a status set from now on."""
        return self.busy_since is not None and self.cycle + 1 - self.busy_since >= COUNT_LEAD

    async def start_command(self, **changes):
        """Raise STATUS[1] and return once every source may move.
        Returns the first edge that samples STATUS[1] set."""
        await self.change_status(busy=1, **changes)
        while not self.counts_free():
            await self.edges()
        return self.busy_since

    # START AND RESET
    async def start(self):
        cocotb.start_soon(Clock(self.dut.clk, CLOCK_NS, unit="ns").start())
        self.drive_inputs(cm.Inputs())
        self.drive_status()
        await self.reset()
        await self.calibrate()
        cocotb.start_soon(self.run())

    async def reset(self):
        dut = self.dut
        self.in_reset = True
        dut.rst_n.value = 0
        self.drive_inputs(cm.Inputs())
        for _ in range(RESET_CYCLES):
            await RisingEdge(dut.clk)
            # The clock's first edge at time 0 comes before rst_n has been applied.
            if get_sim_time() == 0:
                continue
            for name in ("csr_scrub_bank_en", "csr_scrub_shadow_en"):
                if not self.value(getattr(dut, name)):
                    raise BenchError(f"{name} low in reset")
        for name in ("s_axil_bvalid", "s_axil_rvalid", "irq"):
            if self.value(getattr(dut, name)):
                raise BenchError(f"{name} high in reset")
        self.model.reset()
        self.clear_state()
        dut.rst_n.value = 1
        await RisingEdge(dut.clk)
        self.in_reset = False
        # The checker's STATUS[1] history restarts from the release
        if self.status.busy:
            self.busy_since = self.cycle + 1

    async def calibrate(self):
        # Write RANGE[31] and IRQ_TEST to find the edge at which a write lands
        # after its W transfer, and how far irq trails the causes. The state
        # is put back to its reset value afterwards.
        dut = self.dut
        probe = 0xA5C3_5A3C
        watch = {"w": None, "b": None, "seen": None, "irq": None}

        async def watcher():
            edge = 0
            while True:
                await RisingEdge(dut.clk)
                edge += 1
                if self.value(dut.s_axil_wvalid) and self.value(dut.s_axil_wready) and watch["w"] is None:
                    watch["w"] = edge
                if self.value(dut.s_axil_bvalid) and self.value(dut.s_axil_bready) and watch["b"] is None:
                    watch["b"] = edge
                ranges = self.value(dut.csr_keybld_ranges)
                if watch["seen"] is None and ranges >> (31 * RANGE_BITS) == probe:
                    watch["seen"] = edge
                if watch["irq"] is None and self.value(dut.irq):
                    watch["irq"] = edge

        task = cocotb.start_soon(watcher())
        await self.axil.write(cm.RANGE + 4 * 31, probe.to_bytes(4, "little"))
        for _ in range(4):
            await RisingEdge(dut.clk)
        if watch["seen"] is None or watch["w"] is None:
            raise BenchError("RANGE[31] write never reached csr_keybld_ranges")
        # The output shows the new value in the cycle after the write's edge
        landed = watch["seen"] - 1
        if not watch["w"] <= landed <= watch["b"]:
            raise BenchError(f"write landed at edge {landed}, W at {watch['w']}, B at {watch['b']}")
        self.write_delay = landed - watch["w"]

        await self.axil.write(cm.IRQ_ENABLE, (1).to_bytes(4, "little"))
        watch.update(w=None, irq=None)
        await self.axil.write(cm.IRQ_TEST, (1).to_bytes(4, "little"))
        for _ in range(4):
            await RisingEdge(dut.clk)
        if watch["irq"] is None:
            raise BenchError("IRQ_TEST with the cause enabled never raised irq")
        self.irq_lag = watch["irq"] - (watch["w"] + self.write_delay) - 1
        if self.irq_lag not in (0, 1):
            raise BenchError(f"irq rose {self.irq_lag} cycles after its cause")
        for addr in (cm.IRQ_ENABLE, cm.IRQ_STATUS, cm.RANGE + 4 * 31):
            await self.axil.write(addr, (0 if addr != cm.IRQ_STATUS else cm.IRQ_MASK).to_bytes(4, "little"))
        for _ in range(4):
            await RisingEdge(dut.clk)
        task.cancel()
        dut._log.info("writes land %d edge(s) after W, irq trails its causes by %d cycle(s)",
                      self.write_delay, self.irq_lag)

    # PER-EDGE LOOP
    async def run(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            self.cycle += 1
            if self.cycle > CYCLE_LIMIT:
                raise BenchError("cycle limit reached")
            if self.in_reset:
                continue
            self.check_outputs()
            self.monitor_axi()
            inputs = self.driven
            write = self.due_writes.pop(self.cycle, None)
            self.note_coincidence(inputs, write)
            queried = self.model.step(inputs, write, self.status)
            if queried is not None:
                seen = self.value(dut.csr_writer_hit_bit)
                if seen != queried:
                    raise BenchError(f"cycle {self.cycle}: HIT_QUERY of {inputs.hit_op.dst} returned {seen}, "
                                     f"expected {queried}")
                self.query_results[self.cycle] = seen
            if write is not None:
                self.note_table_write(write[0])
            self.check_request()
            self.drive_next()

    def check_request(self):
        dut = self.dut
        expected = self.model.request
        seen = self.value(dut.csr_stats_req_valid)
        if seen != (expected is not None):
            raise BenchError(f"cycle {self.cycle}: csr_stats_req_valid {seen}, expected {int(expected is not None)} "
                             f"(CNT_STATUS busy {self.model.cnt_busy})")
        if expected is None:
            return
        request = unpack_stats_req(self.value(dut.csr_stats_req))
        if request != expected:
            raise BenchError(f"cycle {self.cycle}: counter request {request}, expected {expected}")
        self.requests.append((self.cycle, request))
        # The answer may come at the very next edge, before at() would accept it.
        # A test that answers by itself returns None.
        answer = self.stats_answer(request)
        if answer is not None:
            due = self.cycle + self.stats_latency()
            self.scheduled[due].update(stats_resp_valid=1, stats_resp=answer)

    def random_answer(self, request):
        rng = self.rng
        if rng.random() < 0.2:
            return cm.StatsResp(error=1, boundary=rng.getrandbits(cm.SEQ_W))
        if request.clear_kind:
            return cm.StatsResp(boundary=rng.getrandbits(cm.SEQ_W))
        return cm.StatsResp(boundary=rng.getrandbits(cm.SEQ_W), pkts=rng.getrandbits(cm.CNT_PKT_W),
                            bytes=rng.getrandbits(cm.CNT_BYTE_W))

    def drive_next(self):
        upcoming = self.cycle + 1
        inputs = cm.Inputs()
        if self.background is not None:
            inputs = self.background(upcoming)
        for name, value in self.scheduled.pop(upcoming, {}).items():
            setattr(inputs, name, value)
        self.drive_inputs(inputs)
        if self.next_status is not None:
            if not self.next_status.busy:
                self.busy_since = None
            elif not self.status.busy:
                self.busy_since = upcoming
            self.status = self.next_status
            self.next_status = None
            self.status_edge = upcoming
            self.drive_status()

    def check_outputs(self):
        dut = self.dut
        model = self.model

        self.irq_history.append(model.irq)
        if len(self.irq_history) > self.irq_lag:
            expected = self.irq_history[-1 - self.irq_lag]
            seen = self.value(dut.irq)
            if seen != expected:
                raise BenchError(f"cycle {self.cycle}: irq {seen}, expected {expected} "
                                 f"(IRQ_STATUS 0x{model.irq_status:02x}, IRQ_ENABLE 0x{model.irq_enable:02x})")

        seen = (self.value(dut.csr_writer_inject_ad), self.value(dut.csr_writer_inject_shadow),
                self.value(dut.csr_writer_inject_parity))
        expected = tuple(model.inject_field(place) for place in cm.INJECT_FIELDS)
        for name, got, want in zip(("AD", "shadow", "parity"), seen, expected):
            if got != want:
                raise BenchError(f"cycle {self.cycle}: {name} injection output {got}, expected {want} "
                                 f"(ERR_INJECT 0x{model.inject:02x})")

        seen = unpack_stats_inject(self.value(dut.csr_stats_inject))
        if seen != model.stats_inject:
            raise BenchError(f"cycle {self.cycle}: counter injection output {seen}, expected {model.stats_inject} "
                             f"(ERR_INJECT 0x{model.inject:03x}, CNT_SEL 0x{model.cnt_sel:05x})")

        seen = (self.value(dut.csr_scrub_bank_en), self.value(dut.csr_scrub_shadow_en))
        expected = (model.scrub_bank_en, model.scrub_shadow_en)
        if seen != expected:
            raise BenchError(f"cycle {self.cycle}: scrub enables (bank, shadow) {seen}, expected {expected} "
                             f"(SCRUB_CTRL 0x{model.scrub_ctrl:x})")

        # Reading a wide table port costs milliseconds, so a table is compared
        # in the cycle after a write to it lands, and otherwise every
        # TABLE_CHECK_PERIOD cycles and at the end of check_all.
        periodic = self.cycle % TABLE_CHECK_PERIOD == 0
        if periodic or any(self.tables_dirty.values()):
            self.check_tables(profiles=periodic or self.tables_dirty["profiles"],
                              ranges=periodic or self.tables_dirty["ranges"])

    def note_table_write(self, addr):
        place = self.model.place(addr)
        table = {"PROFILE": "profiles", "RANGE": "ranges"}.get(place.name) if place else None
        if table:
            self.tables_dirty[table] = True
            self.tables_expected = None

    def expected_tables(self):
        profiles = 0
        for profile in range(cm.NUM_PROFILES):
            profiles |= pack_profile(self.model.profile_fields(profile)) << (profile * PROFILE_BITS)
        ranges = 0
        for index in range(cm.NUM_RANGES):
            low, high = self.model.range_bounds(index)
            ranges |= ((high << 16) | low) << (index * RANGE_BITS)
        return profiles, ranges

    def check_tables(self, profiles=True, ranges=True):
        if self.tables_expected is None:
            self.tables_expected = self.expected_tables()
        if profiles:
            self.check_profiles(self.tables_expected[0])
            self.tables_dirty["profiles"] = False
        if ranges:
            self.check_ranges(self.tables_expected[1])
            self.tables_dirty["ranges"] = False

    def check_profiles(self, profiles):
        seen = self.value(self.dut.csr_keybld_profiles)
        if seen != profiles:
            for profile in range(cm.NUM_PROFILES):
                mask = (1 << PROFILE_BITS) - 1
                got = unpack_profile((seen >> (profile * PROFILE_BITS)) & mask)
                want = unpack_profile((profiles >> (profile * PROFILE_BITS)) & mask)
                for name in want:
                    if got[name] != want[name]:
                        raise BenchError(f"cycle {self.cycle}: profile {profile} {name} is {got[name]}, "
                                         f"expected {want[name]}")

    def check_ranges(self, ranges):
        seen = self.value(self.dut.csr_keybld_ranges)
        if seen != ranges:
            for index in range(cm.NUM_RANGES):
                got = (seen >> (index * RANGE_BITS)) & 0xFFFF_FFFF
                want = (ranges >> (index * RANGE_BITS)) & 0xFFFF_FFFF
                if got != want:
                    raise BenchError(f"cycle {self.cycle}: range {index} is 0x{got:08x}, expected 0x{want:08x}")

    def monitor_axi(self):
        dut = self.dut
        value = self.value
        if value(dut.s_axil_awvalid) and value(dut.s_axil_awready):
            if not (value(dut.s_axil_wvalid) and value(dut.s_axil_wready)):
                raise BenchError(f"cycle {self.cycle}: AW taken without W")
            addr = value(dut.s_axil_awaddr)
            data = value(dut.s_axil_wdata)
            strb = value(dut.s_axil_wstrb)
            resp = self.model.write_response(addr, strb)
            entry = {"addr": addr, "data": data, "strb": strb, "w": self.cycle, "b": None, "resp": None}
            self.write_log.append(entry)
            self.expected_b.append((entry, resp))
            if strb == 0xF and resp != cm.SLVERR:
                self.due_writes[self.cycle + self.write_delay] = (addr, data)
        elif value(dut.s_axil_wvalid) and value(dut.s_axil_wready):
            raise BenchError(f"cycle {self.cycle}: W taken without AW")

        if value(dut.s_axil_bvalid) and value(dut.s_axil_bready):
            if not self.expected_b:
                raise BenchError(f"cycle {self.cycle}: B response without a write")
            entry, resp = self.expected_b.popleft()
            seen = value(dut.s_axil_bresp)
            entry["b"] = self.cycle
            entry["resp"] = seen
            if resp is not None and seen != resp:
                raise BenchError(f"cycle {self.cycle}: write of 0x{entry['data']:08x} strobe {entry['strb']:x} "
                                 f"to 0x{entry['addr']:04x} answered {seen}, expected {resp}")

        if value(dut.s_axil_arvalid) and value(dut.s_axil_arready):
            if self.active_read is not None:
                raise BenchError(f"cycle {self.cycle}: AR taken with a read outstanding")
            addr = value(dut.s_axil_araddr)
            self.active_read = {"addr": addr, "ar": self.cycle, "resp": self.model.read_response(addr),
                                "values": set()}
        if self.active_read is not None:
            self.active_read["values"].add(self.model.read(self.active_read["addr"], self.status))

        if value(dut.s_axil_rvalid) and value(dut.s_axil_rready):
            read = self.active_read
            if read is None:
                raise BenchError(f"cycle {self.cycle}: R beat without a read")
            data = value(dut.s_axil_rdata)
            resp = value(dut.s_axil_rresp)
            read.update(r=self.cycle, data=data, seen_resp=resp)
            self.read_log.append(read)
            self.active_read = None
            if read["resp"] is not None and resp != read["resp"]:
                raise BenchError(f"cycle {self.cycle}: read of 0x{read['addr']:04x} answered {resp}, "
                                 f"expected {read['resp']}")
            if data not in read["values"]:
                values = ", ".join(f"0x{v:08x}" for v in sorted(read["values"]))
                raise BenchError(f"cycle {self.cycle}: read of 0x{read['addr']:04x} returned 0x{data:08x}, "
                                 f"expected {values}")

    def note_coincidence(self, inputs, write):
        if write is None:
            return
        addr, data = write
        place = self.model.place(addr)
        if place is None or place is cm.OPEN:
            return
        name = place.name
        if name == "IRQ_STATUS":
            if cm.cause_bits(inputs) & data & self.model.irq_status:
                self.coincide["cause set and cleared"] += 1
        elif name in cm.EVENT_COUNTERS:
            event = [key for key, counter in EVENT_COUNTER.items() if counter == name][0]
            if getattr(inputs, event):
                self.coincide["counter event and clear"] += 1
                self.coincide[f"{name} event and clear"] += 1
        elif name in TABLE_EVENT:
            if getattr(inputs, TABLE_EVENT[name]) >> place.index & 1:
                self.coincide["counter event and clear"] += 1
                self.coincide[f"{name} event and clear"] += 1
        elif name == "HIT":
            for win in (inputs.route_win, inputs.acl_win):
                flat = self.model.flat(win.slot)
                if win.hit and flat // 32 == place.index and data >> (flat % 32) & 1:
                    self.coincide["hit set and register clear"] += 1
        elif name == "ERR_INJECT" and inputs.inject_used:
            self.coincide["inject write and use"] += 1
        elif name == "CNT_CMD" and inputs.stats_resp_valid:
            self.coincide["counter command and response"] += 1
        elif name == "ERR_INJECT" and inputs.stats_inject_used:
            self.coincide["counter inject write and use"] += 1

    # STIMULUS
    def at(self, cycle, **values):
        """Inputs sampled at edge `cycle`."""
        if cycle < self.cycle + 2:
            raise BenchError(f"edge {cycle} is too close (now {self.cycle})")
        names = {f.name for f in fields(cm.Inputs)}
        for name in values:
            if name not in names:
                raise BenchError(f"no input field {name}")
        self.scheduled[cycle].update(values)

    async def edges(self, count=1):
        for _ in range(count):
            await RisingEdge(self.dut.clk)

    async def until(self, cycle):
        """Wait until the edge `cycle` has been stepped."""
        while self.cycle < cycle:
            await self.edges()

    async def apply(self, *cycles):
        """Drive one dictionary of inputs per edge from the next edge on.
        Returns the queried bit seen at each edge (None without a query)."""
        first = self.cycle + 2
        for offset, values in enumerate(cycles):
            self.at(first + offset, **values)
        while self.cycle < first + len(cycles):
            await self.edges()
        return [self.query_results.get(first + offset) for offset in range(len(cycles))]

    async def hit_bit(self, slot):
        seen = await self.apply({"hit_op": cm.HitOp(cm.HIT_QUERY, 0, slot, cm.Slot())})
        return seen[0]

    def is_hit_addr(self, addr):
        return cm.HIT <= addr < cm.HIT + 4 * cm.RELEASE.hit_words and addr % 4 == 0

    async def write(self, addr, data, strb=0xF):
        """One AXI4-Lite write. Returns its log entry (W and B edges, response)."""
        count = len(self.write_log)
        word = (addr - cm.HIT) // 4 if self.is_hit_addr(addr) else None
        if word is not None:
            self.hit_words_busy[word] += 1
        try:
            if strb == 0xF and addr % 4 == 0:
                await self.axil.write(addr, data.to_bytes(4, "little"))
            else:
                await self.raw_write(addr, data, strb)
            await self.edges()
        finally:
            if word is not None:
                self.hit_words_busy[word] -= 1
        return self.write_log[count]

    async def raw_write(self, addr, data, strb):
        port = self.axil.write_if
        aw = port.aw_channel._transaction_obj()
        aw.awaddr = addr
        aw.awprot = 0
        w = port.w_channel._transaction_obj()
        w.wdata = data
        w.wstrb = strb
        await port.aw_channel.send(aw)
        await port.w_channel.send(w)
        await port.b_channel.recv()

    async def read(self, addr):
        """One AXI4-Lite read. Returns (data, response) as seen on the R channel."""
        count = len(self.read_log)
        if addr % 4 == 0:
            await self.axil.read(addr, 4)
        else:
            await self.raw_read(addr)
        await self.edges()
        entry = self.read_log[count]
        return entry["data"], entry["seen_resp"]

    async def raw_read(self, addr):
        port = self.axil.read_if
        ar = port.ar_channel._transaction_obj()
        ar.araddr = addr
        ar.arprot = 0
        await port.ar_channel.send(ar)
        await port.r_channel.recv()

    def landing(self, entry):
        """Edge at which a logged write changes the registers."""
        return entry["w"] + self.write_delay

    async def quiet(self, cycles=3):
        while not self.axil.idle() or self.active_read is not None or self.expected_b:
            await self.edges()
        await self.edges(cycles)

    async def check_all(self):
        """Read every register of the map; the monitor compares each one."""
        for addr in self.mapped_addresses():
            await self.read(addr)
        self.tables_dirty = {"profiles": True, "ranges": True}
        await self.edges(2)

    def mapped_addresses(self):
        size = self.size
        addrs = sorted(cm.SINGLE_REGISTERS)
        addrs += [cm.BANK_MAP + 4 * k for k in range(size.bank_map_words)]
        addrs += [cm.VALID_COUNT + 4 * b for b in range(size.banks)]
        addrs += [cm.LOOKUP_CNT + 16 * t + offset for t in range(cm.NUM_TABLES) for offset in cm.TABLE_COUNTERS]
        addrs += [cm.RANGE + 4 * i for i in range(cm.NUM_RANGES)]
        addrs += [cm.PROFILE + 4 * i for i in range(cm.NUM_PROFILES * cm.PROFILE_WORDS)]
        addrs += [cm.HIT + 4 * k for k in range(size.hit_words)]
        return addrs

    def random_slot(self):
        return cm.Slot(self.rng.randrange(self.size.banks), self.rng.randrange(self.size.rows))
