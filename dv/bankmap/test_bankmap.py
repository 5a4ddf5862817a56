import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import RisingEdge

from bankmap_model import (DEST_NONE, BankMapModel, MapEntry, bank_index_width,
                           num_banks_from_map_width, unpack_map)

CLOCK_NS = 2.5
MAX_CYCLES = 200_000


def show_map(entries):
    names = ["R4", "R6", "A4", "A6"]
    return " ".join(f"{bank}:{names[e.table]}/{e.rank}" if e.assigned else f"{bank}:-/{e.rank}"
                    for bank, e in enumerate(entries))


class BankmapBench:

    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.num_banks = num_banks_from_map_width(len(dut.bankmap_cmd_map))
        self.rank_limit = 1 << bank_index_width(self.num_banks)
        self.model = BankMapModel(self.num_banks)
        self.lookup_rate = 0.5
        self.gap_max = 4
        self.requests = deque()    # to be offered, in order
        self.outstanding = deque()  # accepted, done not yet seen
        self.offer = None
        self.gap = 0
        self.lookups = 0
        self.moves_done = 0
        self.keybld_history = deque(maxlen=4)
        self.cycle = 0
        self.in_reset = True

    def drive_idle(self):
        self.dut.cmd_bankmap_move_valid.value = 0
        self.dut.cmd_bankmap_move_bank.value = 0
        self.dut.cmd_bankmap_move_dest.value = DEST_NONE
        self.dut.cmd_bankmap_move_rank.value = 0
        self.dut.keybld_bankmap_valid_q4.value = 0

    async def reset(self, cycles=4):
        self.in_reset = True
        self.dut.rst_n.value = 0
        self.drive_idle()
        for _ in range(cycles):
            await RisingEdge(self.dut.clk)
        self.dut.rst_n.value = 1
        self.model = BankMapModel(self.num_banks)
        self.outstanding.clear()
        self.offer = None
        self.lookups = 0
        self.keybld_history.clear()
        self.in_reset = False

    def read_map(self, name):
        return unpack_map(int(getattr(self.dut, name).value), self.num_banks)

    def random_request(self):
        bank = self.rng.randrange(self.num_banks)
        dest = self.rng.choice([0, 1, 2, 3, DEST_NONE, self.rng.randrange(4)])
        return bank, dest, self.rng.randrange(self.rank_limit)

    async def step(self):
        dut = self.dut
        await RisingEdge(dut.clk)
        self.cycle += 1
        assert self.cycle < MAX_CYCLES, "cycle limit reached"

        # SAMPLE the cycle that ended at this edge
        keybld_map = self.read_map("bankmap_keybld_map")
        cmd_map = self.read_map("bankmap_cmd_map")
        csr_map = self.read_map("bankmap_csr_map")
        q6_map = self.read_map("bankmap_prio_map_q6")
        q7_map = self.read_map("bankmap_prio_map_q7")
        ready = int(dut.bankmap_cmd_move_ready.value)
        done = int(dut.bankmap_cmd_move_done.value)
        valid = int(dut.cmd_bankmap_move_valid.value)
        lookup = int(dut.keybld_bankmap_valid_q4.value)

        assert cmd_map == keybld_map and csr_map == keybld_map, "map copies differ"

        # The stamp counts the lookups in stage 4 before this cycle.
        if done:
            assert self.outstanding, "done without a request"
            bank, dest, rank = self.outstanding.popleft()
            stamp = int(dut.bankmap_cmd_move_stamp.value)
            assert stamp == self.lookups, f"stamp {stamp}, lookups in stage 4 {self.lookups}"
            self.model.move(bank, dest, rank)
            self.moves_done += 1
        expected = self.model.entries()
        assert keybld_map == expected, (
            f"cycle {self.cycle}: map {show_map(keybld_map)}, expected {show_map(expected)}")

        self.keybld_history.appendleft(keybld_map)
        if len(self.keybld_history) == 4:
            assert q6_map == self.keybld_history[2], "stage 6 copy is not two cycles late"
            assert q7_map == self.keybld_history[3], "stage 7 copy is not three cycles late"

        if lookup:
            self.lookups += 1

        if valid and ready:
            self.outstanding.append(self.offer)
            self.offer = None
            self.gap = self.rng.randrange(self.gap_max + 1)

        # DRIVE the next cycle
        dut.keybld_bankmap_valid_q4.value = int(self.rng.random() < self.lookup_rate)
        if self.offer is None:
            if self.gap:
                self.gap -= 1
            elif self.requests:
                self.offer = self.requests.popleft()
        if self.offer is None:
            dut.cmd_bankmap_move_valid.value = 0
        else:
            bank, dest, rank = self.offer
            dut.cmd_bankmap_move_valid.value = 1
            dut.cmd_bankmap_move_bank.value = bank
            dut.cmd_bankmap_move_dest.value = dest
            dut.cmd_bankmap_move_rank.value = rank

    async def drain(self, limit=2000):
        for _ in range(limit):
            await self.step()
            if not self.requests and self.offer is None and not self.outstanding:
                for _ in range(4):
                    await self.step()
                return
        raise AssertionError("moves did not complete")


async def start(dut, seed):
    cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start())
    bench = BankmapBench(dut, seed)
    await bench.reset()
    for _ in range(4):
        await bench.step()
    return bench


@cocotb.test()
async def test_reset_state(dut):
    bench = await start(dut, 1)
    assert bench.read_map("bankmap_cmd_map") == [MapEntry()] * bench.num_banks
    assert int(dut.bankmap_cmd_move_ready.value) == 1
    assert int(dut.bankmap_cmd_move_done.value) == 0


@cocotb.test()
async def test_directed_ranks(dut):
    bench = await start(dut, 2)
    n = bench.num_banks
    top = bench.rank_limit - 1
    b = list(range(n))
    steps = []
    if n >= 8:
        steps = [
            (b[3], 0, 0), (b[5], 0, 0), (b[7], 0, 9),   # R4 order 5 3 7
            (b[1], 0, 1),                                # R4 order 5 1 3 7
            (b[2], 2, 0), (b[4], 3, 2),                  # A4 and A6 first banks
            (b[3], 0, 0),                                # re-rank to the front
            (b[5], 0, top),                              # re-rank past the end
            (b[1], 1, 0),                                # leave R4 from the middle
            (b[7], DEST_NONE, 3),                        # to no table
            (b[6], DEST_NONE, 0),                        # unassigned to none
            (b[2], 2, 5), (b[0], 2, 0), (b[1], 2, 1),    # A4 order 0 1 2
        ]
    else:
        steps = [(b[1], 0, 0), (b[0], 0, 0), (b[1], 0, 0), (b[0], 1, 1),
                 (b[1], 0, top), (b[0], DEST_NONE, 0), (b[1], DEST_NONE, 1)]
    bench.requests.extend(steps)
    await bench.drain()
    if n >= 8:
        order = bench.model.order
        assert order[0] == [3, 5] and order[1] == [] and order[2] == [0, 1, 2] and order[3] == [4]
    assert bench.moves_done == len(steps)


@cocotb.test()
async def test_random_moves(dut):
    bench = await start(dut, 3)
    bench.lookup_rate = 0.7
    for _ in range(400):
        bench.requests.append(bench.random_request())
    await bench.drain(limit=20_000)
    assert bench.moves_done == 400


@cocotb.test()
async def test_back_to_back_with_every_lookup(dut):
    bench = await start(dut, 4)
    bench.lookup_rate = 1.0
    bench.gap_max = 0
    for _ in range(100):
        bench.requests.append(bench.random_request())
    await bench.drain(limit=5000)
    assert bench.moves_done == 100


@cocotb.test()
async def test_sparse_lookups(dut):
    bench = await start(dut, 5)
    bench.lookup_rate = 0.05
    bench.gap_max = 12
    for _ in range(100):
        bench.requests.append(bench.random_request())
    await bench.drain(limit=10_000)
    assert bench.moves_done == 100


@cocotb.test()
async def test_reset_mid_move(dut):
    bench = await start(dut, 6)
    bench.lookup_rate = 0.8
    for _ in range(30):
        bench.requests.append(bench.random_request())
    await bench.drain(limit=5000)
    bench.requests.append((0, 0, 0))
    for _ in range(40):
        await bench.step()
        if bench.outstanding:
            break
    assert bench.outstanding, "move not accepted"
    await bench.step()
    await bench.reset(cycles=3)
    for _ in range(10):
        await bench.step()
    assert bench.read_map("bankmap_cmd_map") == [MapEntry()] * bench.num_banks
    for _ in range(20):
        bench.requests.append(bench.random_request())
    await bench.drain(limit=5000)
