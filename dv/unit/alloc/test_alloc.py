"""Builds the bank allocator and the reclaim queue with their checkers and runs the cocotb
tests."""

import os
from pathlib import Path

import pytest
from cocotb_tools.runner import get_results, get_runner

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[2]
BUILD = ROOT / "build" / "alloc"
SEED = 20261220

COMMON = ["rtl/pkg/uaru_pkg.sv", "rtl/common/uaru_sram_macro_pkg.sv",
          "rtl/common/uaru_sram_1p_tile.sv", "rtl/common/uaru_sram_1p.sv",
          "rtl/common/uaru_fifo.sv"]
BUDDY = ["rtl/update/uaru_buddy_alloc.sv", "rtl/sva/uaru_buddy_alloc_sva.sv"]
RECLAIM = ["rtl/sva/uaru_fifo_sva.sv", "rtl/update/uaru_reclaim_queue.sv",
           "rtl/sva/uaru_reclaim_queue_sva.sv"]


def run(toplevel, sources, module, tests, build_name, parameters):
    build_dir = BUILD / build_name
    runner = get_runner("verilator")
    runner.build(
        sources=[str(ROOT / source) for source in sources],
        hdl_toplevel=toplevel,
        build_dir=str(build_dir),
        parameters=parameters,
        build_args=["--assert", "--x-assign", "unique", "--x-initial", "unique",
                    "-Wno-fatal", "-j", "2"],
        always=False,
    )
    results = runner.test(
        hdl_toplevel=toplevel,
        test_module=module,
        build_dir=str(build_dir),
        test_dir=str(build_dir),
        seed=SEED,
        plusargs=["+verilator+rand+reset+2"],
        extra_env={"PYTHONPATH": os.pathsep.join([str(HERE), os.environ.get("PYTHONPATH", "")])},
    )
    num_tests, num_failed = get_results(results)
    assert num_tests == tests, f"{num_tests} cocotb tests ran"
    assert num_failed == 0, f"{num_failed} of {num_tests} cocotb tests failed"


@pytest.mark.parametrize("depth", [128, 256])
def test_buddy_alloc(depth):
    run("uaru_buddy_alloc", COMMON + BUDDY, "cocotb_buddy", 6, f"buddy_{depth}", {"Depth": depth})


def test_reclaim_queue():
    run("uaru_reclaim_queue", COMMON + RECLAIM, "cocotb_reclaim", 3, "reclaim", {"Depth": 8})
