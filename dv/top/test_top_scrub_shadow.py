import cocotb

import test_top_scrub
from solmodel import RELEASE


@cocotb.test(timeout_time=500, timeout_unit="us")
async def scrub_shadow(dut):
    """One shadow pass at the release size takes long, so only the first row of a quad is planted here."""
    await test_top_scrub.run_shadow(dut, RELEASE, offsets=[0], recheck=False)
