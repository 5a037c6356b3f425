"""SECDED encoder and decoder against the reference code."""

import itertools
import os
import random

import cocotb
from cocotb.triggers import Timer

from secded_ref import Secded

DATA_W = int(os.environ["KN_DATA_W"])
SEED = int(os.environ["KN_SEED"])


async def encode(dut, code, data):
    dut.enc_data_i.value = data
    await Timer(1, unit="ns")
    check = int(dut.enc_check_o.value)
    assert check == code.encode(data), f"check of {data:#x}: {check:#x}, expected {code.encode(data):#x}"
    return check


async def decode(dut, code, word, flips, original):
    data = word & ((1 << DATA_W) - 1)
    check = word >> DATA_W
    dut.dec_data_i.value = data
    dut.dec_check_i.value = check
    await Timer(1, unit="ns")
    expected = code.decode(data, check)
    got = (
        int(dut.dec_data_o.value),
        bool(dut.dec_single_o.value),
        bool(dut.dec_double_o.value),
        int(dut.dec_syndrome_o.value),
    )
    assert got == expected, f"flips {flips}: got {got}, expected {expected}"
    if len(flips) == 1:
        assert got[0] == original and got[1] and not got[2], f"single flip {flips} not corrected"
    elif len(flips) == 2:
        assert got[2] and not got[1], f"double flip {flips} not flagged"
    else:
        assert got == (original, False, False, 0)


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def test_every_single_and_double(dut):
    """Encode, then flip every bit and every pair of bits of the codeword."""
    code = Secded(DATA_W)
    assert len(dut.enc_check_o) == code.check_w
    rng = random.Random(SEED)
    width = DATA_W + code.check_w
    patterns = [0, (1 << DATA_W) - 1] + [rng.getrandbits(DATA_W) for _ in range(30)]

    for data in patterns:
        check = await encode(dut, code, data)
        await decode(dut, code, (check << DATA_W) | data, (), data)

    positions = [(p,) for p in range(width)] + list(itertools.combinations(range(width), 2))
    for flips in positions:
        data = rng.getrandbits(DATA_W)
        check = await encode(dut, code, data)
        word = (check << DATA_W) | data
        for position in flips:
            word ^= 1 << position
        await decode(dut, code, word, flips, data)
    dut._log.info("%d single and double flips checked at DATA_W=%d", len(positions), DATA_W)
