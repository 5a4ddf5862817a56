import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge
from cocotb.types import LogicArray

from prio_model import ACL_TABLES, ENTRY_ROWS, ROUTE_TABLES, TBL_A4, TBL_A6, TBL_R4, TBL_R6, MapEntry, Winner, lookup

TABLE_BITS = 2


class PrioBench:
    def __init__(self, dut):
        self.dut = dut
        self.bank_bits = len(dut.route_bank)
        self.entry_bits = 1 + TABLE_BITS + self.bank_bits
        self.banks = len(dut.bank_map) // self.entry_bits
        self.rows = len(dut.match) // self.banks
        self.expected = deque()
        self.cycle = 0
        self.checked = 0
        self.hits = {"route": 0, "acl": 0}
        self.last = (Winner(), Winner())

    # DRIVE AND CHECK
    def drive(self, matches, bank_map):
        vector = 0
        for bank, match in enumerate(matches):
            vector |= match << (bank * self.rows)
        packed = 0
        for bank, entry in enumerate(bank_map):
            field = (int(entry.assigned) << (TABLE_BITS + self.bank_bits)) | (entry.table << self.bank_bits) | entry.rank
            packed |= field << (bank * self.entry_bits)
        self.dut.match.value = vector
        self.dut.bank_map.value = packed

    def value(self, handle, name):
        value = handle.value
        assert value.is_resolvable, f"cycle {self.cycle}: {name} is unknown ({value})"
        return value.to_unsigned() if isinstance(value, LogicArray) else int(value)

    def check_winner(self, kind, expected):
        dut = self.dut
        hit = self.value(getattr(dut, f"{kind}_hit"), f"{kind}_hit")
        seen = Winner(bool(hit))
        if hit:
            seen = Winner(True, self.value(getattr(dut, f"{kind}_bank"), f"{kind}_bank"),
                          self.value(getattr(dut, f"{kind}_row"), f"{kind}_row"))
            self.hits[kind] += 1
        assert seen == expected, f"cycle {self.cycle}: {kind} winner {seen}, expected {expected}"
        return seen

    def check(self, expected):
        route, acl = expected
        self.last = (self.check_winner("route", route), self.check_winner("acl", acl))
        self.checked += 1

    async def step(self, matches=None, bank_map=None, release_reset=False):
        """Drive one lookup's stage 6 inputs and check the winners that are due.

        A lookup driven before edge n leaves its winners after edge n + 1."""
        matches = matches or [0] * self.banks
        bank_map = bank_map or [MapEntry()] * self.banks
        await FallingEdge(self.dut.clk)
        self.drive(matches, bank_map)
        if release_reset:
            self.dut.rst_n.value = 1
        self.expected.append(lookup(matches, bank_map, self.rows))
        await RisingEdge(self.dut.clk)
        await ReadOnly()
        self.cycle += 1
        if len(self.expected) > 1:
            self.check(self.expected.popleft())
        return self.last

    async def reset(self, cycles=2):
        """Reset in mid-traffic, with the inputs left as they are. Lookups
        in flight are dropped."""
        await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 0
        self.expected.clear()
        for _ in range(cycles):
            await RisingEdge(self.dut.clk)
            await ReadOnly()
            self.check((Winner(), Winner()))
        self.expected.append((Winner(), Winner()))

    async def search(self, matches, bank_map):
        """One lookup followed by an idle cycle; returns its winners."""
        await self.step(matches, bank_map)
        return await self.step()

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
        self.drive([0] * self.banks, [MapEntry()] * self.banks)
        dut.rst_n.value = 0
        for _ in range(3):
            await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        self.expected.append((Winner(), Winner()))

    def rows_set(self, *rows):
        return sum(1 << row for row in rows)


async def new_bench(dut):
    bench = PrioBench(dut)
    await bench.start()
    return bench


def single_table_map(bench, tables):
    """Banks 0, 1, ... each in the given table at rank 0, the rest unassigned."""
    bank_map = [MapEntry()] * bench.banks
    for bank, table in enumerate(tables):
        bank_map[bank] = MapEntry(True, table, 0)
    return bank_map


# DIRECTED TESTS
@cocotb.test()
async def entry_widths(dut):
    bench = await new_bench(dut)
    quiet = [0] * bench.banks
    cases = [
        # table, matching rows, base row of the first whole entry
        (TBL_R4, [7, 3, 12], 3),
        (TBL_R6, [1, 2, 3, 5, 6, 9, 10, 11], 2),
        (TBL_R6, [1, 2, 5, 6], None),
        (TBL_A4, [0, 3, 4, 6, 7], 6),
        (TBL_A6, [2, 3, 4, 5, 8, 9, 10, 11], 8),
        (TBL_A6, [4, 5, 6, 12, 13, 15], None),
        (TBL_A6, [0, 1, 2, 3], 0),
    ]
    for table, rows, base in cases:
        matches = list(quiet)
        matches[0] = bench.rows_set(*rows)
        route, acl = await bench.search(matches, single_table_map(bench, [table]))
        winner = route if table in ROUTE_TABLES else acl
        other = acl if table in ROUTE_TABLES else route
        assert not other.hit
        if base is None:
            assert not winner.hit, f"table {table}: hit on rows {rows}"
        else:
            assert winner == Winner(True, 0, base), f"table {table}: {winner}"
    assert bench.checked > len(cases)


@cocotb.test()
async def last_quad(dut):
    bench = await new_bench(dut)
    last = bench.rows - 4
    for table, rows, base in [
        (TBL_A6, [last, last + 1, last + 2, last + 3], last),
        (TBL_A6, [last - 1, last, last + 1, last + 2], None),
        (TBL_A4, [last + 2, last + 3], last + 2),
        (TBL_R6, [last + 1, last + 2, last + 3], last + 2),
        (TBL_R4, [bench.rows - 1], bench.rows - 1),
    ]:
        matches = [0] * bench.banks
        bank = bench.banks - 1
        matches[bank] = bench.rows_set(*rows)
        bank_map = [MapEntry()] * bench.banks
        bank_map[bank] = MapEntry(True, table, 0)
        route, acl = await bench.search(matches, bank_map)
        winner = route if table in ROUTE_TABLES else acl
        expected = Winner(True, bank, base) if base is not None else Winner()
        assert winner == expected, f"table {table}: {winner}"


def permuted_map(rng, banks):
    """Every table gets some banks with permuted ranks, and some banks stay
    unassigned. Below four banks the banks share one random table half of
    the time and take random tables otherwise."""
    order = list(range(banks))
    rng.shuffle(order)
    bank_map = [MapEntry()] * banks
    tables = [TBL_R4, TBL_R6, TBL_A4, TBL_A6]
    owners = {table: [] for table in tables}
    shared = rng.choice(tables) if rng.random() < 0.5 else None
    for position, bank in enumerate(order):
        if banks >= 4:
            if position < banks // 8:
                continue
            owners[tables[position % len(tables)]].append(bank)
        elif shared is not None:
            owners[shared].append(bank)
        elif rng.random() < 0.9:
            owners[rng.choice(tables)].append(bank)
    for table, members in owners.items():
        ranks = list(range(len(members)))
        rng.shuffle(ranks)
        for bank, rank in zip(members, ranks):
            bank_map[bank] = MapEntry(True, table, rank)
    return bank_map


@cocotb.test()
async def bank_order(dut):
    bench = await new_bench(dut)
    rng = random.Random(21)
    for _ in range(8):
        bank_map = permuted_map(rng, bench.banks)
        for route_table in ROUTE_TABLES:
            for acl_table in ACL_TABLES:
                for _ in range(6):
                    matches = [0] * bench.banks
                    for bank, entry in enumerate(bank_map):
                        if entry.assigned and entry.table in (route_table, acl_table) and rng.random() < 0.5:
                            base = rng.randrange(bench.rows // 4) * 4
                            matches[bank] = 0xF << base
                    route, acl = await bench.search(matches, bank_map)

                    # the hit bank of lowest rank wins, whatever its bank number
                    for winner, table in ((route, route_table), (acl, acl_table)):
                        hit_ranks = [e.rank for b, e in enumerate(bank_map) if e.assigned and e.table == table and matches[b]]
                        assert winner.hit == bool(hit_ranks)
                        if hit_ranks:
                            assert bank_map[winner.bank].rank == min(hit_ranks)
                            assert bank_map[winner.bank].table == table
    assert min(bench.hits.values()) > 5, f"too few hits: {bench.hits}"


@cocotb.test()
async def all_rows_match(dut):
    bench = await new_bench(dut)
    everything = (1 << bench.rows) - 1
    rng = random.Random(22)
    bank_map = permuted_map(rng, bench.banks)
    for route_table, acl_table in ((TBL_R4, TBL_A4), (TBL_R6, TBL_A6)):
        matches = [everything if e.assigned and e.table in (route_table, acl_table) else 0 for e in bank_map]
        route, acl = await bench.search(matches, bank_map)
        for winner, table in ((route, route_table), (acl, acl_table)):
            if any(e.assigned and e.table == table for e in bank_map):
                assert winner.hit and winner.row == 0
                assert bank_map[winner.bank] == MapEntry(True, table, 0)


@cocotb.test()
async def no_row_matches(dut):
    bench = await new_bench(dut)
    rng = random.Random(23)
    for _ in range(4):
        route, acl = await bench.search([0] * bench.banks, permuted_map(rng, bench.banks))
        assert not route.hit and not acl.hit


@cocotb.test()
async def unassigned_bank(dut):
    bench = await new_bench(dut)
    everything = (1 << bench.rows) - 1
    for table in (TBL_R4, TBL_R6, TBL_A4, TBL_A6):
        # an unassigned bank never hits, whatever its table and rank fields say
        bank_map = [MapEntry(False, table, 0)] * bench.banks
        route, acl = await bench.search([everything] * bench.banks, bank_map)
        assert not route.hit and not acl.hit

        if bench.banks > 1:
            bank_map = list(bank_map)
            bank_map[1] = MapEntry(True, table, 1)
            route, acl = await bench.search([everything] * bench.banks, bank_map)
            winner = route if table in ROUTE_TABLES else acl
            assert winner == Winner(True, 1, 0)


@cocotb.test()
async def map_change_between_lookups(dut):
    bench = await new_bench(dut)
    rng = random.Random(24)
    everything = (1 << bench.rows) - 1

    # each lookup follows its own map through both stages
    for _ in range(40):
        bank_map = permuted_map(rng, bench.banks)
        route_table = rng.choice(ROUTE_TABLES)
        acl_table = rng.choice(ACL_TABLES)
        matches = [0] * bench.banks
        for bank, entry in enumerate(bank_map):
            if entry.table in (route_table, acl_table) and rng.random() < 0.7:
                matches[bank] = everything if rng.random() < 0.3 else rng.getrandbits(bench.rows)
        await bench.step(matches, bank_map)
    await bench.step()
    await bench.step()
    assert bench.checked >= 40


@cocotb.test()
async def reset_in_traffic(dut):
    bench = await new_bench(dut)
    source = RandomLookups(random.Random(25), bench.banks, bench.rows)
    for _ in range(30):
        await bench.step(*source.lookup())
    await bench.reset()

    # a lookup in the first cycle after reset
    everything = (1 << bench.rows) - 1
    bank_map = single_table_map(bench, [TBL_A6])
    await bench.step([everything] * bench.banks, bank_map, release_reset=True)
    route, acl = await bench.step()
    assert not route.hit and acl == Winner(True, 0, 0)
    for _ in range(100):
        await bench.step(*source.lookup())
    await bench.step()
    await bench.step()


# RANDOM TESTS
class RandomLookups:
    def __init__(self, rng, banks, rows):
        self.rng = rng
        self.banks = banks
        self.rows = rows
        self.bank_map = permuted_map(rng, banks)

    def bank_vector(self, table):
        rng = self.rng
        rows = self.rows
        mode = rng.random()
        if mode < 0.25:
            return 0
        if mode < 0.35:
            return rng.getrandbits(rows)
        vector = 0
        for row in range(rows):
            if rng.random() < 0.03:
                vector |= 1 << row
        size = ENTRY_ROWS[table]
        if size > 1:
            # entries with one row missing must not count
            for _ in range(rng.randint(0, 3)):
                base = rng.randrange(rows // size) * size
                vector |= ((1 << size) - 1 ^ (1 << rng.randrange(size))) << base
        if rng.random() < 0.6:
            base = rng.randrange(rows // size) * size
            vector |= ((1 << size) - 1) << base
        return vector

    def lookup(self):
        rng = self.rng
        if rng.random() < 0.02:
            self.bank_map = permuted_map(rng, self.banks)
        route_table = rng.choice(ROUTE_TABLES + (None,))
        acl_table = rng.choice(ACL_TABLES + (None,))
        matches = []
        for entry in self.bank_map:
            searched = entry.assigned and entry.table in (route_table, acl_table)
            if searched:
                matches.append(self.bank_vector(entry.table))
            elif not entry.assigned and rng.random() < 0.2:
                matches.append(rng.getrandbits(self.rows))
            else:
                matches.append(0)
        return matches, self.bank_map


async def random_run(dut, seed, cycles):
    bench = await new_bench(dut)
    source = RandomLookups(random.Random(seed), bench.banks, bench.rows)
    for _ in range(cycles):
        await bench.step(*source.lookup())
    await bench.step()
    await bench.step()
    dut._log.info(f"{bench.checked} lookups checked, hits {bench.hits}")
    assert bench.checked >= cycles
    assert min(bench.hits.values()) > cycles // 20, f"too few hits: {bench.hits}"


@cocotb.test()
async def random_seed_1(dut):
    await random_run(dut, 401, 2000)


@cocotb.test()
async def random_seed_2(dut):
    await random_run(dut, 402, 2000)


@cocotb.test()
async def random_seed_3(dut):
    await random_run(dut, 403, 2000)
