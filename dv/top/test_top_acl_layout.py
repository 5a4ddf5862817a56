import cocotb

from test_top_acl import run_fill
from solmodel import LAYOUT, Table
from solmodel.spec import NUM_CLASSES


@cocotb.test(timeout_time=1500, timeout_unit="us")
async def layout_acl_fill_a4(dut):
    """A4 over both banks of the layout build, to 95% and then to full."""
    await run_fill(dut, LAYOUT, seed=183, table=Table.A4, banks=[1, 0], fill=0.95, commands=40,
                   classes=list(range(NUM_CLASSES)))


@cocotb.test(timeout_time=1500, timeout_unit="us")
async def layout_acl_fill_a6(dut):
    """A6 in one bank of the layout build, to full."""
    await run_fill(dut, LAYOUT, seed=184, table=Table.A6, banks=[0], fill=0.95, commands=30)
