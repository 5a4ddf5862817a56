import itertools

import cocotb

import csr_model as cm
from csr_bench import BenchError, CsrBench, PROFILE_BITS, RANGE_BITS, unpack_profile, unpack_stats_inject
from csr_model import HIT_CLEAR, HIT_MERGE, HIT_NONE, HIT_QUERY, HitOp, Slot, Winner

# Values restated for direct checks
PROFILE_NAMED_BITS = [0x1F1F1F0F, 0x1F, 0xFFFFF, 0xFFFFFF] + [0x3F3F3F3F] * 10 + [0, 0]
ALWAYS_UNMAPPED = [0x0028, 0x002C, 0x0050, 0x007C, 0x00C0, 0x00FC, 0x010C, 0x011C, 0x013C, 0x015C, 0x0188,
                   0x01FC,
                   0x0280, 0x03FC, 0x0800, 0x0FFC, 0x1200, 0x2000, 0x8000, 0xFFFC]
SWEEP = range(9)
STREAM_READS = 18


def counter_events():
    """(register address, event field, event value, count per event)"""
    events = []
    for table in range(cm.NUM_TABLES):
        events.append((cm.LOOKUP_CNT + 16 * table, "lookup", 1 << table, 1))
        events.append((cm.HIT_CNT + 16 * table, "hit", 1 << table, 1))
        events.append((cm.UPDATE_CNT + 16 * table, "update", 1 << table, 1))
    events += [
        (cm.AD_CORR_CNT, "ad_corrected", 3, 2),
        (cm.AD_UNCORR_CNT, "ad_uncorrectable", 3, 2),
        (cm.CMD_ERR_CNT, "cmd_error", 1, 1),
        (cm.SHADOW_ERR_CNT, "shadow_err", 1, 1),
        (cm.REFRESH_DROP_CNT, "refresh_drop", 1, 1),
        (cm.SCRUB_PASSES, "bank_pass", 1, 1),
        (cm.PARITY_ERR_CNT, "parity_err", 1, 1),
        (cm.CNT_ERR_CNT, "stats_uncorrectable", 3, 2),
    ]
    return events


def cause_events():
    """(cause bit, event field, event value)"""
    return [
        (cm.CAUSE_AD_CORRECTED, "ad_corrected", 1),
        (cm.CAUSE_AD_CORRECTED, "ad_corrected", 2),
        (cm.CAUSE_AD_UNCORRECTABLE, "ad_uncorrectable", 1),
        (cm.CAUSE_AD_UNCORRECTABLE, "ad_uncorrectable", 2),
        (cm.CAUSE_SHADOW_ERROR, "shadow_err", 1),
        (cm.CAUSE_CMD_ERROR, "cmd_error", 1),
        (cm.CAUSE_PARITY, "parity_err", 1),
        (cm.CAUSE_SHADOW_FIXED, "shadow_fixed", 1),
        (cm.CAUSE_CNT_UNCORRECTABLE, "stats_uncorrectable", 1),
        (cm.CAUSE_CNT_UNCORRECTABLE, "stats_uncorrectable", 2),
    ]


def source_fields(status):
    """The bank map, valid counts and table modes of a status"""
    return {"managed": status.managed, "frozen": status.frozen, "bank_map": list(status.bank_map),
            "valid_count": list(status.valid_count)}


def expect(what, seen, expected):
    if seen != expected:
        raise BenchError(f"{what}: seen {seen!r}, expected {expected!r}")


async def expect_read(bench, addr, expected, what=""):
    data, resp = await bench.read(addr)
    expect(what or f"read of 0x{addr:04x}", (data, resp), (expected, cm.OKAY))


def route(slot):
    return {"route_win": Winner(1, slot)}


def acl(slot):
    return {"acl_win": Winner(1, slot)}


def hit_op(op, dst, src=Slot(), clear=0):
    return {"hit_op": HitOp(op, clear, dst, src)}


def both(*parts):
    merged = {}
    for part in parts:
        merged.update(part)
    return merged


def flat_row(bench, slot):
    return slot.bank * bench.size.rows + slot.row


@cocotb.test(timeout_time=400, timeout_unit="us")
async def hit_ordering(dut):
    """Writer hit operations, lookup sets and HIT register clears meeting in one cycle."""
    bench = CsrBench(dut, seed=11)
    await bench.start()
    size = bench.size
    a = Slot(0, 5)
    b = Slot(size.banks - 1, size.rows - 3)
    c = Slot(size.banks // 2, 34)
    slots = (a, b, c)

    async def bits():
        return [await bench.hit_bit(slot) for slot in slots]

    async def start_from(values):
        await bench.apply(*[hit_op(HIT_CLEAR, slot) for slot in slots])
        sets = [route(slot) for slot, value in zip(slots, values) if value]
        if sets:
            await bench.apply(*sets)
        expect("start bits", await bits(), list(values))

    async def case(what, start, cycles, expected, queried=None):
        await start_from(start)
        seen = await bench.apply(*cycles)
        if queried is not None:
            expect(f"{what}: queried bits", seen, queried)
        expect(f"{what}: bits of a, b, c", await bits(), expected)

    # SETS
    await case("route set", (0, 0, 0), [route(a)], [1, 0, 0])
    await case("set seen by the next query", (0, 0, 0), [route(a), hit_op(HIT_QUERY, a)], [1, 0, 0], [None, 1])
    await case("route and ACL sets in one cycle", (0, 0, 0), [both(route(a), acl(b))], [1, 1, 0])
    await case("route and ACL sets of one slot", (0, 0, 0), [both(route(c), acl(c))], [0, 0, 1])
    await case("winner without hit", (0, 0, 0), [{"route_win": Winner(0, a), "acl_win": Winner(0, b)}], [0, 0, 0])
    await case("no operation with fields set", (1, 1, 0), [hit_op(HIT_NONE, a, b, clear=1)], [1, 1, 0])

    # MERGE
    await case("merge", (1, 0, 0), [hit_op(HIT_MERGE, b, a)], [0, 1, 0])
    await case("merge keeps the destination", (0, 1, 0), [hit_op(HIT_MERGE, b, a)], [0, 1, 0])
    await case("merge with a fresh set of the source", (0, 0, 0),
               [both(hit_op(HIT_MERGE, b, a), route(a))], [1, 0, 0])
    await case("merge of a set source with a fresh set of it", (1, 0, 0),
               [both(hit_op(HIT_MERGE, b, a), route(a))], [1, 1, 0])
    await case("merge with a fresh set of the destination", (0, 0, 0),
               [both(hit_op(HIT_MERGE, b, a), acl(b))], [0, 1, 0])
    await case("merge of a set source with a fresh set of the destination", (1, 0, 0),
               [both(hit_op(HIT_MERGE, b, a), acl(b))], [0, 1, 0])
    await case("merge with fresh sets of both", (0, 0, 0),
               [both(hit_op(HIT_MERGE, b, a), route(a), acl(b))], [1, 1, 0])
    await case("set then merge in the next cycle", (0, 0, 0), [route(a), hit_op(HIT_MERGE, b, a)], [0, 1, 0])
    await case("two merges in a row", (1, 0, 0), [hit_op(HIT_MERGE, b, a), hit_op(HIT_MERGE, c, b)], [0, 0, 1])
    await case("two merges with a fresh set of the first source", (0, 0, 0),
               [both(hit_op(HIT_MERGE, b, a), route(a)), hit_op(HIT_MERGE, c, b)], [1, 0, 0])
    await case("merge with a set of another slot", (1, 0, 0),
               [both(hit_op(HIT_MERGE, b, a), route(c))], [0, 1, 1])

    # CLEAR
    await case("clear", (1, 1, 0), [hit_op(HIT_CLEAR, a)], [0, 1, 0])
    await case("clear with a fresh set", (1, 0, 0), [both(hit_op(HIT_CLEAR, a), route(a))], [1, 0, 0])
    await case("clear of a clear bit with a fresh set", (0, 0, 0), [both(hit_op(HIT_CLEAR, a), acl(a))], [1, 0, 0])
    await case("clear with a set of another slot", (1, 0, 0), [both(hit_op(HIT_CLEAR, a), route(b))], [0, 1, 0])

    # QUERY
    await case("query with a fresh set", (0, 0, 0), [both(hit_op(HIT_QUERY, a), route(a))], [1, 0, 0], [0])
    await case("query and clear", (1, 0, 0), [hit_op(HIT_QUERY, a, clear=1)], [0, 0, 0], [1])
    await case("query and clear with a fresh set", (1, 0, 0),
               [both(hit_op(HIT_QUERY, a, clear=1), route(a))], [1, 0, 0], [1])
    await case("query and clear of a clear bit with a fresh set", (0, 0, 0),
               [both(hit_op(HIT_QUERY, a, clear=1), acl(a))], [1, 0, 0], [0])
    await case("query and clear with a set of another slot", (1, 1, 0),
               [both(hit_op(HIT_QUERY, a, clear=1), route(b))], [0, 1, 0], [1])
    await case("queries in a row", (0, 0, 0),
               [both(hit_op(HIT_QUERY, a, clear=1), route(a)), hit_op(HIT_QUERY, a, clear=1),
                hit_op(HIT_QUERY, a, clear=1)], [0, 0, 0], [0, 1, 0])
    await case("query ignores the source", (1, 1, 0), [hit_op(HIT_QUERY, a, b, clear=1)], [0, 1, 0], [1])

    # HIT REGISTER LAYOUT
    await start_from((1, 1, 1))
    words = {}
    for slot in slots:
        row = flat_row(bench, slot)
        words[row // 32] = words.get(row // 32, 0) | (1 << (row % 32))
    for word in range(size.hit_words):
        await expect_read(bench, cm.HIT + 4 * word, words.get(word, 0), f"HIT[{word}]")

    # HIT REGISTER CLEAR
    row = flat_row(bench, a)
    word = cm.HIT + 4 * (row // 32)
    await bench.write(word, 0)
    await bench.write(word, ~(1 << (row % 32)) & cm.WORD_MASK)
    expect("bits after clears of other bits", await bits(), [1, 1, 1])
    await bench.write(word, 1 << (row % 32))
    expect("bits after a clear of a", await bits(), [0, 1, 1])

    # A register clear meeting a set
    for delta in SWEEP:
        for name, sets in (("route", route), ("ACL", acl)):
            await start_from((1, 0, 0))
            set_at = bench.cycle + 2 + delta
            bench.at(set_at, **sets(a))
            entry = await bench.write(word, 1 << (row % 32))
            await bench.until(set_at)
            expected = 1 if set_at >= bench.landing(entry) else 0
            expect(f"{name} set at edge {set_at}, clear lands at {bench.landing(entry)}", await bench.hit_bit(a),
                   expected)
    if not bench.coincide["hit set and register clear"]:
        raise BenchError("no lookup set met a HIT register clear in the same cycle")
    await bench.quiet()
    await bench.check_all()


@cocotb.test(timeout_time=800, timeout_unit="us")
async def counters(dut):
    """WC counters per table and per error, clearing writes and events in the same cycle."""
    bench = CsrBench(dut, seed=12)
    await bench.start()
    rng = bench.rng
    events = counter_events()
    totals = {addr: 0 for addr, *_ in events}
    await expect_read(bench, cm.AD_ERR_SLOT, 0, "AD_ERR_SLOT after reset")
    await expect_read(bench, cm.SHADOW_ERR_SLOT, 0, "SHADOW_ERR_SLOT after reset")
    await expect_read(bench, cm.PARITY_ERR_SLOT, 0, "PARITY_ERR_SLOT after reset")

    # RANDOM EVENT VECTORS
    start = bench.cycle + 3
    for cycle in range(start, start + 80):
        vectors = {
            "lookup": rng.getrandbits(4),
            "hit": rng.getrandbits(4),
            "update": rng.getrandbits(4) if rng.random() < 0.3 else 0,
            "cmd_error": int(rng.random() < 0.2),
            "ad_corrected": rng.getrandbits(2),
            "ad_uncorrectable": rng.getrandbits(2) if rng.random() < 0.5 else 0,
            "shadow_err": int(rng.random() < 0.2),
            "refresh_drop": rng.choice((1, 2)) if rng.random() < 0.2 else 0,
            "bank_pass": int(rng.random() < 0.2),
            "parity_err": int(rng.random() < 0.2),
            "stats_uncorrectable": rng.getrandbits(2) if rng.random() < 0.3 else 0,
        }
        bench.at(cycle, parity_slot=bench.random_slot(), **vectors)
        for table in range(cm.NUM_TABLES):
            totals[cm.LOOKUP_CNT + 16 * table] += vectors["lookup"] >> table & 1
            totals[cm.HIT_CNT + 16 * table] += vectors["hit"] >> table & 1
            totals[cm.UPDATE_CNT + 16 * table] += vectors["update"] >> table & 1
        totals[cm.AD_CORR_CNT] += bin(vectors["ad_corrected"]).count("1")
        totals[cm.AD_UNCORR_CNT] += bin(vectors["ad_uncorrectable"]).count("1")
        totals[cm.CMD_ERR_CNT] += vectors["cmd_error"]
        totals[cm.SHADOW_ERR_CNT] += vectors["shadow_err"]
        totals[cm.REFRESH_DROP_CNT] += vectors["refresh_drop"]
        totals[cm.SCRUB_PASSES] += vectors["bank_pass"]
        totals[cm.PARITY_ERR_CNT] += vectors["parity_err"]
        totals[cm.CNT_ERR_CNT] += bin(vectors["stats_uncorrectable"]).count("1")
    await bench.edges(90)
    for addr, total in totals.items():
        await expect_read(bench, addr, total)
        await expect_read(bench, addr, total, f"second read of 0x{addr:04x}")

    # BOTH AD ERRORS OF ONE LOOKUP, BOTH COUNTER KINDS IN ONE CYCLE
    for field, addr in (("ad_corrected", cm.AD_CORR_CNT), ("ad_uncorrectable", cm.AD_UNCORR_CNT),
                        ("stats_uncorrectable", cm.CNT_ERR_CNT)):
        await bench.apply({field: 3})
        totals[addr] += 2
        await expect_read(bench, addr, totals[addr], f"0x{addr:04x} after both errors in one cycle")

    # TWO REFRESH DROPS AT ONE EDGE
    await bench.apply({"refresh_drop": 2})
    totals[cm.REFRESH_DROP_CNT] += 2
    await expect_read(bench, cm.REFRESH_DROP_CNT, totals[cm.REFRESH_DROP_CNT], "REFRESH_DROP_CNT after two drops")

    # WRITES TO OTHER REGISTERS
    for addr in (cm.SCRUB_CTRL, cm.PARITY_ERR_SLOT, cm.AD_ERR_SLOT, cm.SHADOW_ERR_SLOT, cm.IRQ_STATUS, cm.ID,
                 cm.CNT_ERR_SLOT, cm.CNT_SEL, cm.CNT_STATUS):
        await bench.write(addr, rng.getrandbits(32))
    await bench.write(cm.SCRUB_CTRL, 0x3)
    for addr, total in totals.items():
        await expect_read(bench, addr, total, f"0x{addr:04x} after writes to other registers")

    # CLEARING WRITES
    # Every counter is loaded before each pass and read just before its own
    # clear, so a clear that also hits a later counter shows. The second pass
    # runs in reverse to catch one that hits an earlier counter.
    load = {}
    for addr, field, value, amount in events:
        load[field] = load.get(field, 0) | value
    order = list(totals)
    for sequence in (order, order[::-1]):
        await bench.apply(load)
        for addr, field, value, amount in events:
            totals[addr] += amount
        for addr in sequence:
            entry = await bench.write(addr, 0, strb=0x3)
            expect(f"partial write to 0x{addr:04x}", entry["resp"], cm.SLVERR)
            await expect_read(bench, addr, totals[addr], f"0x{addr:04x} after a partial write")
            await bench.write(addr, rng.getrandbits(32))
            totals[addr] = 0
        for addr, total in totals.items():
            await expect_read(bench, addr, total, f"0x{addr:04x} after clearing")

    # AN EVENT IN THE CYCLE OF THE CLEARING WRITE
    for addr, field, value, amount in events:
        bench.at(bench.cycle + 2, **{field: value})
        await bench.edges(4)
        first = bench.cycle + 2
        train = range(first, first + 14)
        for cycle in train:
            bench.at(cycle, **{field: value})
        entry = await bench.write(addr, rng.getrandbits(32))
        landing = bench.landing(entry)
        if not first < landing < train[-1]:
            raise BenchError(f"clear of 0x{addr:04x} landed at {landing}, outside the events {first} to {train[-1]}")
        await bench.edges(16)
        counted = sum(1 for cycle in train if cycle >= landing)
        await expect_read(bench, addr, amount * counted, f"0x{addr:04x} cleared at edge {landing} during events")
        await bench.write(addr, 0)
    if bench.coincide["counter event and clear"] < len(events):
        raise BenchError(f"only {bench.coincide['counter event and clear']} counters met an event in their "
                         f"clearing cycle, expected {len(events)}")

    # ERROR SLOTS
    for field in ("ad_corrected", "ad_uncorrectable"):
        for value in (1, 2, 3):
            slot = bench.random_slot()
            await bench.apply({field: value, "ad_err_slot": slot})
            await bench.apply({"ad_err_slot": bench.random_slot()})
            word = (1 << 31) | (slot.bank << 8) | slot.row
            await expect_read(bench, cm.AD_ERR_SLOT, word, f"AD_ERR_SLOT after {field} {value}")
    slot = bench.random_slot()
    await bench.apply({"shadow_err": 1, "shadow_err_slot": slot}, {"shadow_err_slot": bench.random_slot()})
    await expect_read(bench, cm.SHADOW_ERR_SLOT, (1 << 31) | (slot.bank << 8) | slot.row)
    slot = bench.random_slot()
    await bench.apply({"parity_err": 1, "parity_slot": slot}, {"parity_slot": bench.random_slot()})
    await expect_read(bench, cm.PARITY_ERR_SLOT, (1 << 31) | (slot.bank << 8) | slot.row)
    for addr in (cm.AD_ERR_SLOT, cm.SHADOW_ERR_SLOT, cm.PARITY_ERR_SLOT):
        before, _ = await bench.read(addr)
        entry = await bench.write(addr, 0)
        expect(f"write to read-only 0x{addr:04x}", entry["resp"], cm.OKAY)
        await expect_read(bench, addr, before)
    await bench.quiet()
    await bench.check_all()
    dut._log.info("counter wrap at 2^32 is not reached here: events would take over 4e9 cycles")


@cocotb.test(timeout_time=600, timeout_unit="us")
async def interrupts(dut):
    """Sticky causes, W1C, IRQ_TEST, enables and the irq level."""
    bench = CsrBench(dut, seed=13)
    await bench.start()

    async def irq_after(cycles=3):
        await bench.edges(cycles)
        return int(dut.irq.value)

    # EACH CAUSE FROM ITS EVENT
    for cause, field, value in cause_events():
        await bench.apply({field: value})
        await bench.edges(10)
        await expect_read(bench, cm.IRQ_STATUS, 1 << cause, f"IRQ_STATUS after {field} {value}")
        expect(f"irq with cause {cause} disabled", await irq_after(), 0)
        await bench.write(cm.IRQ_ENABLE, 1 << cause)
        expect(f"irq with cause {cause} enabled", await irq_after(), 1)
        await bench.write(cm.IRQ_STATUS, cm.IRQ_MASK & ~(1 << cause))
        await expect_read(bench, cm.IRQ_STATUS, 1 << cause, "IRQ_STATUS after clearing other causes")
        await bench.write(cm.IRQ_STATUS, 1 << cause)
        await expect_read(bench, cm.IRQ_STATUS, 0, f"IRQ_STATUS after clearing cause {cause}")
        expect(f"irq after clearing cause {cause}", await irq_after(), 0)
        await bench.write(cm.IRQ_ENABLE, 0)

    # IRQ_TEST AND IRQ_ENABLE
    for cause in range(cm.NUM_IRQ):
        await bench.write(cm.IRQ_TEST, 1 << cause)
        await expect_read(bench, cm.IRQ_STATUS, 1 << cause, f"IRQ_STATUS after IRQ_TEST bit {cause}")
        await expect_read(bench, cm.IRQ_TEST, 0, "IRQ_TEST read")
        await bench.write(cm.IRQ_ENABLE, cm.IRQ_MASK & ~(1 << cause))
        expect(f"irq with only cause {cause} set and the others enabled", await irq_after(), 0)
        await bench.write(cm.IRQ_ENABLE, 1 << cause)
        expect(f"irq with cause {cause} set and enabled", await irq_after(), 1)
        await bench.write(cm.IRQ_STATUS, 1 << cause)
        expect(f"irq after W1C of cause {cause}", await irq_after(), 0)
    await bench.write(cm.IRQ_TEST, cm.WORD_MASK)
    await expect_read(bench, cm.IRQ_STATUS, cm.IRQ_MASK, "IRQ_STATUS after IRQ_TEST of all ones")
    await bench.write(cm.IRQ_ENABLE, cm.WORD_MASK)
    await expect_read(bench, cm.IRQ_ENABLE, cm.IRQ_MASK, "IRQ_ENABLE after all ones")

    # LEVEL
    await bench.write(cm.IRQ_STATUS, cm.IRQ_MASK)
    await bench.write(cm.IRQ_TEST, 0b100100)
    await bench.write(cm.IRQ_STATUS, 0b000100)
    expect("irq with one of two causes left", await irq_after(), 1)
    await bench.write(cm.IRQ_ENABLE, 0b011111)
    expect("irq with the remaining cause disabled", await irq_after(), 0)
    await expect_read(bench, cm.IRQ_STATUS, 0b100000, "IRQ_STATUS while disabled")
    await bench.write(cm.IRQ_ENABLE, cm.IRQ_MASK)
    expect("irq after enabling again", await irq_after(), 1)
    await bench.write(cm.IRQ_STATUS, cm.IRQ_MASK)
    expect("irq after clearing all", await irq_after(), 0)

    # A CAUSE SET AND CLEARED IN ONE CYCLE
    for cause, field, value in cause_events():
        for delta in SWEEP:
            await bench.write(cm.IRQ_TEST, 1 << cause)
            set_at = bench.cycle + 2 + delta
            bench.at(set_at, **{field: value})
            entry = await bench.write(cm.IRQ_STATUS, 1 << cause)
            await bench.until(set_at)
            expected = (1 << cause) if set_at >= bench.landing(entry) else 0
            await expect_read(bench, cm.IRQ_STATUS, expected,
                              f"cause {cause} set at edge {set_at}, cleared at {bench.landing(entry)}")
            expect("irq level", await irq_after(), int(expected != 0))
            await bench.write(cm.IRQ_STATUS, cm.IRQ_MASK)
    if bench.coincide["cause set and cleared"] < len(cause_events()):
        raise BenchError("a cause never met its W1C in the same cycle")
    await bench.quiet()
    await bench.check_all()


@cocotb.test(timeout_time=400, timeout_unit="us")
async def err_inject(dut):
    """ERR_INJECT fields, their outputs, self-clear on use and a write meeting a use."""
    bench = CsrBench(dut, seed=14)
    await bench.start()

    def outputs():
        return (int(dut.csr_writer_inject_ad.value), int(dut.csr_writer_inject_shadow.value),
                int(dut.csr_writer_inject_parity.value))

    def counter_output():
        return unpack_stats_inject(int(dut.csr_stats_inject.value))

    # FIELDS AND OUTPUTS
    await bench.write(cm.CNT_SEL, 0x1_0ABC)
    for value in range(512):
        await bench.write(cm.ERR_INJECT, value | (bench.rng.getrandbits(23) << 9))
        await expect_read(bench, cm.ERR_INJECT, value, "ERR_INJECT read back")
        expect(f"outputs for ERR_INJECT 0x{value:03x}", outputs(), (value & 3, value >> 2 & 3, value >> 4 & 1))
        expect(f"counter output for ERR_INJECT 0x{value:03x}", counter_output(),
               (min(value >> 5 & 3, 2), value >> 7, 1, 0xABC))

    # SELF-CLEAR
    for used, left in ((0b001, 0x1FC), (0b010, 0x1F3), (0b100, 0x1EF), (0b011, 0x1F0), (0b101, 0x1EC),
                       (0b111, 0x1E0)):
        await bench.write(cm.ERR_INJECT, 0x1FF)
        await bench.apply({"inject_used": used})
        await expect_read(bench, cm.ERR_INJECT, left, f"ERR_INJECT after use 0b{used:03b}")
    for used, left in ((0, 0x19F), (0b111, 0x180)):
        await bench.write(cm.ERR_INJECT, 0x1FF)
        await bench.apply({"inject_used": used, "stats_inject_used": 1})
        await expect_read(bench, cm.ERR_INJECT, left, f"ERR_INJECT after a counter use with use 0b{used:03b}")
        expect("counter output after its use", counter_output(), (0, 3, 1, 0xABC))
    await bench.write(cm.ERR_INJECT, 0x10)
    await bench.apply({"inject_used": 0b011, "stats_inject_used": 1})
    await expect_read(bench, cm.ERR_INJECT, 0x10, "use of fields already clear")

    # AN ARMING WRITE IN THE CYCLE OF A USE
    # The fourth bit of a use pattern stands for the counter unit's use.
    for used in (0b0001, 0b0010, 0b0100, 0b0111, 0b1000, 0b1111):
        for delta in SWEEP:
            await bench.write(cm.ERR_INJECT, 0x0B5)
            use_at = bench.cycle + 2 + delta
            bench.at(use_at, inject_used=used & 0b111, stats_inject_used=used >> 3)
            entry = await bench.write(cm.ERR_INJECT, 0x15E)
            await bench.until(use_at)
            expected = 0x15E
            if use_at > bench.landing(entry):
                for bit, (low, width) in enumerate(cm.INJECT_FIELDS + [cm.INJECT_CNT]):
                    if used >> bit & 1:
                        expected &= ~(((1 << width) - 1) << low)
            await expect_read(bench, cm.ERR_INJECT, expected,
                              f"use 0b{used:04b} at edge {use_at}, write lands at {bench.landing(entry)}")
    if not bench.coincide["inject write and use"]:
        raise BenchError("no ERR_INJECT write met a use in the same cycle")
    if not bench.coincide["counter inject write and use"]:
        raise BenchError("no ERR_INJECT write met a counter unit use in the same cycle")
    await bench.quiet()
    await bench.check_all()


@cocotb.test(timeout_time=400, timeout_unit="us")
async def scrub_registers(dut):
    """SCRUB_CTRL and the two enables, the scrub counters and PARITY_ERR_SLOT."""
    bench = CsrBench(dut, seed=18)
    await bench.start()
    rng = bench.rng
    size = bench.size

    def enables():
        return (int(dut.csr_scrub_bank_en.value), int(dut.csr_scrub_shadow_en.value))

    def slot_word(slot):
        return (1 << 31) | (slot.bank << 8) | slot.row

    def far_slot(slot):
        return Slot(size.banks - 1 - slot.bank, size.rows - 1 - slot.row)

    # SCRUB_CTRL AND THE ENABLES
    await expect_read(bench, cm.SCRUB_CTRL, 0x3, "SCRUB_CTRL after reset")
    expect("enables after reset", enables(), (1, 1))
    for value in (0, 1, 3, 2, 0, 3, 1, 2, 3):
        await bench.write(cm.SCRUB_CTRL, value | (rng.getrandbits(30) << 2))
        await expect_read(bench, cm.SCRUB_CTRL, value, "SCRUB_CTRL read back")
        expect(f"enables (bank, shadow) for SCRUB_CTRL 0x{value:x}", enables(), (value & 1, value >> 1))

    # OTHER WRITES AND EVENTS
    neighbours = [cm.TABLE_MODES, cm.SCRUB_PASSES, cm.PARITY_ERR_CNT, cm.PARITY_ERR_SLOT, cm.IRQ_ENABLE,
                  cm.ERR_INJECT, cm.BANK_MAP]
    neighbours += [cm.SCRUB_CTRL + 0x100, cm.SCRUB_CTRL + 0x200]  # one address bit away
    for value in (0x1, 0x2):
        await bench.write(cm.SCRUB_CTRL, value)
        for addr in neighbours:
            await bench.write(addr, value ^ 0x3)
        for strb in (0x1, 0x7, 0xE):
            entry = await bench.write(cm.SCRUB_CTRL, value ^ 0x3, strb=strb)
            expect(f"SCRUB_CTRL write with strobe 0x{strb:x}", entry["resp"], cm.SLVERR)
        await bench.apply({"bank_pass": 1, "parity_err": 1, "shadow_fixed": 1, "inject_used": 0b111},
                          {"shadow_err": 1, "cmd_error": 1})
        await expect_read(bench, cm.SCRUB_CTRL, value, "SCRUB_CTRL after other writes and events")
        expect(f"enables for SCRUB_CTRL 0x{value:x} after other writes", enables(), (value & 1, value >> 1))
    await bench.write(cm.SCRUB_CTRL, 0x3)
    await bench.write(cm.IRQ_STATUS, cm.IRQ_MASK)
    await bench.write(cm.SCRUB_PASSES, 0)
    await bench.write(cm.PARITY_ERR_CNT, 0)

    # PASSES AND PARITY ERRORS
    passes = [{"bank_pass": 1}] * 3 + [{}, {"bank_pass": 1}, {}]
    await bench.apply(*passes)
    await expect_read(bench, cm.SCRUB_PASSES, 4, "SCRUB_PASSES after four passes")
    await expect_read(bench, cm.PARITY_ERR_CNT, 0, "PARITY_ERR_CNT after passes only")
    await expect_read(bench, cm.IRQ_STATUS, 0, "IRQ_STATUS after passes only")
    found = [bench.random_slot() for _ in range(5)]
    errors = [{"parity_err": 1, "parity_slot": slot} for slot in found[:3]]
    errors += [{"parity_slot": far_slot(found[2])}, {"parity_err": 1, "parity_slot": found[3]}, {},
               {"parity_err": 1, "parity_slot": found[4]}, {"parity_slot": far_slot(found[4])}]
    await bench.apply(*errors)
    await expect_read(bench, cm.PARITY_ERR_CNT, 5, "PARITY_ERR_CNT after five errors")
    await expect_read(bench, cm.SCRUB_PASSES, 4, "SCRUB_PASSES after parity errors")
    await expect_read(bench, cm.PARITY_ERR_SLOT, slot_word(found[4]), "PARITY_ERR_SLOT after five errors")
    await expect_read(bench, cm.IRQ_STATUS, 1 << 4, "IRQ_STATUS after parity errors")
    await bench.write(cm.PARITY_ERR_CNT, rng.getrandbits(32))
    await expect_read(bench, cm.PARITY_ERR_CNT, 0, "PARITY_ERR_CNT after its clear")
    await expect_read(bench, cm.SCRUB_PASSES, 4, "SCRUB_PASSES after the PARITY_ERR_CNT clear")
    await expect_read(bench, cm.PARITY_ERR_SLOT, slot_word(found[4]), "PARITY_ERR_SLOT after the count clear")
    await bench.apply({"parity_err": 1, "parity_slot": found[0]})
    await bench.write(cm.SCRUB_PASSES, rng.getrandbits(32))
    await expect_read(bench, cm.SCRUB_PASSES, 0, "SCRUB_PASSES after its clear")
    await expect_read(bench, cm.PARITY_ERR_CNT, 1, "PARITY_ERR_CNT after the SCRUB_PASSES clear")

    # PARITY_ERR_SLOT FIELDS
    walk = [Slot(1 << bit, 0) for bit in range(size.bank_bits) if 1 << bit < size.banks]
    walk += [Slot(0, 1 << bit) for bit in range(size.row_bits)]
    walk += [Slot(size.banks - 1, size.rows - 1), Slot(0, 0)]
    for slot in walk:
        await bench.apply({"parity_err": 1, "parity_slot": slot}, {"parity_slot": far_slot(slot)})
        await expect_read(bench, cm.PARITY_ERR_SLOT, slot_word(slot), f"PARITY_ERR_SLOT for {slot}")

    # OTHER ERROR SLOTS KEPT APART
    parity, shadow, ad = Slot(size.banks - 1, 9), Slot(0, 17), Slot(size.banks // 2, 33)
    await bench.apply({"parity_err": 1, "parity_slot": parity})
    await bench.apply({"shadow_err": 1, "shadow_err_slot": shadow, "ad_uncorrectable": 1, "ad_err_slot": ad,
                       "parity_slot": far_slot(parity)})
    await expect_read(bench, cm.PARITY_ERR_SLOT, slot_word(parity), "PARITY_ERR_SLOT after other errors")
    await bench.apply({"parity_err": 1, "parity_slot": far_slot(parity), "shadow_err_slot": far_slot(shadow),
                       "ad_err_slot": far_slot(ad)})
    await expect_read(bench, cm.SHADOW_ERR_SLOT, slot_word(shadow), "SHADOW_ERR_SLOT after a parity error")
    await expect_read(bench, cm.AD_ERR_SLOT, slot_word(ad), "AD_ERR_SLOT after a parity error")
    await expect_read(bench, cm.PARITY_ERR_SLOT, slot_word(far_slot(parity)), "PARITY_ERR_SLOT")

    # RESET VALUES
    await bench.apply({"bank_pass": 1, "parity_err": 1, "parity_slot": parity})
    await bench.write(cm.SCRUB_CTRL, 0)
    expect("enables before reset", enables(), (0, 0))
    await bench.reset()
    expect("enables after reset", enables(), (1, 1))
    await expect_read(bench, cm.SCRUB_CTRL, 0x3, "SCRUB_CTRL after reset")
    for addr in (cm.SCRUB_PASSES, cm.PARITY_ERR_CNT, cm.PARITY_ERR_SLOT):
        await expect_read(bench, addr, 0, f"0x{addr:04x} after reset")
    await bench.quiet()
    await bench.check_all()


@cocotb.test(timeout_time=2000, timeout_unit="us")
async def access_rules(dut):
    """Strobes, unmapped and unaligned addresses, read-only and write-only registers, access order."""
    bench = CsrBench(dut, seed=15)
    await bench.start()
    rng = bench.rng
    size = bench.size

    # NONZERO STATE
    # The sources change inside a command, and the register view takes them once it ends
    await bench.start_command(init_done=1, next_seq=0x89AB_CDEF)
    await bench.change_status(managed=0b1010, frozen=0b0110,
                              bank_map=[(1, bank % 4, bank % 3) for bank in range(size.banks)],
                              valid_count=[(bank * 37) % (size.rows + 1) for bank in range(size.banks)])
    await bench.change_status(busy=0)
    await bench.change_status(busy=1)
    await bench.write(cm.IRQ_TEST, 0b010101)
    await bench.write(cm.IRQ_ENABLE, 0b101010)
    await bench.write(cm.ERR_INJECT, 0x1AB)
    await bench.write(cm.SCRUB_CTRL, 0x2)
    await bench.write(cm.CNT_SEL, 0x1_0A5C)
    bench.stats_answer = lambda request: cm.StatsResp(boundary=0x1357_9BDF, pkts=0xAB_1234_5678,
                                                      bytes=0xCD_EF01_2345_6789)
    await bench.write(cm.CNT_CMD, 0b010)
    await bench.edges(48)
    await bench.write(cm.RANGE + 4 * 5, 0x1234_5678)
    for word in range(14):
        await bench.write(cm.PROFILE + 64 * 3 + 4 * word, rng.getrandbits(32))
    hit_slot = Slot(size.banks - 1, 7)
    await bench.apply(route(hit_slot), {"cmd_error": 1, "lookup": 0b0100, "ad_err_slot": hit_slot,
                                        "ad_corrected": 1, "parity_err": 1, "parity_slot": hit_slot,
                                        "bank_pass": 1, "stats_uncorrectable": 2,
                                        "stats_err_index": (0x5, 0x9C3)})
    hit_word = cm.HIT + 4 * (flat_row(bench, hit_slot) // 32)
    await bench.edges(4)

    targets = [cm.IRQ_STATUS, cm.IRQ_ENABLE, cm.IRQ_TEST, cm.ERR_INJECT, cm.SCRUB_CTRL, cm.RANGE + 4 * 5,
               cm.PROFILE + 64 * 3, cm.PROFILE + 64 * 3 + 12, hit_word, cm.CMD_ERR_CNT, cm.LOOKUP_CNT + 32,
               cm.SCRUB_PASSES, cm.PARITY_ERR_CNT, cm.CNT_SEL, cm.CNT_CMD, cm.CNT_STATUS, cm.CNT_PKT_HI,
               cm.CNT_ERR_CNT, cm.CNT_ERR_SLOT]
    before = {}
    for addr in targets:
        before[addr], _ = await bench.read(addr)

    # PARTIAL STROBES
    for strb in range(15):
        for addr in targets:
            entry = await bench.write(addr, rng.choice([cm.WORD_MASK, 0, rng.getrandbits(32)]), strb=strb)
            expect(f"write to 0x{addr:04x} with strobe 0x{strb:x}", entry["resp"], cm.SLVERR)
    for addr in targets:
        await expect_read(bench, addr, before[addr], f"0x{addr:04x} after partial writes")

    # UNALIGNED ADDRESSES
    for addr in targets + [cm.ID, cm.CONFIG, cm.VERSION]:
        for offset in (1, 2, 3):
            entry = await bench.write(addr + offset, cm.WORD_MASK)
            expect(f"write to 0x{addr + offset:04x}", entry["resp"], cm.SLVERR)
            expect(f"read of 0x{addr + offset:04x}", await bench.read(addr + offset), (0, cm.SLVERR))
    for addr in targets:
        await expect_read(bench, addr, before[addr], f"0x{addr:04x} after unaligned writes")

    # UNMAPPED ADDRESSES
    for addr in ALWAYS_UNMAPPED:
        entry = await bench.write(addr, cm.WORD_MASK)
        expect(f"write to unmapped 0x{addr:04x}", entry["resp"], cm.SLVERR)
        expect(f"read of unmapped 0x{addr:04x}", await bench.read(addr), (0, cm.SLVERR))
    # Every word below 0x2000 and a sample above it; the monitor checks each response.
    sweep = list(range(0, 0x2000, 4)) + sorted(rng.sample(range(0x2000, 0x10000, 4), 96))
    for addr in sweep:
        await bench.read(addr)
        if bench.model.place(addr) is None:
            await bench.write(addr, rng.getrandbits(32))
    for addr in targets:
        await expect_read(bench, addr, before[addr], f"0x{addr:04x} after writes to unmapped addresses")

    # READ-ONLY AND WRITE-ONLY REGISTERS
    config = size.banks | (size.rows << 8) | (80 << 24)
    await expect_read(bench, cm.ID, 0x534F4C54, "ID")
    await expect_read(bench, cm.CONFIG, config, "CONFIG")
    await expect_read(bench, cm.VERSION, 0x0000_0101, "VERSION")
    await expect_read(bench, cm.STATUS, 0b11, "STATUS")
    await expect_read(bench, cm.SEQ, 0x89AB_CDEF, "SEQ")
    await expect_read(bench, cm.TABLE_MODES, 0b0110_1010, "TABLE_MODES")
    read_only = [cm.ID, cm.CONFIG, cm.VERSION, cm.STATUS, cm.SEQ, cm.TABLE_MODES, cm.AD_ERR_SLOT,
                 cm.SHADOW_ERR_SLOT, cm.PARITY_ERR_SLOT, cm.CNT_STATUS, cm.CNT_BOUNDARY, cm.CNT_PKT_LO,
                 cm.CNT_PKT_HI, cm.CNT_BYTE_LO, cm.CNT_BYTE_HI, cm.CNT_ERR_SLOT]
    read_only += [cm.BANK_MAP + 4 * k for k in range(size.bank_map_words)]
    read_only += [cm.VALID_COUNT + 4 * bank for bank in range(size.banks)]
    for addr in read_only:
        value, _ = await bench.read(addr)
        for data in (cm.WORD_MASK, 0, rng.getrandbits(32)):
            entry = await bench.write(addr, data)
            expect(f"write to read-only 0x{addr:04x}", entry["resp"], cm.OKAY)
        await expect_read(bench, addr, value, f"read-only 0x{addr:04x} after writes")
    await bench.write(cm.IRQ_TEST, 0)
    await expect_read(bench, cm.IRQ_TEST, 0, "IRQ_TEST")
    await expect_read(bench, cm.CNT_CMD, 0, "CNT_CMD")

    # UNNAMED BITS
    for profile in (0, 9):
        for word in range(cm.PROFILE_WORDS):
            addr = cm.PROFILE + 64 * profile + 4 * word
            entry = await bench.write(addr, cm.WORD_MASK)
            expect(f"write to profile {profile} word {word}", entry["resp"], cm.OKAY)
            await expect_read(bench, addr, PROFILE_NAMED_BITS[word], f"profile {profile} word {word}")
    await bench.write(cm.ERR_INJECT, cm.WORD_MASK)
    await expect_read(bench, cm.ERR_INJECT, 0x1FF, "ERR_INJECT named bits")
    await bench.write(cm.CNT_SEL, cm.WORD_MASK)
    await expect_read(bench, cm.CNT_SEL, 0x1_0FFF, "CNT_SEL named bits")
    await bench.write(cm.SCRUB_CTRL, cm.WORD_MASK)
    await expect_read(bench, cm.SCRUB_CTRL, 0x3, "SCRUB_CTRL named bits")
    await bench.write(cm.RANGE + 4 * 31, cm.WORD_MASK)
    await expect_read(bench, cm.RANGE + 4 * 31, cm.WORD_MASK, "RANGE[31]")

    # WRITE BEFORE READ
    await bench.quiet()
    write_port = bench.axil.write_if
    read_port = bench.axil.read_if

    async def offer(write_addr, data, read_addr):
        aw = write_port.aw_channel._transaction_obj()
        aw.awaddr = write_addr
        aw.awprot = 0
        w = write_port.w_channel._transaction_obj()
        w.wdata = data
        w.wstrb = 0xF
        ar = read_port.ar_channel._transaction_obj()
        ar.araddr = read_addr
        ar.arprot = 0
        await write_port.aw_channel.send(aw)
        await write_port.w_channel.send(w)
        await read_port.ar_channel.send(ar)

    async def finish(writes, reads):
        for _ in range(writes):
            await write_port.b_channel.recv()
        for _ in range(reads):
            await read_port.r_channel.recv()
        await bench.edges()

    def check_order(what, data):
        write = bench.write_log[-1]
        read = bench.read_log[-1]
        if not write["w"] < read["ar"]:
            raise BenchError(f"{what}: read taken at edge {read['ar']}, write at {write['w']}")
        expect(f"{what}: read data", read["data"], data)

    for index, addr in enumerate([cm.RANGE + 4 * 9, cm.IRQ_ENABLE, cm.PROFILE + 4 * 2]):
        data = [0xCAFE_F00D, 0x2A, 0x000A_BCDE][index]
        await offer(addr, data, addr)
        await finish(1, 1)
        check_order(f"write and read of 0x{addr:04x} offered together", data)

    # Both waiting behind a held B response
    write_port.b_channel.set_pause_generator(itertools.repeat(1))
    aw = write_port.aw_channel._transaction_obj()
    aw.awaddr = cm.RANGE + 4 * 10
    aw.awprot = 0
    w = write_port.w_channel._transaction_obj()
    w.wdata = 0x1111_2222
    w.wstrb = 0xF
    await write_port.aw_channel.send(aw)
    await write_port.w_channel.send(w)
    await bench.edges(6)
    await offer(cm.RANGE + 4 * 10, 0x3333_4444, cm.RANGE + 4 * 10)
    await bench.edges(6)
    write_port.b_channel.clear_pause_generator()
    write_port.b_channel.pause = False
    await finish(2, 1)
    check_order("write and read waiting behind a held B", 0x3333_4444)

    # Both waiting behind a held R beat
    read_port.r_channel.set_pause_generator(itertools.repeat(1))
    ar = read_port.ar_channel._transaction_obj()
    ar.araddr = cm.RANGE + 4 * 11
    ar.arprot = 0
    await read_port.ar_channel.send(ar)
    await bench.edges(6)
    await offer(cm.RANGE + 4 * 11, 0x5555_6666, cm.RANGE + 4 * 11)
    await bench.edges(6)
    read_port.r_channel.clear_pause_generator()
    read_port.r_channel.pause = False
    await finish(1, 2)
    check_order("write and read waiting behind a held R", 0x5555_6666)
    expect("first read behind the held R", bench.read_log[-2]["data"], 0)

    await bench.quiet()
    await bench.check_all()


@cocotb.test(timeout_time=1500, timeout_unit="us")
async def profiles_ranges(dut):
    """The typed profile and range outputs against the register words."""
    bench = CsrBench(dut, seed=16)
    await bench.start()
    rng = bench.rng

    def output_profile(profile):
        table = int(dut.csr_keybld_profiles.value)
        return unpack_profile((table >> (profile * PROFILE_BITS)) & ((1 << PROFILE_BITS) - 1))

    def fields_from_words(words):
        # Field placement in the register words
        word0 = words[0]
        fields = {
            "route_en": word0 & 1,
            "route_v6": word0 >> 1 & 1,
            "acl_en": word0 >> 2 & 1,
            "acl_v6": word0 >> 3 & 1,
            "vrf_offset": word0 >> 8 & 0x1F,
            "addr_offset": word0 >> 16 & 0x1F,
            "src_port_offset": word0 >> 24 & 0x1F,
            "dst_port_offset": words[1] & 0x1F,
            "default_next_hop": words[2] & 0xFFFFF,
            "default_action": words[3] & 0xFFFFFF,
        }
        fields["acl_byte_sel"] = [words[4 + k // 4] >> (8 * (k % 4)) & 0x3F for k in range(cm.ACL_KEY_BYTES)]
        return fields

    # WALKING ONES
    for profile in (15,):
        for word in range(cm.PROFILE_WORDS):
            for bit in range(32):
                words = [0] * cm.PROFILE_WORDS
                words[word] = 1 << bit
                await bench.write(cm.PROFILE + 64 * profile + 4 * word, 1 << bit)
                await bench.edges(1)
                expect(f"profile {profile} with word {word} bit {bit}", output_profile(profile),
                       fields_from_words(words))
            await bench.write(cm.PROFILE + 64 * profile + 4 * word, 0)

    # RANDOM WORDS
    written = [[0] * cm.PROFILE_WORDS for _ in range(cm.NUM_PROFILES)]
    for _ in range(2):
        for profile in range(cm.NUM_PROFILES):
            for word in rng.sample(range(cm.PROFILE_WORDS), cm.PROFILE_WORDS):
                value = rng.getrandbits(32)
                written[profile][word] = value
                await bench.write(cm.PROFILE + 64 * profile + 4 * word, value)
        for profile in range(cm.NUM_PROFILES):
            expect(f"profile {profile} output", output_profile(profile), fields_from_words(written[profile]))
            for word in range(cm.PROFILE_WORDS):
                await expect_read(bench, cm.PROFILE + 64 * profile + 4 * word,
                                  written[profile][word] & PROFILE_NAMED_BITS[word], f"profile {profile} word {word}")

    # RANGES
    ranges = [0] * cm.NUM_RANGES
    for index in rng.sample(range(cm.NUM_RANGES), cm.NUM_RANGES):
        for bit in (0, 15, 16, 31):
            await bench.write(cm.RANGE + 4 * index, 1 << bit)
            await bench.edges(1)
            table = int(dut.csr_keybld_ranges.value)
            entry = (table >> (index * RANGE_BITS)) & cm.WORD_MASK
            expect(f"range {index} (hi, lo) for bit {bit}", (entry >> 16, entry & 0xFFFF),
                   ((1 << bit) >> 16, (1 << bit) & 0xFFFF))
        ranges[index] = rng.getrandbits(32)
        await bench.write(cm.RANGE + 4 * index, ranges[index])
    table = int(dut.csr_keybld_ranges.value)
    for index in range(cm.NUM_RANGES):
        entry = (table >> (index * RANGE_BITS)) & cm.WORD_MASK
        expect(f"range {index} output", entry, ranges[index])
        await expect_read(bench, cm.RANGE + 4 * index, ranges[index], f"RANGE[{index}]")
    await bench.quiet()
    await bench.check_all()


@cocotb.test(timeout_time=4000, timeout_unit="us")
async def random_traffic(dut):
    """Every input and register access at random against the model, with a reset halfway."""
    bench = CsrBench(dut, seed=17)
    await bench.start()
    rng = bench.rng
    size = bench.size
    pool = [bench.random_slot() for _ in range(6)]
    pool += [Slot(pool[0].bank, pool[0].row ^ 1), Slot(pool[1].bank, pool[1].row ^ 16)]
    pool = list(dict.fromkeys(pool))

    def busy(slot):
        return bench.hit_words_busy[flat_row(bench, slot) // 32] > 0

    def traffic(cycle):
        draw = rng.random
        inputs = cm.Inputs(
            lookup=rng.getrandbits(4) if draw() < 0.5 else 0,
            hit=rng.getrandbits(4) if draw() < 0.3 else 0,
            update=(1 << rng.randrange(4)) if draw() < 0.05 else 0,
            cmd_error=int(draw() < 0.03),
            ad_corrected=rng.getrandbits(2) if draw() < 0.05 else 0,
            ad_uncorrectable=rng.getrandbits(2) if draw() < 0.03 else 0,
            ad_err_slot=bench.random_slot(),
            refresh_drop=int(draw() < 0.02),
            shadow_err=int(draw() < 0.02),
            shadow_err_slot=bench.random_slot(),
            shadow_fixed=int(draw() < 0.02),
            parity_err=int(draw() < 0.02),
            parity_slot=bench.random_slot(),
            bank_pass=int(draw() < 0.02),
            route_win=Winner(int(draw() < 0.3), rng.choice(pool)),
            acl_win=Winner(int(draw() < 0.3), rng.choice(pool)),
            inject_used=rng.getrandbits(3) if draw() < 0.05 else 0,
            stats_inject_used=int(draw() < 0.05),
            stats_uncorrectable=rng.getrandbits(2) if draw() < 0.03 else 0,
            stats_err_index=(rng.getrandbits(12), rng.getrandbits(12)),
        )
        if draw() < 0.3:
            op = rng.choice([HIT_QUERY, HIT_MERGE, HIT_CLEAR, HIT_NONE])
            dst, src = rng.sample(pool, 2)
            if not (busy(dst) or busy(src)):
                inputs.hit_op = HitOp(op, rng.getrandbits(1), dst, src)
        return inputs

    def random_status():
        changes = dict(
            init_done=rng.getrandbits(1), busy=rng.getrandbits(1), managed=rng.getrandbits(4),
            frozen=rng.getrandbits(4), next_seq=rng.getrandbits(32),
            bank_map=[(rng.getrandbits(1), rng.getrandbits(2), rng.randrange(size.banks))
                      for _ in range(size.banks)],
            valid_count=[rng.randrange(size.rows + 1) for _ in range(size.banks)])
        # The bound checker allows the map and modes to move only after a cycle with STATUS[1] set,
        # a valid count only after COUNT_LEAD such cycles, and no count before initialization ends.
        held = source_fields(bench.status)
        if not bench.status.busy:
            changes.update(held)
        if not bench.counts_free():
            changes["valid_count"] = held["valid_count"]
        if not changes["init_done"] and any(changes["valid_count"]):
            if bench.counts_free():
                changes["valid_count"] = [0] * size.banks
            else:
                changes["init_done"] = 1
        bench.set_status(**changes)

    writable = [cm.IRQ_STATUS, cm.IRQ_ENABLE, cm.IRQ_TEST, cm.ERR_INJECT, cm.SCRUB_CTRL, cm.CNT_SEL, cm.CNT_CMD,
                cm.CNT_CMD]
    writable += [addr for addr, *_ in counter_events()]
    mapped = bench.mapped_addresses()
    hit_words = [cm.HIT + 4 * (flat_row(bench, slot) // 32) for slot in pool]

    async def session(operations):
        bench.background = traffic
        for _ in range(operations):
            choice = rng.random()
            if choice < 0.40:
                await bench.read(rng.choice(mapped + hit_words * 8))
            elif choice < 0.60:
                await bench.write(rng.choice(writable), rng.getrandbits(32) if rng.random() < 0.5 else cm.IRQ_MASK)
            elif choice < 0.70:
                await bench.write(rng.choice(hit_words), rng.getrandbits(32))
            elif choice < 0.80:
                addr = rng.choice([cm.RANGE + 4 * rng.randrange(cm.NUM_RANGES),
                                   cm.PROFILE + 4 * rng.randrange(cm.NUM_PROFILES * cm.PROFILE_WORDS)])
                await bench.write(addr, rng.getrandbits(32))
            elif choice < 0.85:
                await bench.write(rng.choice(mapped), rng.getrandbits(32), strb=rng.randrange(15))
            elif choice < 0.88:
                await bench.write(rng.choice(ALWAYS_UNMAPPED), rng.getrandbits(32))
            elif choice < 0.91:
                await bench.read(rng.choice(mapped) + rng.randrange(1, 4))
            elif choice < 0.95:
                random_status()
                await bench.edges(rng.randrange(1, 4))
            else:
                pause = [int(rng.random() < 0.5) for _ in range(64)]
                port = rng.choice([bench.axil.write_if.b_channel, bench.axil.read_if.r_channel])
                port.set_pause_generator(itertools.chain(pause, itertools.repeat(0)))
        bench.background = None
        await bench.quiet()
        await bench.check_all()

    await session(1500)
    counts = [len(bench.write_log), len(bench.read_log), len(bench.query_results), len(bench.requests)]
    bench.axil.write_if.b_channel.clear_pause_generator()
    bench.axil.read_if.r_channel.clear_pause_generator()
    bench.axil.write_if.b_channel.pause = False
    bench.axil.read_if.r_channel.pause = False
    await bench.reset()
    await bench.check_all()
    await session(1500)
    counts = [total + len(log) for total, log in
              zip(counts, (bench.write_log, bench.read_log, bench.query_results, bench.requests))]
    meetings = ", ".join(f"{name} {count}" for name, count in sorted(bench.coincide.items()))
    dut._log.info("%d writes, %d reads, %d hit queries and %d counter requests, same-cycle meetings: %s", *counts,
                  meetings)


@cocotb.test(timeout_time=1500, timeout_unit="us")
async def counter_access(dut):
    """CNT_SEL, CNT_CMD and CNT_STATUS, the results of a counter read, CNT_ERR_CNT and CNT_ERR_SLOT."""
    bench = CsrBench(dut, seed=19)
    await bench.start()
    rng = bench.rng
    registers = [cm.CNT_SEL, cm.CNT_CMD, cm.CNT_STATUS, cm.CNT_BOUNDARY, cm.CNT_PKT_LO, cm.CNT_PKT_HI,
                 cm.CNT_BYTE_LO, cm.CNT_BYTE_HI, cm.CNT_ERR_CNT, cm.CNT_ERR_SLOT]
    results = [cm.CNT_BOUNDARY, cm.CNT_PKT_LO, cm.CNT_PKT_HI, cm.CNT_BYTE_LO, cm.CNT_BYTE_HI]
    held = []

    def hold(request):
        held.append(request)

    def answer_with(resp, latency=4):
        bench.stats_answer = lambda request: resp
        bench.stats_latency = lambda: latency

    async def command(data, expect_request=True):
        count = len(bench.requests)
        await bench.write(cm.CNT_CMD, data)
        await bench.edges(2)
        expect(f"requests after CNT_CMD 0x{data:08x}", len(bench.requests) - count, int(expect_request))
        return bench.requests[-1][1] if expect_request else None

    async def finish():
        while bench.model.cnt_busy:
            await bench.edges()
        await bench.edges(2)

    def result_words(resp):
        return [resp.boundary, resp.pkts & cm.WORD_MASK, resp.pkts >> 32, resp.bytes & cm.WORD_MASK,
                resp.bytes >> 32]

    # RESET VALUES
    # Once from done with error, once from busy with every result bit set
    full = cm.StatsResp(boundary=0xFFFF_FFFF, pkts=(1 << 40) - 1, bytes=(1 << 56) - 1)
    for status in (0b110, 0b001):
        await bench.write(cm.CNT_SEL, cm.WORD_MASK)
        await bench.write(cm.ERR_INJECT, cm.WORD_MASK)
        answer_with(full)
        await command(0b010)
        await finish()
        if status == 0b110:
            answer_with(cm.StatsResp(error=1, boundary=0xFFFF_FFFF))
            await command(0b001)
            await finish()
        else:
            bench.stats_answer = hold
            await command(0b001)
        await bench.apply({"stats_uncorrectable": 3, "stats_err_index": (0xFFF, 0xFFF)})
        await expect_read(bench, cm.CNT_STATUS, status, "CNT_STATUS before reset")
        await bench.reset()
        for addr in registers:
            await expect_read(bench, addr, 0, f"0x{addr:04x} after reset from CNT_STATUS 0b{status:03b}")
        await expect_read(bench, cm.VERSION, 0x0000_0101, "VERSION")
        await expect_read(bench, cm.ERR_INJECT, 0, "ERR_INJECT after reset")
        await expect_read(bench, cm.IRQ_STATUS, 0, "IRQ_STATUS after reset")
    held.clear()

    # A COMMAND AS THE FIRST ACCESS AFTER RESET
    for data in (0b001, 0b010, 0b100):
        counted = 0 if data == 0b100 else data
        answer_with(cm.StatsResp(boundary=0x20 + data, pkts=counted, bytes=64 * counted), latency=1)
        await bench.reset()
        released = bench.cycle
        entry = await bench.write(cm.CNT_CMD, data)
        await bench.edges(2)
        expect("requests after the first command", len(bench.requests), 1)
        cycle, request = bench.requests[0]
        if cycle - released > 4:
            raise BenchError(f"first command after reset issued {cycle - released} edges after the release")
        expect("first request", request, cm.StatsReq(clear=int(data == 0b010), clear_kind=int(data == 0b100)))
        expect("request edge", cycle, bench.landing(entry))
        await finish()
        await expect_read(bench, cm.CNT_STATUS, 0b010, "CNT_STATUS after the first command")
        await expect_read(bench, cm.CNT_BOUNDARY, 0x20 + data, "CNT_BOUNDARY after the first command")

    # CNT_SEL
    for bit in range(32):
        await bench.write(cm.CNT_SEL, 1 << bit)
        await expect_read(bench, cm.CNT_SEL, (1 << bit) & cm.CNT_SEL_MASK, f"CNT_SEL with bit {bit}")
    answer_with(cm.StatsResp())
    for kind in (0, 1):
        for ident in (0, 1, 0x555, 0xAAA, 0x800, 0xFFF):
            await bench.write(cm.CNT_SEL, (rng.getrandbits(15) << 17) | (kind << 16) | (rng.getrandbits(4) << 12)
                              | ident)
            request = await command(0b001)
            expect("request kind and id", (request.kind, request.id), (kind, ident))
            await finish()

    # HIGHEST SET BIT
    await bench.write(cm.CNT_SEL, 0x1_0123)
    for low in range(8):
        data = (rng.getrandbits(29) << 3) | low
        request = await command(data, expect_request=bool(low))
        if low:
            highest = low.bit_length() - 1
            expect(f"request for CNT_CMD bits 0b{low:03b}", request,
                   cm.StatsReq(kind=1, id=0x123, clear=int(highest == 1), clear_kind=int(highest == 2)))
            await finish()
        await expect_read(bench, cm.CNT_STATUS, 0b010, f"CNT_STATUS after CNT_CMD bits 0b{low:03b}")
        await expect_read(bench, cm.CNT_CMD, 0, "CNT_CMD read")
    for data in (0xFFFF_FFF8, 0x8, 0x8000_0000):
        await command(data, expect_request=False)

    # BUSY, DONE AND ERROR
    bench.stats_answer = hold
    await command(0b001)
    await expect_read(bench, cm.CNT_STATUS, 0b001, "CNT_STATUS while busy")
    for data in (0b001, 0b010, 0b100, 0b111, cm.WORD_MASK):
        await command(data, expect_request=False)
    await bench.write(cm.CNT_SEL, 0x0_0FFF)
    await expect_read(bench, cm.CNT_STATUS, 0b001, "CNT_STATUS after commands while busy")
    failed = cm.StatsResp(error=1, boundary=0x0BAD_0001)
    await bench.apply({"stats_resp_valid": 1, "stats_resp": failed})
    await expect_read(bench, cm.CNT_STATUS, 0b110, "CNT_STATUS after an error response")
    await expect_read(bench, cm.CNT_BOUNDARY, 0x0BAD_0001, "CNT_BOUNDARY after an error response")
    await command(0b010)
    await expect_read(bench, cm.CNT_STATUS, 0b001, "CNT_STATUS after a new command")
    good = cm.StatsResp(boundary=0x0600_0D00, pkts=0x12_3456_789A, bytes=0xBC_DEF0_1234_5678)
    await bench.apply({"stats_resp_valid": 1, "stats_resp": good})
    await expect_read(bench, cm.CNT_STATUS, 0b010, "CNT_STATUS after a good response")
    for addr, value in zip(results, result_words(good)):
        await expect_read(bench, addr, value, f"0x{addr:04x} after a good response")
    expect("held requests", [(request.kind, request.id) for request in held], [(1, 0x123), (0, 0xFFF)])

    # A COMMAND MEETING THE RESPONSE THAT ENDS BUSY
    for delta in SWEEP:
        await command(0b001)
        answer_at = bench.cycle + 2 + delta
        bench.at(answer_at, stats_resp_valid=1, stats_resp=good)
        count = len(bench.requests)
        entry = await bench.write(cm.CNT_CMD, 0b100)
        await bench.until(answer_at)
        await bench.edges(2)
        taken = len(bench.requests) - count
        expect(f"command landing at {bench.landing(entry)}, response at {answer_at}", taken,
               int(bench.landing(entry) > answer_at))
        if taken:
            await bench.apply({"stats_resp_valid": 1, "stats_resp": failed})
    if not bench.coincide["counter command and response"]:
        raise BenchError("no CNT_CMD write met a response in the same cycle")

    # RESULT REGISTERS
    patterns = [cm.StatsResp(boundary=0xFFFF_FFFF, pkts=(1 << 40) - 1, bytes=(1 << 56) - 1),
                cm.StatsResp(boundary=0x5555_5555, pkts=0x55_5555_5555, bytes=0x55_5555_5555_5555),
                cm.StatsResp(boundary=0xAAAA_AAAA, pkts=0xAA_AAAA_AAAA, bytes=0xAA_AAAA_AAAA_AAAA)]
    patterns += [cm.StatsResp(boundary=1 << bit % 32, pkts=1 << bit % 40, bytes=1 << bit) for bit in range(56)]
    patterns += [cm.StatsResp(boundary=rng.getrandbits(32)) for _ in range(4)]
    for resp in patterns:
        answer_with(resp, latency=rng.choice((1, 2, 5, 40)))
        await command(rng.choice((0b001, 0b010) if resp.pkts or resp.bytes else (0b100, 0b110, 0b101)))
        await finish()
        for addr, value in zip(results, result_words(resp)):
            await expect_read(bench, addr, value, f"0x{addr:04x} for {resp}")
    for addr in results + [cm.CNT_STATUS, cm.CNT_ERR_SLOT]:
        value, _ = await bench.read(addr)
        for data in (cm.WORD_MASK, 0, rng.getrandbits(32)):
            entry = await bench.write(addr, data)
            expect(f"write to read-only 0x{addr:04x}", entry["resp"], cm.OKAY)
        await expect_read(bench, addr, value, f"read-only 0x{addr:04x} after writes")

    # STROBES
    answer_with(cm.StatsResp())
    await bench.write(cm.CNT_SEL, 0x1_0456)
    for strb in range(15):
        entry = await bench.write(cm.CNT_CMD, 0b111, strb=strb)
        expect(f"CNT_CMD write with strobe 0x{strb:x}", entry["resp"], cm.SLVERR)
        entry = await bench.write(cm.CNT_SEL, 0x0_0789, strb=strb)
        expect(f"CNT_SEL write with strobe 0x{strb:x}", entry["resp"], cm.SLVERR)
    await expect_read(bench, cm.CNT_SEL, 0x1_0456, "CNT_SEL after partial writes")

    # UNCORRECTABLE COUNTER WORDS
    await bench.write(cm.CNT_ERR_CNT, 0)
    await bench.write(cm.IRQ_STATUS, cm.IRQ_MASK)
    total = 0
    slot = None
    cases = [(1, (0x123, 0x456)), (2, (0x123, 0x456)), (3, (0x321, 0x654)), (0, (0x777, 0x888))]
    cases += [(1, (1 << bit, 0)) for bit in range(cm.CNT_ID_W)]
    cases += [(2, (0, 1 << bit)) for bit in range(cm.CNT_ID_W)]
    cases += [(3, (0xFFF, 0)), (3, (0, 0xFFF)), (2, (0xFFF, 0xABC))]
    for pulses, indices in cases:
        await bench.apply({"stats_uncorrectable": pulses, "stats_err_index": indices},
                          {"stats_err_index": (indices[0] ^ 0xFFF, indices[1] ^ 0xFFF)})
        total += bin(pulses).count("1")
        if pulses:
            kind = 0 if pulses & 1 else 1
            slot = (1 << 31) | (kind << 16) | indices[kind]
        await expect_read(bench, cm.CNT_ERR_CNT, total, f"CNT_ERR_CNT after pulses 0b{pulses:02b}")
        await expect_read(bench, cm.CNT_ERR_SLOT, slot, f"CNT_ERR_SLOT after pulses 0b{pulses:02b} at {indices}")
    await expect_read(bench, cm.IRQ_STATUS, 1 << cm.CAUSE_CNT_UNCORRECTABLE, "IRQ_STATUS after counter errors")
    await expect_read(bench, cm.CNT_ERR_CNT, total, "second read of CNT_ERR_CNT")
    await bench.write(cm.CNT_ERR_CNT, rng.getrandbits(32))
    await expect_read(bench, cm.CNT_ERR_CNT, 0, "CNT_ERR_CNT after its clear")
    await expect_read(bench, cm.CNT_ERR_SLOT, slot, "CNT_ERR_SLOT after the count clear")
    await bench.quiet()
    await bench.check_all()


@cocotb.test(timeout_time=1500, timeout_unit="us")
async def settled_state(dut):
    """BANK_MAP, VALID_COUNT and TABLE_MODES hold the state between commands while the sources move."""
    bench = CsrBench(dut, seed=21)
    await bench.start()
    rng = bench.rng
    size = bench.size
    addrs = [cm.TABLE_MODES]
    addrs += [cm.BANK_MAP + 4 * k for k in range(size.bank_map_words)]
    addrs += [cm.VALID_COUNT + 4 * bank for bank in range(size.banks)]
    samples = [cm.TABLE_MODES, cm.BANK_MAP + 4 * (size.bank_map_words - 1), cm.VALID_COUNT + 4 * (size.banks - 1)]
    reset_view = cm.Settled(bank_map=((0, 0, 0),) * size.banks, valid_count=(0,) * size.banks)

    def sources(old):
        """A bank map, valid counts and table modes that differ from old in every field."""
        def other(draw, value):
            while True:
                new = draw()
                if new != value:
                    return new

        return {
            "managed": other(lambda: rng.getrandbits(4), old.managed),
            "frozen": other(lambda: rng.getrandbits(4), old.frozen),
            "bank_map": [other(lambda: (rng.getrandbits(1), rng.getrandbits(2), rng.randrange(size.banks)), entry)
                         for entry in old.bank_map],
            "valid_count": [other(lambda: rng.randrange(size.rows + 1), count) for count in old.valid_count],
        }

    def next_sources(old):
        """Sources that differ from old, with the valid counts held until they may move"""
        changes = sources(old)
        if not bench.counts_free():
            del changes["valid_count"]
        return changes

    def live():
        return cm.Settled.of(bench.status)

    def live_word(addr):
        view = cm.CsrModel(size)
        view.settled = live()
        return view.read(addr, bench.status)

    def expected(addr):
        return bench.model.read(addr, bench.status)

    async def read_settled(addr, what):
        """A read while the register view holds, checked against the model after it."""
        count = len(bench.read_log)
        data, resp = await bench.read(addr)
        expect(f"{what}: 0x{addr:04x}", (data, resp), (expected(addr), cm.OKAY))
        return bench.read_log[count]

    async def move_sources():
        while True:
            await bench.change_status(**next_sources(live()))

    # FIRST CYCLE AFTER RESET
    # The sources are away from their reset values, with a command executing
    # across the reset or not.
    for busy in (1, 0):
        for addr in samples:
            await bench.start_command(init_done=1)
            await bench.change_status(**sources(reset_view))
            await bench.change_status(busy=busy)
            await bench.reset()
            released = bench.cycle
            entry = await read_settled(addr, f"first read after reset, STATUS[1] {busy}")
            if entry["ar"] - released > 4:
                raise BenchError(f"first read after reset taken {entry['ar'] - released} edges after the release")
            if busy:
                expect(f"0x{addr:04x} after reset is the reset value", entry["data"],
                       cm.CsrModel(size).read(addr, bench.status))
                if entry["data"] == live_word(addr):
                    raise BenchError(f"0x{addr:04x}: the sources after reset equal their reset values")
                await bench.change_status(busy=0)
                await read_settled(addr, "first read after the command ends")
            expect(f"0x{addr:04x} once no command executes", expected(addr), live_word(addr))

    # READS DURING A COMMAND
    # The sources move at every edge while STATUS[1] is set, the valid counts
    # from COUNT_LEAD cycles after the rise, and every read returns the state
    # from before the command. The state after it is read as soon as
    # STATUS[1] falls.
    for command in range(3):
        await bench.edges(2)
        await bench.change_status(busy=1)
        mover = cocotb.start_soon(move_sources())
        moved = 0
        for addr in addrs:
            entry = await read_settled(addr, f"read during command {command}")
            moved += entry["data"] != live_word(addr)
        mover.cancel()
        if moved < len(addrs) // 2:
            raise BenchError(f"only {moved} of {len(addrs)} reads during command {command} met moved sources")
        fall = await bench.change_status(busy=0, **sources(live()))
        for index, addr in enumerate(addrs):
            entry = await read_settled(addr, f"read after command {command}")
            expect(f"0x{addr:04x} after command {command}", entry["data"], live_word(addr))
            if index == 0 and entry["ar"] > fall + 4:
                raise BenchError(f"first read after command {command} taken at edge {entry['ar']}, "
                                 f"STATUS[1] fell at {fall}")

    # BACK-TO-BACK READS ACROSS THE EDGES OF STATUS[1]
    # A read returns the state before or after the command, and once a read
    # has returned the state after, no later read returns the one before.
    spans = {"rise": 0, "fall": 0}
    for delta in SWEEP:
        for addr in samples:
            await bench.start_command()
            await bench.change_status(busy=0, **sources(live()))
            await bench.edges(2)
            before = expected(addr)
            count = len(bench.read_log)
            for _ in range(STREAM_READS):
                bench.axil.init_read(addr, 4)
            await bench.edges(delta + 2)
            rise = await bench.change_status(busy=1)
            for _ in range(8 + delta):
                await bench.change_status(**next_sources(live()))
            fall = await bench.change_status(busy=0, **sources(bench.model.settled))
            await bench.edges(2)
            after = expected(addr)
            if after == before:
                raise BenchError(f"0x{addr:04x} reads 0x{after:08x} both before and after the command")
            await bench.axil.wait_read()
            await bench.edges(2)
            reads = bench.read_log[count:]
            expect("reads in the stream", len(reads), STREAM_READS)
            states = []
            for read in reads:
                if read["data"] not in (before, after):
                    raise BenchError(f"read of 0x{addr:04x} from edge {read['ar']} to {read['r']} returned "
                                     f"0x{read['data']:08x}, expected 0x{before:08x} or 0x{after:08x}")
                states.append(read["data"] == after)
                spans["rise"] += read["ar"] <= rise <= read["r"]
                spans["fall"] += read["ar"] <= fall <= read["r"]
            if states != sorted(states):
                raise BenchError(f"reads of 0x{addr:04x} went back to the state before the command")
            if not states[-1]:
                raise BenchError(f"no read of 0x{addr:04x} returned the state after the command")
            if states[0]:
                raise BenchError(f"no read of 0x{addr:04x} returned the state before the command")
    for edge, count in spans.items():
        if not count:
            raise BenchError(f"no read spanned the {edge} of STATUS[1]")
    await bench.quiet()
    await bench.check_all()
