"""Builds the host interface with its checkers and runs the cocotb tests."""

import os
from pathlib import Path

import pytest

from cocotb_tools.check_results import get_results
from cocotb_tools.runner import get_runner

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[2]
BUILD = ROOT / "build" / "host"
SEED = 20261220


def file_list(name):
    return [ROOT / line.strip() for line in (ROOT / "rtl" / name).read_text().splitlines()
            if line.strip()]


SMALL_TESTS = ["test_csr_first_cycle_and_reset_values", "test_malformed_commands_resync",
               "test_index_limits", "test_random_mix"]


@pytest.mark.parametrize("small", [False, True], ids=["full", "small"])
def test_host_if(small):
    sources = [ROOT / "rtl" / "pkg" / "uaru_pkg.sv"] + file_list("host.f") + \
        file_list("sva_host.f") + [HERE / "uaru_host_if_tb.sv"]
    build_dir = BUILD / ("small" if small else "full")
    runner = get_runner("verilator")
    runner.build(
        sources=sources,
        hdl_toplevel="uaru_host_if_tb",
        build_dir=build_dir,
        defines={"UARU_SIZE_SMALL": 1} if small else {},
        build_args=["--assert", "--x-assign", "unique", "--x-initial", "unique",
                    "--public-flat-rw", "-Wno-fatal", "-j", "2"],
        always=False,
    )
    env = {"PYTHONPATH": os.pathsep.join([str(HERE), os.environ.get("PYTHONPATH", "")]),
           "UARU_SIZE_SMALL": "1" if small else "0"}
    results = runner.test(
        hdl_toplevel="uaru_host_if_tb",
        test_module="host_if_tests",
        testcase=SMALL_TESTS if small else None,
        build_dir=build_dir,
        test_dir=build_dir,
        seed=SEED,
        plusargs=["+verilator+rand+reset+2"],
        extra_env=env,
    )
    num_tests, num_failed = get_results(results)
    expected = len(SMALL_TESTS) if small else 14
    assert num_tests == expected, f"{num_tests} cocotb tests ran, {expected} expected"
    assert num_failed == 0, f"{num_failed} of {num_tests} cocotb tests failed"
