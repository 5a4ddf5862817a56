import cocotb

from test_top_router_sizes import route_sizes
from solmodel import Table


@cocotb.test(timeout_time=20000, timeout_unit="us")
async def router_sizes_r6(dut):
    """R6 at 95% of four banks with chains up to six, commit latency against 640 cycles."""
    await route_sizes(dut, 612, Table.R6, [4, 5, 6, 7], Table.A6, 8, 300, "router size R6, release, 4 banks")
