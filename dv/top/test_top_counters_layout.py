import cocotb

from test_top_counters import run_alias, run_clear_sweep, run_hot_flow, run_reset


@cocotb.test(timeout_time=4000, timeout_unit="us")
async def counters_hot_flow_layout(dut):
    await run_hot_flow(dut, seed=0xC202, lookups=1200)


@cocotb.test(timeout_time=8000, timeout_unit="us")
async def counters_clear_sweep_layout(dut):
    await run_clear_sweep(dut, seed=0xC203)


@cocotb.test(timeout_time=4000, timeout_unit="us")
async def counters_reset_layout(dut):
    await run_reset(dut, seed=0xC207)


@cocotb.test(timeout_time=4000, timeout_unit="us")
async def counters_alias_layout(dut):
    """Ids 128 apart share a counter in the layout build."""
    await run_alias(dut, seed=0xC208, lookups=1200)
