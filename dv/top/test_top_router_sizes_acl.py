import cocotb

from test_top_router_sizes import acl_sizes
from solmodel import Table


@cocotb.test(timeout_time=20000, timeout_unit="us")
async def router_sizes_acl(dut):
    """A4 and A6 at 95% of two banks each, commit latency against 384 cycles."""
    await acl_sizes(dut, 613, {Table.A4: [8, 9], Table.A6: [10, 11]}, 12, "router size ACL, release")
