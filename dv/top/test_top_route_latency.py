import cocotb

from commit_aim import CommitAimer, route_aim
from test_top_route import ROUTE_COMMIT_BOUND, RouteBench, build_config
from solgen import MAX_CHAIN
from solmodel import ChainForest, Status, Table, bank_move
from solmodel.spec import COMPACT, DEST_NONE

FILL = 0.95
AIMED = 40


async def latency_phase(bench, table, route_banks, acl_table, acl_bank, updates, what):
    """A table at 95% with chains up to six, updated under a lookup every cycle with ACL updates between."""
    env = bench.env
    view = await bench.manage(table, route_banks, defaults=table == Table.R6)
    await bench.manage_acl(acl_table, [acl_bank])
    acl = bench.acl
    bench.sparse()
    bench.traffic()

    # One chain of six in every table, so that the moves reach the bound
    for key in view.family(chain=MAX_CHAIN):
        await bench.paced(view.insert(key))
    for key in view.build(int(FILL * view.capacity) - len(view.live)):
        await bench.paced(view.insert(key))
    for _ in range(int(FILL * acl.capacity(acl_table))):
        await bench.paced(acl.insert(acl_table))
    await bench.drain()
    longest = ChainForest(table, view.live).longest_chain()
    if longest != MAX_CHAIN:
        env.error(f"{what}: the generated table's longest chain is {longest}, not {MAX_CHAIN}")

    await bench.dense()
    bench.start_measuring()
    for _ in range(updates):
        if bench.rng.random() < 0.2:
            await bench.paced(acl.random_command(acl_table, FILL))
        else:
            await bench.paced(view.update(FILL))
    await bench.drain()

    # Route updates one at a time, each under lookups aimed at the route it changes
    aimer = CommitAimer(env, bench.request)
    env.stop_traffic()
    env.start_traffic(aimer.request)
    for _ in range(AIMED):
        beats, aim = route_aim(aimer, view, FILL)
        if aim is None:
            await bench.run(beats)
        else:
            await aimer.run(aim)
    await bench.quiet()
    first = next(record.index for record in env.lookups if record.cycle >= bench.measure_from)
    if env.request_gaps(first):
        env.error(f"{what}: {env.request_gaps(first)} cycles without a request, so the stamps are not exact")
    return [bench.report(table, what), aimer.report(table, ROUTE_COMMIT_BOUND[table], f"{what}, aimed lookups")]


async def empty(bench, table, banks, acl_table, acl_bank):
    view = bench.views[table]
    bench.traffic()
    for key in view.keys():
        await bench.paced(view.delete(key))
    for rule_id in bench.acl.rules_of(acl_table):
        await bench.paced(bench.acl.delete(acl_table, rule_id))
    await bench.drain()
    await bench.quiet()
    await bench.release(table, banks)
    await bench.expect(bank_move(bench.tag(), acl_bank, DEST_NONE), Status.OK)
    bench.acl = None


@cocotb.test(timeout_time=6000, timeout_unit="us")
async def route_latency(dut):
    """Commit latency of every route update on generated tables at 95%, one table at a time."""
    config = build_config(dut)
    bench = await RouteBench.start(dut, seed=501, config=config)
    lines = []
    if config.num_banks < 4:
        lines.extend(await latency_phase(bench, Table.R4, [0], Table.A4, 1, 300, "latency R4, layout, 1 bank"))
        await empty(bench, Table.R4, [0], Table.A4, 1)
        lines.extend(await latency_phase(bench, Table.R6, [1], Table.A6, 0, 200, "latency R6, layout, 1 bank"))
    elif config == COMPACT:
        # Eight banks of 32 rows hold the entries of one release bank. R6 takes other banks, so R4 is not emptied
        # first, to save run time.
        lines.extend(await latency_phase(bench, Table.R4, list(range(8)), Table.A4, 8, 250,
                                         "latency R4, compact, 8 banks"))
        lines.extend(await latency_phase(bench, Table.R6, list(range(9, 15)), Table.A6, 15, 250,
                                         "latency R6, compact, 6 banks"))
    else:
        lines.extend(await latency_phase(bench, Table.R4, [3], Table.A4, 7, 250, "latency R4, release, 1 bank"))
        await empty(bench, Table.R4, [3], Table.A4, 7)
        lines.extend(await latency_phase(bench, Table.R6, [4, 5], Table.A6, 8, 250,
                                         "latency R6, release, 2 banks"))
    for line in lines:
        if line:
            bench.env.log.info("SUMMARY %s", line)
    await bench.finish()
