import cocotb

import test_top_scrub
from solmodel import LAYOUT


@cocotb.test(timeout_time=200, timeout_unit="us")
async def layout_scrub_parity(dut):
    await test_top_scrub.run_parity(dut, LAYOUT, seed=171, recheck=True)


@cocotb.test(timeout_time=200, timeout_unit="us")
async def layout_scrub_shadow(dut):
    await test_top_scrub.run_shadow(dut, LAYOUT, seed=172)


@cocotb.test(timeout_time=200, timeout_unit="us")
async def layout_scrub_control(dut):
    await test_top_scrub.run_control(dut, LAYOUT, seed=173)


@cocotb.test(timeout_time=200, timeout_unit="us")
async def layout_scrub_repair_in_traffic(dut):
    await test_top_scrub.run_repair_in_traffic(dut, LAYOUT, seed=174)
