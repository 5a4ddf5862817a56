import cocotb

from test_top_counters import run_acl_tie, run_byte_carry, run_hot_flow, run_moves, run_random


@cocotb.test(timeout_time=40000, timeout_unit="us")
async def counters_random_long(dut):
    await run_random(dut, seed=0xC101, lookups=30000)


@cocotb.test(timeout_time=40000, timeout_unit="us")
async def counters_random_long_second(dut):
    await run_random(dut, seed=0xC102, lookups=30000)


@cocotb.test(timeout_time=40000, timeout_unit="us")
async def counters_hot_flow_long(dut):
    await run_hot_flow(dut, seed=0xC103, lookups=20000)


@cocotb.test(timeout_time=60000, timeout_unit="us")
async def counters_moves_long(dut):
    await run_moves(dut, seed=0xC104, updates=96)


@cocotb.test(timeout_time=40000, timeout_unit="us")
async def counters_acl_tie_long(dut):
    await run_acl_tie(dut, seed=0xC105, updates=120)


@cocotb.test(timeout_time=400000, timeout_unit="us")
async def counters_byte_carry_long(dut):
    """2^32 / 16,383 is 262,160 lookups, so the byte counts carry into CNT_BYTE_HI."""
    await run_byte_carry(dut, seed=0xC106, lookups=270000)
