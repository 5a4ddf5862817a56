import cocotb

import test_top_random
import test_top_smoke
from solmodel import LAYOUT


@cocotb.test(timeout_time=200, timeout_unit="us")
async def layout_smoke(dut):
    await test_top_smoke.run_smoke(dut, LAYOUT)


@cocotb.test(timeout_time=800, timeout_unit="us")
async def layout_random(dut):
    await test_top_random.random_run(dut, seed=3003, lookups=3000, config=LAYOUT)
