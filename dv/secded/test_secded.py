import random

import cocotb
from cocotb.triggers import Timer

from secded_model import check_width, code_width, data_positions, encode

AD_WORD_W = 37  # associated data and its poison bit
SHADOW_DATA_W = 210  # owner, associated data, valid, x and y of one row
DOUBLE_TRIALS = 3000
TRIPLE_TRIALS = 300


class Port:
    """One encoder-decoder pair of the testbench."""

    def __init__(self, dut, prefix, data_w):
        self.dut = dut
        self.prefix = prefix
        self.data_w = data_w
        self.code_w = code_width(data_w)

    def sig(self, name):
        return getattr(self.dut, f"{self.prefix}_{name}")

    async def apply(self, data, flips):
        flip = 0
        for position in flips:
            flip |= 1 << position
        self.sig("data").value = data
        self.sig("flip").value = flip
        await Timer(1, unit="ns")
        return {
            "code": int(self.sig("code").value),
            "fixed": int(self.sig("fixed").value),
            "single": int(self.sig("single_error").value),
            "double": int(self.sig("double_error").value),
        }

    def sample_words(self, rng, count):
        mask = (1 << self.data_w) - 1
        words = [0, mask, 0x5555555555555555555555555555555555555555555555555555 & mask]
        words += [rng.getrandbits(self.data_w) for _ in range(count)]
        return words


def check_widths(dut):
    assert len(dut.ad_code) == code_width(AD_WORD_W) == 44
    assert len(dut.shadow_data) == SHADOW_DATA_W
    assert len(dut.shadow_code) == code_width(SHADOW_DATA_W)


async def run_clean(port, rng):
    for data in port.sample_words(rng, 200):
        seen = await port.apply(data, [])
        assert seen["code"] == encode(data, port.data_w), f"code of {data:#x}"
        assert seen["fixed"] == data
        assert (seen["single"], seen["double"]) == (0, 0), f"false error on {data:#x}"


async def run_single(port, rng, words):
    for data in port.sample_words(rng, words):
        for position in range(port.code_w):
            seen = await port.apply(data, [position])
            assert seen["fixed"] == data, f"data {data:#x} flip {position}: got {seen['fixed']:#x}"
            assert (seen["single"], seen["double"]) == (1, 0), f"data {data:#x} flip {position}"


async def run_double(port, rng):
    for _ in range(DOUBLE_TRIALS):
        data = rng.getrandbits(port.data_w)
        flips = rng.sample(range(port.code_w), 2)
        seen = await port.apply(data, flips)
        assert (seen["single"], seen["double"]) == (0, 1), f"data {data:#x} flips {flips}"


async def run_triple_past_end(port, rng):
    # Three flips whose syndrome names no code position cannot be one flip, so
    # the word must be reported uncorrectable rather than corrected.
    positions = data_positions(port.data_w) + [1 << check for check in range(check_width(port.data_w))]
    done = 0
    while done < TRIPLE_TRIALS:
        flips = rng.sample(range(len(positions)), 3)
        if positions[flips[0]] ^ positions[flips[1]] ^ positions[flips[2]] <= len(positions):
            continue
        data = rng.getrandbits(port.data_w)
        seen = await port.apply(data, flips)
        assert (seen["single"], seen["double"]) == (0, 1), f"data {data:#x} flips {flips}"
        done += 1


@cocotb.test()
async def test_ad_clean(dut):
    check_widths(dut)
    await run_clean(Port(dut, "ad", AD_WORD_W), random.Random(11))


@cocotb.test()
async def test_ad_single_exhaustive(dut):
    await run_single(Port(dut, "ad", AD_WORD_W), random.Random(12), 40)


@cocotb.test()
async def test_ad_double_random(dut):
    await run_double(Port(dut, "ad", AD_WORD_W), random.Random(13))


@cocotb.test()
async def test_shadow_clean(dut):
    check_widths(dut)
    await run_clean(Port(dut, "shadow", SHADOW_DATA_W), random.Random(21))


@cocotb.test()
async def test_shadow_single_exhaustive(dut):
    await run_single(Port(dut, "shadow", SHADOW_DATA_W), random.Random(22), 6)


@cocotb.test()
async def test_shadow_double_random(dut):
    await run_double(Port(dut, "shadow", SHADOW_DATA_W), random.Random(23))


@cocotb.test()
async def test_ad_triple_past_end(dut):
    await run_triple_past_end(Port(dut, "ad", AD_WORD_W), random.Random(14))


@cocotb.test()
async def test_shadow_triple_past_end(dut):
    await run_triple_past_end(Port(dut, "shadow", SHADOW_DATA_W), random.Random(24))
