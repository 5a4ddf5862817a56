import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

from result_model import (
    AD_DELAY,
    AD_W,
    EVENT_DELAY,
    META_W,
    PKT_LEN_W,
    RESULT_DELAY,
    SEQ_W,
    STATS_FIELDS,
    TBL_A4,
    TBL_A6,
    TBL_R4,
    TBL_R6,
    WINNER_DELAY,
    WIN_SLOT_W,
    Lookup,
    unpack,
)

CLOCK_NS = 2.5


class Bench:
    def __init__(self, dut, rng):
        self.dut = dut
        self.rng = rng
        self.cycle = 0
        self.schedule = {}  # cycle -> lookup presented at stage 5
        self.results = 0
        self.stats = 0
        self.seq = 0

    async def start(self):
        Clock(self.dut.clk, CLOCK_NS, unit="ns").start()
        self.drive_idle()
        self.dut.rst_n.value = 0
        for _ in range(3):
            await RisingEdge(self.dut.clk)
        await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 1

    def drive_idle(self):
        dut = self.dut
        dut.keybld_result_meta_q5.value = 0
        dut.prio_adram_route_win_q8.value = 0
        dut.prio_adram_acl_win_q8.value = 0
        dut.adram_result_route_data_q10.value = 0
        dut.adram_result_acl_data_q10.value = 0
        dut.adram_result_route_err_q10.value = 0
        dut.adram_result_acl_err_q10.value = 0

    def random_lookup(self, **overrides):
        rng = self.rng
        self.seq += 1
        lookup = Lookup(
            seq=self.seq,
            tag=rng.getrandbits(16),
            route_en=int(rng.random() < 0.8),
            route_table=rng.choice((TBL_R4, TBL_R6)),
            acl_en=int(rng.random() < 0.8),
            acl_table=rng.choice((TBL_A4, TBL_A6)),
            default_next_hop=rng.getrandbits(20),
            default_action=rng.getrandbits(24),
            pkt_len=rng.getrandbits(PKT_LEN_W),
            route_win=int(rng.random() < 0.6),
            acl_win=int(rng.random() < 0.6),
            route_ad=rng.getrandbits(AD_W),
            acl_ad=rng.getrandbits(AD_W),
        )
        lookup.route_err = int(lookup.route_win and rng.random() < 0.1)
        lookup.acl_err = int(lookup.acl_win and rng.random() < 0.1)
        for name, value in overrides.items():
            setattr(lookup, name, value)
        return lookup

    async def step(self, lookup=None):
        await FallingEdge(self.dut.clk)
        self.check()
        self.drive(lookup)
        self.cycle += 1

    def drive(self, lookup):
        dut = self.dut
        rng = self.rng
        if lookup is not None:
            self.schedule[self.cycle] = lookup
        # The valid bit is the top bit of the meta word.
        dut.keybld_result_meta_q5.value = lookup.meta_word() if lookup else rng.getrandbits(META_W - 1)
        # Bubbles carry random winners and data, which must have no effect.
        at_winner = self.schedule.get(self.cycle - WINNER_DELAY)
        route_win = at_winner.route_win if at_winner else rng.getrandbits(1)
        acl_win = at_winner.acl_win if at_winner else rng.getrandbits(1)
        dut.prio_adram_route_win_q8.value = (route_win << WIN_SLOT_W) | rng.getrandbits(WIN_SLOT_W)
        dut.prio_adram_acl_win_q8.value = (acl_win << WIN_SLOT_W) | rng.getrandbits(WIN_SLOT_W)
        at_data = self.schedule.get(self.cycle - AD_DELAY)
        if at_data:
            dut.adram_result_route_data_q10.value = at_data.route_ad
            dut.adram_result_acl_data_q10.value = at_data.acl_ad
            dut.adram_result_route_err_q10.value = at_data.route_err
            dut.adram_result_acl_err_q10.value = at_data.acl_err
        else:
            dut.adram_result_route_data_q10.value = rng.getrandbits(AD_W)
            dut.adram_result_acl_data_q10.value = rng.getrandbits(AD_W)
            dut.adram_result_route_err_q10.value = rng.getrandbits(1)
            dut.adram_result_acl_err_q10.value = rng.getrandbits(1)

    def check(self):
        dut = self.dut
        expected = self.schedule.get(self.cycle - RESULT_DELAY)
        tvalid = int(dut.m_axis_res_tvalid.value)
        assert tvalid == (expected is not None), f"cycle {self.cycle}: tvalid {tvalid}"
        if expected is not None:
            seen = dut.m_axis_res_tdata.value
            assert seen.is_resolvable, f"cycle {self.cycle}: tdata {seen}"
            assert int(seen) == expected.result(), (
                f"cycle {self.cycle} seq {expected.seq}: tdata {int(seen):#018x}, "
                f"expected {expected.result():#018x}"
            )
            user = dut.m_axis_res_tuser.value
            assert user.is_resolvable, f"cycle {self.cycle}: tuser {user}"
            assert int(user) == expected.user(), (
                f"cycle {self.cycle} seq {expected.seq}: tuser {int(user):#08x}, "
                f"expected {expected.user():#08x}"
            )
            self.results += 1
        at_events = self.schedule.get(self.cycle - EVENT_DELAY)
        lookups, hits = at_events.events() if at_events else (0, 0)
        assert int(dut.result_csr_lookup_q11.value) == lookups, f"cycle {self.cycle}: lookup events"
        assert int(dut.result_csr_hit_q11.value) == hits, f"cycle {self.cycle}: hit events"
        self.check_stats(at_events)

    def check_stats(self, expected):
        word = self.dut.result_stats_upd_q11.value
        if expected is None:
            # Without a lookup only valid and win are defined, and both are 0.
            # The text of the word is most significant bit first.
            text = str(word)
            assert text[0] == "0" and text[1 + SEQ_W : 3 + SEQ_W] == "00", (
                f"cycle {self.cycle}: stats update without a lookup {text}"
            )
            return
        assert word.is_resolvable, f"cycle {self.cycle}: stats update {word}"
        seen = unpack(STATS_FIELDS, int(word))
        wanted = expected.stats_update()
        assert seen == wanted, f"cycle {self.cycle} seq {expected.seq}: stats {seen}, expected {wanted}"
        self.stats += 1

    async def flush(self):
        for _ in range(RESULT_DELAY + 2):
            await self.step()


@cocotb.test()
async def test_latency_back_to_back(dut):
    """One lookup per cycle, then single lookups with gaps; every result
    appears exactly 11 cycles after stage 5."""
    bench = Bench(dut, random.Random(301))
    await bench.start()
    for _ in range(40):
        await bench.step(bench.random_lookup())
    for gap in range(1, 14):
        await bench.step(bench.random_lookup())
        for _ in range(gap):
            await bench.step()
    await bench.flush()
    assert bench.results == 40 + 13


@cocotb.test()
async def test_defaults(dut):
    """Misses and disabled tables take the profile's defaults, and a
    disabled table never reports a hit or a lookup."""
    bench = Bench(dut, random.Random(302))
    await bench.start()
    cases = [
        dict(route_en=1, acl_en=1, route_win=0, acl_win=0),
        dict(route_en=0, acl_en=0, route_win=1, acl_win=1),
        dict(route_en=0, acl_en=1, route_win=1, acl_win=0),
        dict(route_en=1, acl_en=0, route_win=0, acl_win=1),
        dict(route_en=0, acl_en=0, route_win=1, acl_win=1, route_err=1, acl_err=1),
    ]
    for case in cases * 4:
        await bench.step(bench.random_lookup(**case))
    await bench.flush()


@cocotb.test()
async def test_hits_and_errors(dut):
    bench = Bench(dut, random.Random(303))
    await bench.start()
    cases = [
        dict(route_en=1, acl_en=1, route_win=1, acl_win=1, route_err=0, acl_err=0),
        dict(route_en=1, acl_en=1, route_win=1, acl_win=1, route_err=1, acl_err=0),
        dict(route_en=1, acl_en=1, route_win=1, acl_win=1, route_err=0, acl_err=1),
        dict(route_en=1, acl_en=1, route_win=1, acl_win=1, route_err=1, acl_err=1),
        dict(route_en=1, acl_en=1, route_win=0, acl_win=0, route_err=1, acl_err=1),
    ]
    for case in cases * 4:
        await bench.step(bench.random_lookup(**case))
    await bench.flush()
    assert bench.stats == 20


@cocotb.test()
async def test_random(dut):
    bench = Bench(dut, random.Random(304))
    await bench.start()
    for _ in range(8000):
        lookup = bench.random_lookup() if bench.rng.random() < 0.8 else None
        await bench.step(lookup)
    await bench.flush()
    assert bench.results > 6000
    assert bench.stats == bench.results


@cocotb.test()
async def test_reset_mid_traffic(dut):
    """Lookups in flight at reset give no result, and a lookup in the first
    cycle after reset gets its result 11 cycles later."""
    bench = Bench(dut, random.Random(305))
    await bench.start()
    for _ in range(30):
        await bench.step(bench.random_lookup())
    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    bench.drive_idle()
    await RisingEdge(dut.clk)
    await FallingEdge(dut.clk)
    assert dut.m_axis_res_tvalid.value == 0
    assert dut.result_csr_lookup_q11.value == 0
    await RisingEdge(dut.clk)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    bench.schedule.clear()
    bench.cycle += 1000
    bench.drive(bench.random_lookup())
    bench.cycle += 1
    for _ in range(30):
        await bench.step(bench.random_lookup() if bench.rng.random() < 0.7 else None)
    await bench.flush()
