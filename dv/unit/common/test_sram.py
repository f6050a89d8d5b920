"""SRAM wrappers as flop arrays and tiled onto the macro models: random writes and reads
against a dictionary."""

import random

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, Timer

from macro_choice import choose
from unit_build import REPO, filelist, macro_models, package, run_unit

ONE_SHAPES = [(3000, 80), (200, 45), (4096, 39), (512, 243), (64, 40), (100, 300), (64, 100),
              (64, 84), (64, 63), (1000, 30)]
TWO_SHAPES = [(200, 137), (64, 100), (32, 200), (100, 30)]


def check_structure(dut, port, index, two_port, shape, macros):
    """The macro build must place the expected macro kind, the flop build none."""
    block = getattr(dut, f"{port}[{index}]").u_sram
    choice = choose(two_port, *shape) if macros else None
    if choice is None:
        assert block.gen_flops is not None
        return "flops"
    name, rows, columns = choice
    tile = getattr(block.gen_macros, f"gen_row[{rows - 1}]")
    tile = getattr(tile, f"gen_column[{columns - 1}]").u_tile
    assert getattr(tile, f"gen_{name}") is not None
    return f"{rows}x{columns} {name}"


@cocotb.test()
async def sram_random(dut):
    """Random write and read traffic on every shape at once."""
    macros = cocotb.plusargs.get("macros") == "1"
    rng = random.Random(11)
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())

    for index, shape in enumerate(ONE_SHAPES):
        dut._log.info("one-port %s: %s", shape,
                      check_structure(dut, "gen_one", index, False, shape, macros))
    for index, shape in enumerate(TWO_SHAPES):
        dut._log.info("two-port %s: %s", shape,
                      check_structure(dut, "gen_two", index, True, shape, macros))

    ones = [getattr(dut, f"gen_one[{i}]") for i in range(len(ONE_SHAPES))]
    twos = [getattr(dut, f"gen_two[{i}]") for i in range(len(TWO_SHAPES))]
    one_model = [dict() for _ in ONE_SHAPES]
    two_model = [dict() for _ in TWO_SHAPES]
    one_expect = [None] * len(ONE_SHAPES)
    two_expect = [None] * len(TWO_SHAPES)
    checked = 0

    for block in ones:
        block.en.value = 0
        block.we.value = 0
        block.addr.value = 0
        block.wdata.value = 0
    for block in twos:
        block.rd_en.value = 0
        block.wr_en.value = 0
        block.rd_addr.value = 0
        block.wr_addr.value = 0
        block.wr_data.value = 0

    for cycle in range(3000):
        await FallingEdge(dut.clk)
        previous_one = one_expect
        previous_two = two_expect
        one_expect = [None] * len(ONE_SHAPES)
        two_expect = [None] * len(TWO_SHAPES)

        # next accesses, written words favoured so reads mostly hit known data
        for i, (block, (depth, width)) in enumerate(zip(ones, ONE_SHAPES)):
            action = rng.random()
            known = list(one_model[i])
            if action < 0.4 or not known:
                addr = rng.randrange(depth)
                data = rng.getrandbits(width)
                block.en.value, block.we.value = 1, 1
                block.addr.value, block.wdata.value = addr, data
                one_model[i][addr] = data
            elif action < 0.9:
                addr = rng.choice(known)
                block.en.value, block.we.value = 1, 0
                block.addr.value = addr
                block.wdata.value = rng.getrandbits(width)
                one_expect[i] = one_model[i][addr]
            else:
                block.en.value, block.we.value = 0, rng.getrandbits(1)
                block.addr.value = rng.randrange(depth)
        for i, (block, (depth, width)) in enumerate(zip(twos, TWO_SHAPES)):
            known = list(two_model[i])
            write = rng.random() < 0.5 or not known
            read = bool(known) and rng.random() < 0.8
            block.wr_en.value = int(write)
            block.rd_en.value = int(read)
            rd_addr = rng.choice(known) if read else rng.randrange(depth)
            block.rd_addr.value = rd_addr
            if read:
                two_expect[i] = two_model[i][rd_addr]
            if write:
                addr = rng.randrange(depth)
                # a read of the word written in the same cycle is undefined
                while read and addr == rd_addr:
                    addr = rng.randrange(depth)
                data = rng.getrandbits(width)
                block.wr_addr.value = addr
                block.wr_data.value = data
                two_model[i][addr] = data

        # data of the previous cycle's reads must hold while the next address is applied
        await Timer(1, unit="ps")
        for i, block in enumerate(ones):
            if previous_one[i] is not None:
                assert int(block.rdata.value) == previous_one[i], (ONE_SHAPES[i], cycle)
                checked += 1
        for i, block in enumerate(twos):
            if previous_two[i] is not None:
                assert int(block.rd_data.value) == previous_two[i], (TWO_SHAPES[i], cycle)
                checked += 1
        await RisingEdge(dut.clk)

    assert checked > 20000, checked


@pytest.mark.parametrize("macros", [False, True], ids=["flops", "macros"])
def test_sram(macros):
    sources = package() + filelist("common") + [REPO / "dv/unit/common/tb_sram.sv"]
    defines = {}
    if macros:
        sources = macro_models() + sources
        defines["UARU_USE_MACROS"] = 1
    run_unit("sram_macros" if macros else "sram_flops", "tb_sram", sources, "test_sram",
             REPO / "dv/unit/common", seed=3, defines=defines,
             plusargs=[f"+macros={int(macros)}"])
