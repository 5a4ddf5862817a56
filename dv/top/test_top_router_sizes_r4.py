import cocotb

from test_top_router_sizes import route_sizes
from solmodel import Table


@cocotb.test(timeout_time=40000, timeout_unit="us")
async def router_sizes_r4(dut):
    """R4 at 95% of eight banks with chains up to six, commit latency against 256 cycles."""
    await route_sizes(dut, 611, Table.R4, list(range(8)), Table.A4, 8, 250, "router size R4, release, 8 banks")
