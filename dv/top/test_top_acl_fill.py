import cocotb

from test_top_acl import run_fill
from solmodel import RELEASE, Table
from solmodel.spec import NUM_CLASSES


@cocotb.test(timeout_time=2500, timeout_unit="us")
async def acl_fill_a4(dut):
    """A4 in one bank (128 rules over all 64 classes) to 95%, then to full."""
    await run_fill(dut, RELEASE, seed=83, table=Table.A4, banks=[12], fill=0.95, commands=30,
                   classes=list(range(NUM_CLASSES)))
