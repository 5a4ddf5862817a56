import random
from collections import deque
from dataclasses import dataclass, field, replace

from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly
from cocotb.types import LogicArray

import cocotb
from writer_model import (
    HIT_MERGE,
    HIT_QUERY,
    INJECT_BITS,
    MAX_GROUP,
    SEQ_W,
    SOP_HIT_QUERY,
    SOP_SHADOW_ERR,
    SOP_SHADOW_FIX,
    SOP_SKIPPED,
    TABLE_WIDTH_LOG2,
    Config,
    Inject,
    Op,
    WriterModel,
    describe_slot,
    pack,
    unpack,
)

PORTS = ["adram", "scrub_refresh", "scrub_fix"]
PORT_SIGNALS = {
    "adram": ("adram_writer_refresh_valid", "writer_adram_refresh_ready", "adram_writer_refresh_slot"),
    "scrub_refresh": ("scrub_writer_refresh_valid", "writer_scrub_refresh_ready", "scrub_writer_refresh_slot"),
    "scrub_fix": ("scrub_writer_fix_valid", "writer_scrub_fix_ready", "scrub_writer_fix_slot"),
}
INJECT_KINDS = ["ad", "shadow", "parity"]
INIT_LIMIT = 4096

# Repair pacing: while an engine operation was taken in the last PACE_WINDOW
# cycles, repairs are at least PACE_OPS engine operations apart, and a
# waiting repair passes at most PACE_OPS of them.
PACE_OPS = 8
PACE_WINDOW = 8


@dataclass
class Request:
    """A maintenance request raised no earlier than a given cycle."""

    earliest: int
    slot: int
    poison: int = 0  # adram port: a lookup saw the word uncorrectable


@dataclass
class Accept:
    cycle: int
    source: str
    op: Op = None
    slot: int = 0
    bank_map: list = None
    poison: int = 0


@dataclass
class Event:
    cycle: int
    value: dict = field(default_factory=dict)


class WriterBench:
    def __init__(self, dut, seed=1):
        self.dut = dut
        self.cfg = Config(
            int(dut.cfg_num_banks.value),
            int(dut.cfg_bank_rows.value),
            int(dut.cfg_row_w.value),
            int(dut.cfg_ad_write_delay.value),
        )
        self.rng = random.Random(seed)
        self.cycle = 0
        self.release_cycle = None

        # Stimulus
        self.engine_queue = deque()
        self.engine_current = None
        self.engine_start = None
        self.engine_gap = 0  # idle cycles between an engine accept and the next operation
        self.engine_next = 0
        self.maint_queue = {port: [] for port in PORTS}
        self.maint_current = {port: None for port in PORTS}
        self.maint_start = {port: None for port in PORTS}
        self.search = lambda cycle: 0
        self.search_extra = set()
        self.hit_bit = lambda cycle: self.rng.getrandbits(1)
        self.inject = Inject()
        self.inject_after_accept = None  # callable(accept) -> Inject or None
        self.pending_inject = None
        self.bank_map = [{"assigned": 1, "table_id": 0, "rank": 0} for _ in range(self.cfg.num_banks)]
        self.accept_hooks = []  # callables(accept)
        self.pending_upsets = []
        self.clear_cycles = set()
        # The testbench plays the command unit: a set squash is cleared this
        # many cycles after it is first seen, or never when None.
        self.auto_clear = lambda: 1
        self.squash_seen = False

        # Logs
        self.search_through = []
        self.widths_seen = []  # entry width of every bank's table, as driven in each cycle
        self.hit_bits = []
        self.inject_seen = []
        self.accepts = []
        self.waits = []
        self.bank_writes = []
        self.ad_writes = []
        self.hit_ops = []
        self.responses = []
        self.shadow_errors = []
        self.shadow_fixes = []
        self.upsets = []
        self.clears = []
        self.squash = []
        self.inject_pulses = {kind: [] for kind in INJECT_KINDS}
        self.counts = []
        self.search_seq = []
        self.init_done_cycle = None
        self.last_activity = 0

    # CLOCK AND RESET
    async def start(self, reset_cycles=3):
        self.dut.rst_n.value = 0
        cocotb.start_soon(Clock(self.dut.clk, 10, unit="ns").start(start_high=False))
        await self.reset(reset_cycles)

    async def reset(self, cycles=3):
        for _ in range(cycles):
            await self.step(reset=0)
        self.release_cycle = self.cycle + 1
        await self.step(reset=1)

    # ONE CYCLE
    async def step(self, reset=None):
        await FallingEdge(self.dut.clk)
        self.cycle += 1
        if reset is not None:
            self.dut.rst_n.value = reset
        self.drive()
        await ReadOnly()
        self.sample()

    async def run(self, cycles):
        for _ in range(cycles):
            await self.step()

    def busy(self):
        return (
            self.engine_current is not None
            or self.engine_queue
            or any(self.maint_current[port] is not None or self.maint_queue[port] for port in PORTS)
        )

    async def drain(self, quiet=40, limit=20000):
        """Run until every request is served and the outputs have been quiet."""
        start = self.cycle
        while self.busy() or self.cycle - self.last_activity < quiet:
            assert self.cycle - start < limit, f"writer still busy after {limit} cycles"
            await self.step()

    # REQUESTS
    def send(self, *ops):
        self.engine_queue.extend(ops)

    def clear_squash(self, cycle=None):
        """Pulse the squash clear in a cycle, by default the next one."""
        self.clear_cycles.add(self.cycle + 1 if cycle is None else cycle)

    def request(self, port, slot, earliest=0, poison=0):
        self.maint_queue[port].append(Request(earliest, slot, poison))
        self.maint_queue[port].sort(key=lambda request: request.earliest)

    # SHADOW BACKDOOR
    # Flat row f is held in shadow RAM f % 4 at address f / 4.
    def shadow_word(self, slot):
        flat = self.cfg.flat(slot)
        lane = self.dut.u_writer.u_commit.u_shadow.g_lane[flat % MAX_GROUP]
        return lane.u_ram.g_flops.mem[flat // MAX_GROUP]

    def shadow_code(self, slot):
        word = self.shadow_word(slot)
        assert len(word) == self.cfg.shadow_code_w, f"shadow word is {len(word)} bits, expected {self.cfg.shadow_code_w}"
        return self.value(word, f"shadow word {describe_slot(self.cfg, slot)}")

    def upset(self, slot, bit):
        """Flip one stored bit of a shadow word in the next cycle, as a soft error would.

        The model applies upsets in order with the accepted requests, so an
        upset must only be planted while the writer is idle."""
        assert INJECT_BITS <= bit < self.cfg.shadow_code_w, f"upset bit {bit} overlaps the injected bits"
        self.pending_upsets.append((slot, bit))

    # DRIVE
    def drive(self):
        dut = self.dut
        cfg = self.cfg
        cycle = self.cycle
        in_reset = self.release_cycle is None or cycle < self.release_cycle

        for slot, bit in self.pending_upsets:
            self.shadow_word(slot).value = self.shadow_code(slot) ^ (1 << bit)
            self.upsets.append((cycle, slot))
        self.pending_upsets = []

        if self.engine_current is None and self.engine_queue and not in_reset and cycle >= self.engine_next:
            self.engine_current = self.engine_queue.popleft()
            self.engine_start = cycle
        dut.cmd_writer_op_valid.value = int(self.engine_current is not None)
        if self.engine_current is not None:
            dut.cmd_writer_op.value = pack(cfg.op_fields, self.engine_current.fields(cfg))

        for port in PORTS:
            valid_name, _, slot_name = PORT_SIGNALS[port]
            queue = self.maint_queue[port]
            if self.maint_current[port] is None and queue and queue[0].earliest <= cycle and not in_reset:
                self.maint_current[port] = queue.pop(0)
                self.maint_start[port] = cycle
            current = self.maint_current[port]
            getattr(dut, valid_name).value = int(current is not None)
            if current is not None:
                getattr(dut, slot_name).value = current.slot
            if port == "adram":
                dut.adram_writer_refresh_poison.value = current.poison if current is not None else 0

        search = 0 if in_reset else int(bool(self.search(cycle)) or cycle in self.search_extra)
        dut.keybld_writer_search_valid_q5.value = search
        previous = self.search_through[-1] if self.search_through else 0
        self.search_through.append(previous + search)

        hit = self.hit_bit(cycle)
        dut.csr_writer_hit_bit.value = hit
        self.hit_bits.append(hit)

        # The testbench plays the register unit: a field is set after an
        # accept and cleared after the writer reports it used.
        if self.pending_inject is not None:
            for kind in INJECT_KINDS:
                value = getattr(self.pending_inject, kind)
                if value and not getattr(self.inject, kind):
                    setattr(self.inject, kind, value)
            self.pending_inject = None
        dut.csr_writer_inject_ad.value = self.inject.ad
        dut.csr_writer_inject_shadow.value = self.inject.shadow
        dut.csr_writer_inject_parity.value = self.inject.parity
        self.inject_seen.append(replace(self.inject))

        dut.bankmap_writer_map.value = cfg.pack_map(self.bank_map)
        self.widths_seen.append(tuple(TABLE_WIDTH_LOG2[entry["table_id"]] if entry["assigned"] else 0
                                      for entry in self.bank_map))

        clear = int(not in_reset and cycle in self.clear_cycles)
        self.clear_cycles.discard(cycle)
        dut.cmd_writer_squash_clear.value = clear
        if clear:
            self.clears.append(cycle)

    # SAMPLE
    def word(self, handle, name, fields):
        """Unpack a struct whose first field is an enable that guards the rest."""
        value = handle.value
        if value.is_resolvable:
            return unpack(fields, value.to_unsigned())
        text = str(value)
        assert text[0] in "01", f"cycle {self.cycle}: {name} enable unknown"
        assert text[0] == "0", f"cycle {self.cycle}: {name} enabled with unknown fields ({text})"
        return {"en": 0}

    def bit(self, handle, name):
        value = handle.value
        assert value.is_resolvable, f"cycle {self.cycle}: {name} unknown"
        return int(value)

    def sample(self):
        dut = self.dut
        cfg = self.cfg
        cycle = self.cycle
        in_reset = self.release_cycle is None or cycle < self.release_cycle
        accepted = None

        if self.engine_current is not None and self.bit(dut.writer_cmd_op_ready, "op ready"):
            accepted = Accept(cycle, "engine", op=self.engine_current)
            self.waits.append(("engine", self.engine_start, cycle))
            self.engine_current = None
            self.engine_next = cycle + 1 + self.engine_gap
        for port in PORTS:
            _, ready_name, _ = PORT_SIGNALS[port]
            ready = self.bit(getattr(dut, ready_name), ready_name)
            if self.maint_current[port] is not None and ready:
                assert accepted is None, f"cycle {cycle}: two requests accepted"
                accepted = Accept(cycle, port, slot=self.maint_current[port].slot,
                                  bank_map=[dict(entry) for entry in self.bank_map],
                                  poison=self.maint_current[port].poison)
                self.waits.append((port, self.maint_start[port], cycle))
                self.maint_current[port] = None
        if accepted is not None:
            self.accepts.append(accepted)
            self.last_activity = cycle
            for hook in self.accept_hooks:
                hook(accepted)
            if self.inject_after_accept is not None:
                self.pending_inject = self.inject_after_accept(accepted)

        if in_reset:
            for name in ["writer_cmd_resp_valid", "writer_init_done", "writer_csr_shadow_err",
                         "writer_csr_shadow_fixed"]:
                value = getattr(dut, name).value
                assert not value.is_resolvable or int(value) == 0, f"cycle {cycle}: {name} high in reset"
            self.counts.append(None)
            self.search_seq.append(None)
            self.squash.append(0)
            self.squash_seen = False
            return

        squash = self.bit(dut.writer_cmd_squash, "squash")
        self.squash.append(squash)
        if squash and not self.squash_seen and self.auto_clear is not None:
            self.clear_squash(cycle + self.auto_clear())
        self.squash_seen = bool(squash)

        bank_write = self.word(dut.writer_bank_write, "bank write", cfg.bank_write_fields)
        if bank_write["en"]:
            bank_write["x"] = cfg.unpack_lanes(bank_write["x"])
            bank_write["y"] = cfg.unpack_lanes(bank_write["y"])
            bank_write["valid"] = [(bank_write["valid"] >> lane) & 1 for lane in range(MAX_GROUP)]
            self.bank_writes.append(Event(cycle, bank_write))
            self.last_activity = cycle
        ad_write = self.word(dut.writer_adram_write, "AD write", cfg.ad_write_fields)
        if ad_write["en"]:
            self.ad_writes.append(Event(cycle, ad_write))
            self.last_activity = cycle
        hit_op = unpack(cfg.hit_op_fields, self.value(dut.writer_csr_hit_op, "hit op"))
        if hit_op["op"]:
            self.hit_ops.append(Event(cycle, hit_op))
            self.last_activity = cycle
        if self.bit(dut.writer_cmd_resp_valid, "response valid"):
            self.responses.append(Event(cycle, unpack(cfg.resp_fields, self.value(dut.writer_cmd_resp, "response"))))
            self.last_activity = cycle
        if self.bit(dut.writer_csr_shadow_err, "shadow error"):
            self.shadow_errors.append(Event(cycle, {"slot": self.value(dut.writer_csr_shadow_err_slot, "error slot")}))
            self.last_activity = cycle
        if self.bit(dut.writer_csr_shadow_fixed, "shadow fixed"):
            self.shadow_fixes.append(Event(cycle))
            self.last_activity = cycle
        used = self.value(dut.writer_csr_inject_used, "inject used")
        for index, kind in enumerate(INJECT_KINDS):
            if (used >> index) & 1:
                self.inject_pulses[kind].append(Event(cycle))
                setattr(self.inject, kind, 0)

        count_word = self.value(dut.writer_valid_count, "valid count")
        count_w = cfg.row_idx_w + 1
        self.counts.append([(count_word >> (bank * count_w)) & ((1 << count_w) - 1) for bank in range(cfg.num_banks)])
        self.search_seq.append(self.value(dut.writer_cmd_search_seq, "search seq"))
        if self.init_done_cycle is None and self.bit(dut.writer_init_done, "init done"):
            self.init_done_cycle = cycle

    def value(self, handle, name):
        value = handle.value
        assert value.is_resolvable, f"cycle {self.cycle}: {name} unknown ({value})"
        return value.to_unsigned() if isinstance(value, LogicArray) else int(value)

    # CHECK
    def searches(self, cycle):
        """Searches counted up to and including a cycle."""
        return self.search_through[cycle - 1]

    def check(self, log=None):
        """Replay the accepted requests through the model and compare every event."""
        cfg = self.cfg
        delay = cfg.ad_write_delay
        model = WriterModel(cfg)
        failures = []

        def fail(text):
            failures.append(text)

        # Initialization
        init_writes = self.bank_writes[: cfg.num_quads]
        later_writes = self.bank_writes[cfg.num_quads:]
        if self.init_done_cycle is None:
            fail("init done never rose")
        else:
            length = self.init_done_cycle - self.release_cycle
            if length > INIT_LIMIT or length > cfg.num_quads + 2:
                fail(f"initialization took {length} cycles for {cfg.num_quads} quads")
        quads = []
        for event in init_writes:
            write = event.value
            quads.append(cfg.flat(write["slot"]) // MAX_GROUP)
            if write["width_log2"] != 2 or any(write["valid"]) or any(write["x"]) or any(write["y"]):
                fail(f"cycle {event.cycle}: initialization write is not a cleared quad: {write}")
            if self.init_done_cycle is not None and event.cycle > self.init_done_cycle:
                fail(f"cycle {event.cycle}: initialization write after init done")
        if sorted(quads) != list(range(cfg.num_quads)):
            fail(f"initialization wrote {len(quads)} quads, not each of the {cfg.num_quads} once")
        for accept in self.accepts:
            if self.init_done_cycle is None or accept.cycle < self.init_done_cycle:
                fail(f"cycle {accept.cycle}: {accept.source} request served before init done")

        # Search count output
        for cycle in range(self.release_cycle + 1, self.cycle + 1):
            seq = self.search_seq[cycle - 1]
            if seq is not None and seq != self.searches(cycle - 1) % (1 << SEQ_W):
                fail(f"cycle {cycle}: search count {seq}, expected {self.searches(cycle - 1)}")
                break

        streams = {
            "bank write": deque(later_writes),
            "AD write": deque(self.ad_writes),
            "hit op": deque(self.hit_ops),
            "response": deque(self.responses),
            "shadow error": deque(self.shadow_errors),
            "shadow fixed": deque(self.shadow_fixes),
        }
        for kind in INJECT_KINDS:
            streams[f"{kind} inject pulse"] = deque(self.inject_pulses[kind])

        def take(name, tag):
            if not streams[name]:
                fail(f"{tag}: no {name} seen")
                return None
            return streams[name].popleft()

        def head(name):
            return streams[name][0].cycle if streams[name] else None

        def commit_of(op, preview, engine):
            """Commit cycle of an operation, from the first event it must make."""
            marks = []
            if preview.bank_write is not None:
                marks.append(head("bank write"))
            if engine and (op.kind != SOP_HIT_QUERY or preview.status == SOP_SKIPPED):
                marks.append(head("response"))
            if preview.shadow_err is not None:
                marks.append(head("shadow error"))
            if preview.fixed:
                marks.append(head("shadow fixed"))
            cycle = next((mark - 1 for mark in marks if mark is not None), None)
            if cycle is None and preview.ad_write is not None and head("AD write") is not None:
                cycle = head("AD write") - 1 - delay
            if cycle is None and preview.hit_op is not None and head("hit op") is not None:
                cycle = head("hit op") - 1 - delay
            return cycle

        last_stamp = None
        last_commit = None
        self.effect_cycles = []
        self.timeline = []  # accept, operation, commit cycle, effects
        self.latencies = []
        upsets = deque(self.upsets)
        clears = deque(self.clears)
        for index, accept in enumerate(self.accepts):
            if failures and len(failures) > 20:
                break
            while upsets and upsets[0][0] <= accept.cycle:
                model.upset(upsets.popleft()[1])
            engine = accept.source == "engine"
            if engine:
                op = accept.op
            elif accept.source == "scrub_fix":
                op = Op(SOP_SHADOW_FIX, dst=accept.slot, src=accept.slot)
            else:
                op = model.refresh_op(accept.slot, accept.bank_map,
                                      accept.poison if accept.source == "adram" else 1)
            tag = f"op {index} {op.describe(cfg)} from {accept.source} accepted in cycle {accept.cycle}"
            if log is not None:
                log(tag)

            # A clear counts for commits after its cycle, and an engine
            # operation commits in the cycle before its answer.
            if engine and head("response") is not None:
                while clears and clears[0] < head("response") - 1:
                    clears.popleft()
                    model.squash = False

            # Injection fields are read in the commit cycle. An operation with
            # nothing to see writes nothing, so it uses none.
            # The entry widths of the lost marks are read in the decode stage,
            # the cycle before the commit.
            commit = commit_of(op, model.preview(op, self.widths_seen[accept.cycle - 1], engine), engine)
            inject = self.inject_seen[commit - 1] if commit is not None else Inject()
            widths = self.widths_seen[commit - 2] if commit is not None else self.widths_seen[accept.cycle - 1]
            effects = model.execute(op, inject, widths, engine)
            if effects.squash_set:
                # The set wins over a clear in the same cycle
                while clears and commit is not None and clears[0] <= commit:
                    clears.popleft()
            if commit is not None:
                if commit <= accept.cycle:
                    fail(f"{tag}: commits in cycle {commit}, not after its accept")
                if last_commit is not None and commit <= last_commit:
                    fail(f"{tag}: commits in cycle {commit}, not after the one before ({last_commit})")
                last_commit = commit
                self.latencies.append((op.kind, commit - accept.cycle))
                tag += f", commit in cycle {commit}"
            effect_cycle = commit + 1 if commit is not None else None
            bank_cycle = None

            def at(name, event, cycle):
                if cycle is not None and event.cycle != cycle:
                    fail(f"{tag}: {name} in cycle {event.cycle}, expected {cycle}")

            if effects.bank_write is not None:
                event = take("bank write", tag)
                if event is not None:
                    bank_cycle = event.cycle
                    at("bank write", event, effect_cycle)
                    seen = event.value
                    expected = effects.bank_write
                    rows = 1 << expected["width_log2"]
                    for name in ["slot", "width_log2", "parity_invert"]:
                        if seen[name] != expected[name]:
                            fail(f"{tag}: bank write {name} {seen[name]}, expected {expected[name]}")
                    for name in ["valid", "x", "y"]:
                        if seen[name][:rows] != expected[name]:
                            fail(f"{tag}: bank write {name} {seen[name][:rows]}, expected {expected[name]}")

            hit_event = None
            if effects.hit_op is not None:
                hit_event = take("hit op", tag)
                if hit_event is not None:
                    at("hit op", hit_event, effect_cycle and effect_cycle + delay)
                    seen = hit_event.value
                    expected = effects.hit_op
                    names = ["op", "dst"] + (["src"] if expected["op"] == HIT_MERGE else []) + (
                        ["clear"] if expected["op"] == HIT_QUERY else [])
                    for name in names:
                        if seen[name] != expected[name]:
                            fail(f"{tag}: hit op {name} {seen[name]}, expected {expected[name]}")

            if effects.ad_write is not None:
                event = take("AD write", tag)
                if event is not None:
                    at("AD write", event, effect_cycle and effect_cycle + delay)
                    for name in ["slot", "data", "poison", "inject_flips"]:
                        if event.value[name] != effects.ad_write[name]:
                            fail(f"{tag}: AD write {name} {event.value[name]}, expected {effects.ad_write[name]}")

            if effects.respond:
                event = take("response", tag)
                if event is not None:
                    seen = event.value
                    if seen["status"] != effects.status:
                        fail(f"{tag}: status {seen['status']}, expected {effects.status}")
                    if seen["owner"] != effects.owner:
                        fail(f"{tag}: owner {seen['owner']}, expected {effects.owner}")
                    if seen["moved"] != effects.moved:
                        fail(f"{tag}: moved {seen['moved']}, expected {effects.moved}")
                    if effects.status == SOP_SHADOW_ERR and seen["err_slot"] != effects.err_slot:
                        fail(f"{tag}: error slot {describe_slot(cfg, seen['err_slot'])}, "
                             f"expected {describe_slot(cfg, effects.err_slot)}")
                    if op.kind == SOP_HIT_QUERY and effects.status != SOP_SKIPPED:
                        if hit_event is not None:
                            if seen["hit"] != self.hit_bits[hit_event.cycle - 1]:
                                fail(f"{tag}: hit {seen['hit']}, the hit bit was {self.hit_bits[hit_event.cycle - 1]}")
                            if event.cycle <= hit_event.cycle:
                                fail(f"{tag}: response in cycle {event.cycle} before its hit op")
                    else:
                        at("response", event, effect_cycle)
                    stamp = seen["stamp"]
                    if effect_cycle is not None:
                        expected_stamp = self.searches(effect_cycle) % (1 << SEQ_W)
                        if stamp != expected_stamp:
                            fail(f"{tag}: stamp {stamp}, expected {expected_stamp} (searches through cycle {effect_cycle})")
                    if last_stamp is not None and stamp < last_stamp:
                        fail(f"{tag}: stamp {stamp} below the previous {last_stamp}")
                    last_stamp = stamp

            if effects.shadow_err is not None:
                event = take("shadow error", tag)
                if event is not None:
                    at("shadow error", event, effect_cycle)
                    if event.value["slot"] != effects.shadow_err:
                        fail(f"{tag}: shadow error slot {describe_slot(cfg, event.value['slot'])}, "
                             f"expected {describe_slot(cfg, effects.shadow_err)}")

            if effects.fixed:
                event = take("shadow fixed", tag)
                if event is not None:
                    at("shadow fixed", event, effect_cycle)

            for kind in INJECT_KINDS:
                if kind in effects.inject_used:
                    event = take(f"{kind} inject pulse", tag)
                    if event is not None:
                        at(f"{kind} injection use", event, commit)

            if bank_cycle is not None and bank_cycle < len(self.counts):
                seen = self.counts[bank_cycle]
                expected = model.valid_counts()
                if seen != expected:
                    fail(f"{tag}: valid counts {seen} after the bank write, expected {expected}")
            self.effect_cycles.append((op.kind, effect_cycle, bank_cycle))
            self.timeline.append((accept, op, commit, effects))

        for name, stream in streams.items():
            if stream:
                fail(f"{len(stream)} unexpected {name} events, first in cycle {stream[0].cycle}: {stream[0].value}")
        if self.counts and self.counts[-1] is not None and self.counts[-1] != model.valid_counts():
            fail(f"final valid counts {self.counts[-1]}, expected {model.valid_counts()}")

        self.check_arbiter(fail)
        self.model = model
        assert not failures, "\n".join(failures[:20])

    def check_arbiter(self, fail):
        """Turns outside a command, one repair in PACE_OPS engine operations inside one."""
        end = self.cycle + 1
        engine_at = [0] * (end + 1)
        repair_at = [0] * (end + 1)
        for accept in self.accepts:
            if accept.source == "engine":
                engine_at[accept.cycle] = 1
            else:
                repair_at[accept.cycle] = 1

        def paced(cycle):
            return any(engine_at[max(0, cycle - PACE_WINDOW):cycle])

        def count(marks, start, stop):
            return sum(marks[start:stop])

        self.most_passed = {"engine": 0, "maintenance": 0}
        self.paced_spacing = []
        waiting = [0] * (end + 1)
        for source, start, stop in self.waits:
            if source == "engine":
                passed = count(repair_at, start, stop)
                paced_passed = sum(1 for cycle in range(start, stop) if repair_at[cycle] and paced(cycle))
                self.most_passed["engine"] = max(self.most_passed["engine"], passed)
                if passed > len(PORTS) or paced_passed > 1:
                    fail(f"engine request raised in cycle {start} waited for {passed} repairs, "
                         f"{paced_passed} of them paced")
                continue
            passed = count(engine_at, start, stop)
            others = count(repair_at, start, stop)
            self.most_passed["maintenance"] = max(self.most_passed["maintenance"], passed)
            if passed > PACE_OPS * (1 + others):
                fail(f"{source} request raised in cycle {start} waited for {passed} engine operations "
                     f"and {others} other repairs")
            for cycle in range(start, stop + 1):
                waiting[cycle] = 1

        # Repair side as a whole, and the spacing of paced repairs
        passed = 0
        last_repair = None
        for cycle in range(end + 1):
            if repair_at[cycle]:
                if paced(cycle) and last_repair is not None:
                    spacing = count(engine_at, last_repair + 1, cycle)
                    self.paced_spacing.append(spacing)
                    if spacing < PACE_OPS:
                        fail(f"cycle {cycle}: paced repair only {spacing} engine operations after the last")
                last_repair = cycle
                passed = 0
            elif not waiting[cycle]:
                passed = 0
            elif engine_at[cycle]:
                passed += 1
                if passed > PACE_OPS:
                    fail(f"cycle {cycle}: a repair has waited for {passed} engine operations")
