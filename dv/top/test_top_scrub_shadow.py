import cocotb

import test_top_scrub
from tcam_env import build_config
from solmodel import RELEASE


@cocotb.test(timeout_time=500, timeout_unit="us")
async def scrub_shadow(dut):
    """Every row of a shadow quad, or at the release size only the first one, since each pass takes long there."""
    config = build_config(dut)
    if config == RELEASE:
        await test_top_scrub.run_shadow(dut, config, offsets=[0], recheck=False)
    else:
        await test_top_scrub.run_shadow(dut, config)
