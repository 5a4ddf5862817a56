import cocotb

import test_top_random


@cocotb.test(timeout_time=800, timeout_unit="us")
async def random_from_random_state(dut):
    """The random stream on a design whose flops start from random values."""
    await test_top_random.random_run(dut, seed=4004, lookups=2000)
