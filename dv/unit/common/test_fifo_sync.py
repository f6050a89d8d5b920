"""Generic FIFO against a list model, and the reset synchronizer's assert and release."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, Timer

from unit_build import REPO, filelist, package, run_unit

DEPTH = 5


@cocotb.test()
async def fifo_random(dut):
    rng = random.Random(41)
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
    dut.rst_n_async.value = 1
    dut.clear.value = 0
    dut.push.value = 0
    dut.pop.value = 0
    dut.push_data.value = 0
    dut.rst_n.value = 0
    await RisingEdge(dut.clk)
    await RisingEdge(dut.clk)
    dut.rst_n.value = 1
    model = []
    pushes = pops = 0
    for cycle in range(5000):
        await FallingEdge(dut.clk)
        assert int(dut.count.value) == len(model), cycle
        assert int(dut.full.value) == int(len(model) == DEPTH), cycle
        assert int(dut.empty.value) == int(not model), cycle
        if model:
            assert int(dut.pop_data.value) == model[0], cycle
        fill_bias = 0.7 if (cycle // 500) % 2 else 0.3
        push = len(model) < DEPTH and rng.random() < fill_bias
        pop = bool(model) and rng.random() < 1 - fill_bias
        clear = rng.random() < 0.01
        data = rng.getrandbits(8)
        dut.push.value = int(push)
        dut.pop.value = int(pop)
        dut.clear.value = int(clear)
        dut.push_data.value = data
        if clear:
            model = []
            continue
        if pop:
            model.pop(0)
            pops += 1
        if push:
            model.append(data)
            pushes += 1
    assert pushes > 1200 and pops > 1200


@cocotb.test()
async def reset_sync_release(dut):
    """Assertion is immediate, release takes two rising edges."""
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
    dut.push.value = 0
    dut.pop.value = 0
    dut.clear.value = 0
    # the FIFO stays in reset, it is not under test here
    dut.rst_n.value = 0
    for trial in range(3):
        await FallingEdge(dut.clk)
        await Timer(300, unit="ps")
        dut.rst_n_async.value = 0
        await Timer(1, unit="ps")
        assert int(dut.rst_n_sync.value) == 0, "assertion must not wait for the clock"
        await RisingEdge(dut.clk)
        await Timer(300, unit="ps")
        dut.rst_n_async.value = 1
        await RisingEdge(dut.clk)
        await Timer(1, unit="ps")
        assert int(dut.rst_n_sync.value) == 0, trial
        await RisingEdge(dut.clk)
        await Timer(1, unit="ps")
        assert int(dut.rst_n_sync.value) == 1, trial


def test_fifo_sync():
    sources = package() + filelist("common") + filelist("sva_common") + [
        REPO / "dv/unit/common/tb_fifo_sync.sv"]
    run_unit("fifo_sync", "tb_fifo_sync", sources, "test_fifo_sync", REPO / "dv/unit/common",
             seed=6)
