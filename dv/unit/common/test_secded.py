"""SECDED encoder and decoder against the code definition."""

import random

import cocotb
from cocotb.triggers import Timer

import secded_ref as ref
from unit_build import REPO, filelist, package, run_unit

WIDTHS = [8, 16, 32, 72, 224, 243]


def unit(dut, width):
    return getattr(dut, f"gen_width[{WIDTHS.index(width)}]")


def expected_syndrome(width, stored_data, stored_check):
    r = ref.hamming_bits(width)
    hamming = (ref.encode(stored_data, width) ^ stored_check) & ((1 << r) - 1)
    parity = (bin(stored_data).count("1") + bin(stored_check).count("1")) & 1
    return hamming | (parity << r)


async def decode_lanes(block, width, data, lanes):
    """lanes: list of (stored_data, stored_check, expect), expect 'clean', 'corrected' or
    'uncorrectable'. Every lane holds a corrupted copy of data."""
    check_w = ref.hamming_bits(width) + 1
    packed_data = 0
    packed_check = 0
    for index, (stored_data, stored_check, _) in enumerate(lanes):
        packed_data |= stored_data << (index * width)
        packed_check |= stored_check << (index * check_w)
    block.dec_data.value = packed_data
    block.dec_check.value = packed_check
    await Timer(1, unit="ns")
    out_data = int(block.dec_data_corrected.value)
    out_syndrome = int(block.dec_syndrome.value)
    out_corrected = int(block.dec_corrected.value)
    out_uncorrectable = int(block.dec_uncorrectable.value)
    for index, (stored_data, stored_check, expect) in enumerate(lanes):
        where = (width, hex(data), index, expect)
        syndrome = (out_syndrome >> (index * check_w)) & ((1 << check_w) - 1)
        assert syndrome == expected_syndrome(width, stored_data, stored_check), where
        flags = ((out_corrected >> index) & 1, (out_uncorrectable >> index) & 1)
        corrected_data = (out_data >> (index * width)) & ((1 << width) - 1)
        if expect == "clean":
            assert flags == (0, 0), where
            assert corrected_data == data, where
        elif expect == "corrected":
            assert flags == (1, 0), where
            assert corrected_data == data, where
        else:
            assert flags == (0, 1), where


@cocotb.test()
async def secded_exhaustive_8(dut):
    """Every codeword of the 8-bit code with every single and double error."""
    width = 8
    block = unit(dut, width)
    length = ref.code_length(width)
    for data in range(256):
        block.enc_data.value = data
        await Timer(1, unit="ns")
        check = ref.encode(data, width)
        assert int(block.enc_check.value) == check, hex(data)
        lanes = [(data, check, "clean")]
        for first in range(length):
            lanes.append((*ref.flip(data, check, width, first), "corrected"))
        for first in range(length):
            for second in range(first + 1, length):
                single = ref.flip(data, check, width, first)
                lanes.append((*ref.flip(*single, width, second), "uncorrectable"))
        await decode_lanes(block, width, data, lanes)


@cocotb.test()
async def secded_random_wide(dut):
    """Random words, single and double errors at every table width."""
    rng = random.Random(7)
    for width in WIDTHS:
        block = unit(dut, width)
        length = ref.code_length(width)
        block.enc_data.value = 0
        await Timer(1, unit="ns")
        assert int(block.enc_check.value) == 0, "zero data must encode to zero check bits"
        for _ in range(120):
            data = rng.getrandbits(width)
            block.enc_data.value = data
            await Timer(1, unit="ns")
            check = ref.encode(data, width)
            assert int(block.enc_check.value) == check, (width, hex(data))
            first, second = rng.sample(range(length), 2)
            single = ref.flip(data, check, width, first)
            await decode_lanes(block, width, data, [
                (data, check, "clean"),
                (*single, "corrected"),
                (*ref.flip(*single, width, second), "uncorrectable"),
            ])


def test_secded():
    sources = package() + filelist("common") + [REPO / "dv/unit/common/tb_secded.sv"]
    run_unit("secded", "tb_secded", sources, "test_secded", REPO / "dv/unit/common", seed=1)
