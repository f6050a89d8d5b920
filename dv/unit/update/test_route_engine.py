"""Builds the route update engine with its allocators at the small sizes and runs the cocotb
tests."""

import os
import sys
from pathlib import Path

from cocotb_tools.runner import get_results, get_runner

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parent / "common"))

from unit_build import REPO, filelist, package  # noqa: E402

BUILD = REPO / "build" / "update" / "unit"
SEED = 20261220
TESTS = 9


def sources():
    return (package() + filelist("common") + [REPO / "rtl" / "lookup" / "uaru_host_hash.sv"]
            + filelist("update") + filelist("sva_common") + filelist("sva_update")
            + [HERE / "uaru_route_engine_tb.sv"])


def run(source_files, build_dir=BUILD):
    runner = get_runner("verilator")
    runner.build(
        sources=[str(source) for source in source_files],
        hdl_toplevel="uaru_route_engine_tb",
        build_dir=str(build_dir),
        defines={"UARU_SIZE_SMALL": 1},
        build_args=["--assert", "--x-assign", "unique", "--x-initial", "unique",
                    "-Wno-fatal", "-j", "2"],
        always=False,
    )
    results = runner.test(
        hdl_toplevel="uaru_route_engine_tb",
        test_module="route_engine_tests",
        build_dir=str(build_dir),
        test_dir=str(build_dir),
        seed=SEED,
        plusargs=["+verilator+rand+reset+2"],
        extra_env={"PYTHONPATH": os.pathsep.join([str(HERE), os.environ.get("PYTHONPATH", "")])},
    )
    num_tests, num_failed = get_results(results)
    assert num_tests == TESTS, f"{num_tests} cocotb tests ran"
    assert num_failed == 0, f"{num_failed} of {num_tests} cocotb tests failed"


def test_route_engine():
    run(sources())
