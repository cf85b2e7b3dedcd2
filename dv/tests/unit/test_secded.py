"""SECDED encoder and decoder against an independent Hamming implementation."""

import os
import random
import sys
from pathlib import Path

import cocotb
import pytest
from cocotb.triggers import Timer

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))
from icu_sim import RTL, run  # noqa: E402

CHECK_BITS = 8
HAMMING_BITS = 7


def data_positions(data_bits):
    """Codeword positions of the data bits: every position from 3 up that is not a power of two."""
    positions = []
    position = 3
    while len(positions) < data_bits:
        if position & (position - 1):
            positions.append(position)
        position += 1
    return positions


def encode(data, data_bits):
    positions = data_positions(data_bits)
    check = 0
    for i in range(HAMMING_BITS):
        bit = 0
        for d, position in enumerate(positions):
            if (position >> i) & 1:
                bit ^= (data >> d) & 1
        check |= bit << i
    overall = bin(data).count("1") + bin(check).count("1")
    check |= (overall & 1) << HAMMING_BITS
    return check


async def settle():
    await Timer(1, "ns")


def data_bits_of(dut):
    return int(os.environ["ICU_DATA_BITS"])


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def encoder_matches(dut):
    """Check bits for random and one-hot data."""
    data_bits = data_bits_of(dut)
    rng = random.Random(11 + data_bits)
    words = [rng.getrandbits(data_bits) for _ in range(300)] + [1 << d for d in range(data_bits)] + [0]
    for data in words:
        dut.data.value = data
        await settle()
        assert int(dut.check.value) == encode(data, data_bits), f"data {data:#x}"


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def decoder_single_and_double(dut):
    """Clean words pass, every single flip is corrected, sampled double flips are flagged."""
    data_bits = data_bits_of(dut)
    rng = random.Random(23 + data_bits)
    total = data_bits + CHECK_BITS

    async def apply(data, check):
        dut.data.value = data
        dut.check.value = check
        await settle()
        return int(dut.data_out.value), int(dut.corrected.value), int(dut.uncorrectable.value)

    for _ in range(8):
        data = rng.getrandbits(data_bits)
        check = encode(data, data_bits)
        assert await apply(data, check) == (data, 0, 0)

        # every single-bit flip over data and check bits
        for bit in range(total):
            flipped_data = data ^ ((1 << bit) if bit < data_bits else 0)
            flipped_check = check ^ ((1 << (bit - data_bits)) if bit >= data_bits else 0)
            assert await apply(flipped_data, flipped_check) == (data, 1, 0), f"flip {bit}"

        # random pairs of flips
        for _ in range(200):
            first, second = rng.sample(range(total), 2)
            flipped_data = data
            flipped_check = check
            for bit in (first, second):
                if bit < data_bits:
                    flipped_data ^= 1 << bit
                else:
                    flipped_check ^= 1 << (bit - data_bits)
            _, corrected, uncorrectable = await apply(flipped_data, flipped_check)
            assert (corrected, uncorrectable) == (0, 1), f"flips {first} {second}"


@pytest.mark.parametrize("data_bits", [72, 88])
def test_secded_enc(data_bits):
    run(f"secded_enc_{data_bits}", "icu_secded_enc", [RTL / "icu_secded_enc.v"], "test_secded",
        Path(__file__).parent, parameters={"DATA_BITS": data_bits}, testcase="encoder_matches",
        checkers=False, extra_env={"ICU_DATA_BITS": str(data_bits)}, clock=None)


@pytest.mark.parametrize("data_bits", [72, 88])
def test_secded_dec(data_bits):
    run(f"secded_dec_{data_bits}", "icu_secded_dec", [RTL / "icu_secded_dec.v", RTL / "icu_secded_enc.v"],
        "test_secded", Path(__file__).parent, parameters={"DATA_BITS": data_bits},
        testcase="decoder_single_and_double", checkers=False, extra_env={"ICU_DATA_BITS": str(data_bits)},
        clock=None)
