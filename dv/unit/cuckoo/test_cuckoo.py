"""Builds the route engine and runs the host table and long-prefix tests at the small sizes, and
the host table fill at full size."""

import os
import sys
from pathlib import Path

import pytest
from cocotb_tools.runner import get_results, get_runner

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parent / "common"))

from unit_build import REPO, filelist, package  # noqa: E402

UPDATE = REPO / "dv" / "unit" / "update"
MODEL = REPO / "dv" / "model"
BUILD = REPO / "build" / "update" / "cuckoo"
BUILD_FULL = REPO / "build" / "update" / "cuckoo_full"
SEED = 20261220
TESTS = 10


def sources():
    return (package() + filelist("common") + [REPO / "rtl" / "lookup" / "uaru_host_hash.sv"]
            + filelist("update") + filelist("sva_common") + filelist("sva_update")
            + [HERE / "uaru_cuckoo_tb.sv"])


def run(build, defines, test_module, expected_tests, compile_args=()):
    # The runner hands the simulator this process's module path.
    sys.path[:0] = [str(UPDATE), str(MODEL)]
    runner = get_runner("verilator")
    runner.build(
        sources=[str(source) for source in sources()],
        hdl_toplevel="uaru_cuckoo_tb",
        build_dir=str(build),
        defines=defines,
        build_args=["--assert", "--x-assign", "unique", "--x-initial", "unique",
                    "-Wno-fatal", "-j", "2", *compile_args],
        always=False,
    )
    results = runner.test(
        hdl_toplevel="uaru_cuckoo_tb",
        test_module=test_module,
        build_dir=str(build),
        test_dir=str(build),
        seed=SEED,
        plusargs=["+verilator+rand+reset+2"],
        extra_env={"PYTHONPATH": os.pathsep.join([str(HERE), str(UPDATE), str(MODEL),
                                                  os.environ.get("PYTHONPATH", "")])},
    )
    num_tests, num_failed = get_results(results)
    assert num_tests == expected_tests, f"{num_tests} cocotb tests ran"
    assert num_failed == 0, f"{num_failed} of {num_tests} cocotb tests failed"
    return Path(results).parent


def test_cuckoo():
    run(BUILD, {"UARU_SIZE_SMALL": 1}, "cuckoo_tests", TESTS)


# The fill simulates several million clocks, so make test leaves it out and make hostfill runs it.
@pytest.mark.long
def test_cuckoo_fill_full():
    folder = run(BUILD_FULL, {}, "cuckoo_fill", 2, compile_args=["-CFLAGS", "-O2"])
    for name in ("near_full", "fill_64k"):
        print((folder / f"{name}_host_fill.txt").read_text())
