import cocotb

from test_top_route import RouteBench, s2_keys
from solmodel import LAYOUT, Status, Table

FILL_ORDERS = ("shortest first", "longest first", "random")


def ordered(bench, keys, order):
    if order == "shortest first":
        return sorted(keys, key=lambda key: key.length)
    if order == "longest first":
        return sorted(keys, key=lambda key: -key.length)
    keys = list(keys)
    bench.rng.shuffle(keys)
    return keys


async def fill_and_empty(bench, table, banks, order):
    """Every slot through the engine, one insert past full, a rewrite, then every route deleted."""
    env = bench.env
    bench.records = []
    view = await bench.manage(table, banks)
    bench.sparse()
    bench.traffic()
    keys = ordered(bench, view.build(view.capacity), order)
    await bench.fill(table, keys)
    await bench.dense()
    stored = len(env.model.routes[table])
    if stored != view.capacity:
        env.error(f"{table.name} filled {order} holds {stored} routes, expected {view.capacity}")
    await bench.expect(view.insert(view.new_key()), Status.TABLE_FULL, moves=0)
    await bench.expect(view.insert(bench.rng.choice(view.keys())), Status.OK, moves=0)
    bench.report(table, f"{table.name} filled {order}")
    bench.sparse()
    leaving = view.keys()
    bench.rng.shuffle(leaving)
    for key in leaving:
        await bench.paced(view.delete(key))
    await bench.drain()
    await bench.quiet()
    await bench.release(table, banks)


@cocotb.test(timeout_time=3000, timeout_unit="us")
async def route_fill_orders(dut):
    """R4 and R6 over both banks filled to every slot in three insert orders."""
    bench = await RouteBench.start(dut, seed=401, config=LAYOUT)
    for table in (Table.R4, Table.R6):
        for order in FILL_ORDERS:
            await fill_and_empty(bench, table, [0, 1], order)
    await bench.finish()


@cocotb.test(timeout_time=1500, timeout_unit="us")
async def route_fill_short_prefix_last(dut):
    """The last free slot taken by a new short prefix over several chains."""
    bench = await RouteBench.start(dut, seed=402, config=LAYOUT)
    env = bench.env
    view = await bench.manage(Table.R4, [1, 0])
    bench.sparse()
    bench.traffic()
    chains = s2_keys(view, 21)
    short = chains[0]
    leaves = sorted(chains[1:], key=lambda key: -key.length)
    view.vrfs = [22, 23]
    others = view.build(view.capacity - len(chains))
    view.vrfs = [21, 22, 23]
    await bench.fill(Table.R4, others + leaves)
    await bench.dense()
    record = await bench.expect(view.insert(short), Status.OK)
    bench.lapse_note(record, f"last slot taken by /{short.length} over four chains")
    if len(env.model.routes[Table.R4]) != view.capacity:
        env.error(f"R4 holds {len(env.model.routes[Table.R4])} routes after the last insert, not {view.capacity}")
    await bench.expect(view.insert(view.new_key()), Status.TABLE_FULL, moves=0)
    bench.report(Table.R4, "short prefix into the last slot")
    await bench.finish()


@cocotb.test(timeout_time=3000, timeout_unit="us")
async def route_flap(dut):
    """Sibling /32s inserted and deleted two thousand times at 95% full, lookups in one cycle of five."""
    bench = await RouteBench.start(dut, seed=403, config=LAYOUT)
    view = await bench.manage(Table.R4, [0, 1])
    bench.sparse()
    bench.traffic()
    await bench.fill(Table.R4, view.build(int(0.95 * view.capacity) - 2))
    parent = view.key(31, 0xC6336400, 24)
    view.vrfs.append(31)
    await bench.expect(view.insert(parent), Status.OK)
    siblings = [view.key(31, 0xC6336400 | host, 32) for host in (0x10, 0x11)]
    for round_index in range(500):
        first, second = siblings if round_index % 2 else siblings[::-1]
        await bench.paced(view.insert(first))
        await bench.paced(view.insert(second))
        await bench.paced(view.delete(first))
        await bench.paced(view.delete(second))
    await bench.drain()
    bench.report(Table.R4, "flap of sibling /32s")
    await bench.finish()
