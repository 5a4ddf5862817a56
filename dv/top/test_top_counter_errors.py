from collections import deque

import cocotb
from cocotb.triggers import ClockCycles

from test_top_counter_regs import (
    ACL,
    CAUSE_COUNTER,
    CNT_ERR_CNT,
    CNT_ERR_SLOT,
    CNT_STATUS,
    DONE,
    ERROR,
    INJECT_COPY1,
    INJECT_COPY2,
    INJECT_COUNTER_FLIPS,
    KIND_NAMES,
    READ,
    READ_CLEAR,
    ROUTE,
    started,
)
from solmodel import Reg
import tcam_coverage as coverage

COPIES = {"copy1": INJECT_COPY1, "copy2": INJECT_COPY2, "both": INJECT_COPY1 | INJECT_COPY2}
CASES = [(flips, copies) for flips in (1, 2) for copies in COPIES]

# Entry 0 is hit in every cycle of a stream, so that neither kind has a free
# cycle for its refresh walk. The targets are the other entries.
BACKGROUND = 0
TARGETS = [1, 2, 3, 4, 5, 6, 7]
SETTLE = 32  # cycles for a lookup to reach its counter update
SPACING = 20  # cycles between two lookups of one target, beyond any update pipeline


def inject_value(flips, copies):
    return flips << INJECT_COUNTER_FLIPS | COPIES[copies]


def restarts(flips, copies):
    return flips == 2 and copies == "both"


class Stream:
    """A lookup in every cycle on the background entry, with aimed lookups slipped in."""

    def __init__(self, bench):
        self.bench = bench
        self.rng = bench.env.rng
        self.aimed = deque()
        self.running = False
        self.first = None

    def next_request(self):
        if not self.running:
            return None
        entry = self.aimed.popleft() if self.aimed else BACKGROUND
        return self.bench.header(entry), self.bench.tuser(self.bench.length(self.rng))

    async def start(self):
        env = self.bench.env
        self.running = True
        self.first = env.req_count
        env.start_traffic(self.next_request)
        await ClockCycles(env.dut.clk, SETTLE)

    async def aim(self, entry):
        """One lookup of the entry, then enough cycles for its update to be written."""
        self.aimed.append(entry)
        await ClockCycles(self.bench.env.dut.clk, SPACING)

    async def stop(self):
        self.running = False
        await self.bench.env.quiet()

    def gaps(self, first, last):
        """Cycles without a lookup between two lookup indices of the stream."""
        cycles = [record.cycle for record in self.bench.env.lookups[first:last + 1]]
        return sum(later - earlier - 1 for earlier, later in zip(cycles, cycles[1:]))


class ErrorLog:
    """CNT_ERR_CNT, CNT_ERR_SLOT and cause 6 as the restarts so far leave them."""

    def __init__(self, bench):
        self.bench = bench
        self.count = 0
        self.slot = 0

    def restarted(self, kind, counter_id, lookup_index):
        """The counter counts again from this lookup, and the model is told so."""
        bench = self.bench
        self.count += 1
        self.slot = 1 << 31 | kind << 16 | bench.index(counter_id)
        bench.restart(kind, counter_id, lookup_index)
        bench.model_restart(kind, counter_id, lookup_index)
        bench.model_error(kind, counter_id)

    async def check(self, what):
        bench = self.bench
        await bench.expect(CNT_ERR_CNT, self.count, f"CNT_ERR_CNT {what}")
        await bench.expect(CNT_ERR_SLOT, self.slot, f"CNT_ERR_SLOT {what}")
        cause = 1 << CAUSE_COUNTER if self.count else 0
        await bench.expect(Reg.IRQ_STATUS, cause, f"IRQ_STATUS {what}")


async def prime(bench, entry, count=3):
    """Give the entry's counters some counts, so that a restart shows."""
    bench.burst([entry] * count, bench.env.rng)
    await bench.env.quiet()


async def arm(bench, kind, counter_id, flips, copies):
    await bench.select(kind, counter_id)
    await bench.expect_write(Reg.ERR_INJECT, inject_value(flips, copies), 0)


async def expect_used(bench, copies):
    """[6:5] has cleared itself and [8:7] stay, then disarm."""
    await bench.expect(Reg.ERR_INJECT, COPIES[copies], "ERR_INJECT after its counter write")
    await bench.expect_write(Reg.ERR_INJECT, 0, 0)


def label(kind, counter_id, flips, copies):
    return f"{KIND_NAMES[kind]} counter 0x{counter_id:03x}, {flips} code bits in {copies}"


# TESTS


@cocotb.test(timeout_time=1500, timeout_unit="us")
async def counter_errors_under_traffic(dut):
    """One and two code-bit errors in either copy and both, planted and found by updates."""
    env, bench = await started(dut, 101)
    errors = ErrorLog(bench)
    stream = Stream(bench)

    for number, (flips, copies) in enumerate(CASES):
        kind = number % 2
        entry = TARGETS[number]
        counter_id = bench.ids(entry)[kind]
        what = label(kind, counter_id, flips, copies)
        await prime(bench, entry)

        await stream.start()
        await arm(bench, kind, counter_id, flips, copies)
        await ClockCycles(dut.clk, SETTLE)
        mark = env.req_count
        for _ in range(5):
            await stream.aim(entry)
        await ClockCycles(dut.clk, SETTLE)
        await stream.stop()
        await expect_used(bench, copies)

        hits = bench.lookups_of(kind, counter_id, mark)
        if len(hits) != 5:
            env.error(f"{what}: {len(hits)} aimed lookups counted, expected 5")
            env.raise_errors()
        gaps = stream.gaps(stream.first, hits[0])
        if gaps:
            env.error(f"{what}: the stream left {gaps} cycles without a lookup before the first aimed one, "
                      "where the walk could take the armed field")
        if restarts(flips, copies):
            # The first aimed update writes the bad word and the second one
            # finds it, so the counter holds the lookups from the second on
            errors.restarted(kind, counter_id, hits[1])
        env.model.counter_inject_open = False
        await bench.read_counter(kind, counter_id)
        await errors.check(f"after {what}")
        await bench.read_all()
        coverage.counter_error("update", copies, flips)
    await env.finish()


@cocotb.test(timeout_time=2000, timeout_unit="us")
async def counter_errors_of_idle_counters(dut):
    """Errors planted and found by the refresh walk: corrected silently, or counted and restarted."""
    env, bench = await started(dut, 102)
    errors = ErrorLog(bench)
    walk_bound = bench.walk_cycles

    for number, (flips, copies) in enumerate(CASES):
        kind = (number + 1) % 2
        entry = TARGETS[number]
        counter_id = bench.ids(entry)[kind]
        what = label(kind, counter_id, flips, copies)
        await prime(bench, entry)
        await bench.read_counter(kind, counter_id)

        await arm(bench, kind, counter_id, flips, copies)
        armed = env.cycle
        while True:
            seen, _ = await env.read(Reg.ERR_INJECT)
            if seen == COPIES[copies]:
                break
            if env.cycle - armed > walk_bound:
                env.error(f"{what}: ERR_INJECT 0x{seen:03x} {env.cycle - armed} cycles after arming, "
                          "the walk has not written the counter")
                env.raise_errors()
        used = env.cycle - armed

        if restarts(flips, copies):
            while True:
                count, _ = await env.read(CNT_ERR_CNT)
                if count != errors.count:
                    break
                if env.cycle - armed > used + walk_bound:
                    env.error(f"{what}: no restart {env.cycle - armed} cycles after arming")
                    env.raise_errors()
            errors.restarted(kind, counter_id, env.req_count)
        else:
            # Let the walk come round at least once more, so that a host read
            # of the second copy shows whether the word was written back
            await ClockCycles(dut.clk, walk_bound)
        env.log.info("%s: written by the walk %d cycles after arming", what, used)
        env.model.counter_inject_open = False
        await expect_used(bench, copies)
        await errors.check(f"after {what}")
        await bench.read_counter(kind, counter_id)

        await prime(bench, entry, 2)
        await bench.read_counter(kind, counter_id)
        await bench.read_all()
        coverage.counter_error("walk", copies, flips)
    await env.finish()


@cocotb.test(timeout_time=1500, timeout_unit="us")
async def counter_errors_seen_by_host_reads(dut):
    """A host read of a bad second copy reports an error and clears nothing, until an update rewrites the word."""
    env, bench = await started(dut, 103)
    errors = ErrorLog(bench)
    stream = Stream(bench)
    background = bench.ids(BACKGROUND)
    cases = [(2, "copy2"), (2, "both"), (1, "copy2"), (2, "copy1"), (1, "both"), (1, "copy1")]

    for number, (flips, copies) in enumerate(cases):
        kind = number % 2
        entry = TARGETS[number]
        counter_id = bench.ids(entry)[kind]
        what = label(kind, counter_id, flips, copies)
        second_bad = flips == 2 and copies != "copy1"
        await prime(bench, entry)

        # The walk has no free cycle, so only the aimed update writes the counter
        await stream.start()
        await arm(bench, kind, counter_id, flips, copies)
        await ClockCycles(dut.clk, SETTLE)
        mark = env.req_count
        await stream.aim(entry)
        await ClockCycles(dut.clk, SETTLE)
        await bench.expect(Reg.ERR_INJECT, COPIES[copies], f"ERR_INJECT after the update of {what}")

        for bits in (READ, READ_CLEAR, READ):
            await bench.read_counter(kind, counter_id, bits, error=second_bad)
            await bench.expect(CNT_STATUS, DONE | (ERROR if second_bad else 0), f"CNT_STATUS after a read of {what}")

        # The next command clears the error bit
        await bench.read_counter(1 - kind, background[1 - kind])
        await bench.expect(CNT_STATUS, DONE, "CNT_STATUS after the next command")

        await stream.aim(entry)
        await ClockCycles(dut.clk, SETTLE)
        if restarts(flips, copies):
            hits = bench.lookups_of(kind, counter_id, mark)
            if len(hits) != 2:
                env.error(f"{what}: {len(hits)} aimed lookups counted, expected 2")
                env.raise_errors()
            errors.restarted(kind, counter_id, hits[1])
        env.model.counter_inject_open = False
        await bench.read_counter(kind, counter_id)
        await bench.read_counter(kind, background[kind])
        await bench.read_counter(kind, counter_id, READ_CLEAR)
        await stream.stop()

        await expect_used(bench, copies)
        await errors.check(f"after {what}")
        await bench.read_all()
        coverage.counter_error("host_read", copies, flips)
    await env.finish()


@cocotb.test(timeout_time=1000, timeout_unit="us")
async def counter_errors_back_to_back(dut):
    """A planted error under updates of one counter in consecutive cycles."""
    env, bench = await started(dut, 104)
    errors = ErrorLog(bench)
    stream = Stream(bench)
    cases = [(ROUTE, 2, "both"), (ACL, 2, "both"), (ROUTE, 1, "copy1"), (ACL, 2, "copy2")]

    for number, (kind, flips, copies) in enumerate(cases):
        entry = TARGETS[number]
        counter_id = bench.ids(entry)[kind]
        what = label(kind, counter_id, flips, copies)
        await prime(bench, entry)

        await stream.start()
        await arm(bench, kind, counter_id, flips, copies)
        await ClockCycles(dut.clk, SETTLE)
        mark = env.req_count
        stream.aimed.extend([entry] * 4)
        await ClockCycles(dut.clk, SPACING)
        for _ in range(2):
            await stream.aim(entry)
        await ClockCycles(dut.clk, SETTLE)
        await stream.stop()
        await expect_used(bench, copies)

        hits = bench.lookups_of(kind, counter_id, mark)
        cycles = [env.lookups[index].cycle for index in hits]
        if len(hits) != 6 or cycles[:4] != list(range(cycles[0], cycles[0] + 4)):
            env.error(f"{what}: aimed lookups in cycles {cycles}, expected four consecutive ones and two more")
            env.raise_errors()

        # The specification does not say whether an update right behind
        # another one of its counter reads the word just written, with the
        # planted error, or the sum in flight. So a double error in both
        # copies may restart the counter at any later aimed lookup, or be
        # overwritten unseen. Other cases must stay exact either way.
        count, _ = await env.read(CNT_ERR_CNT)
        found = (count - errors.count) & 0xFFFFFFFF
        if found not in ((0, 1) if restarts(flips, copies) else (0,)):
            env.error(f"{what}: CNT_ERR_CNT went up by {found}")
            env.raise_errors()
        await bench.select(kind, counter_id)
        op = await bench.issue(READ)
        while True:
            status, _ = await env.read(CNT_STATUS)
            if not status & 1:
                break
        boundary, _ = await env.read(Reg.CNT_BOUNDARY)
        words = []
        for addr in (Reg.CNT_PKT_LO, Reg.CNT_PKT_HI, Reg.CNT_BYTE_LO, Reg.CNT_BYTE_HI):
            value, _ = await env.read(addr)
            words.append(value)
        seen = (words[0] | (words[1] & 0xFF) << 32, words[2] | (words[3] & 0xFFFFFF) << 32)
        if found:
            options = {}
            for start in hits[1:]:
                bench.restart(kind, counter_id, start)
                options[bench.expected(kind, counter_id, boundary)] = start
            if seen not in options:
                env.error(f"{what}: read {seen[0]} packets and {seen[1]} bytes, expected a restart at one of "
                          f"the aimed lookups after the first: {sorted(options)}")
                env.raise_errors()
            errors.restarted(kind, counter_id, options[seen])
            env.log.info("%s: restarted at aimed lookup %d of 6", what, hits.index(options[seen]) + 1)
        else:
            env.log.info("%s: no restart", what)
        read = await bench.collect(op, READ)
        bench.check(read, kind, counter_id, what=what)
        env.model.counter_inject_open = False
        await errors.check(f"after {what}")
        await bench.read_all()
    await env.finish()
