"""Builds the route engine at the small sizes and runs the host table and long-prefix tests."""

import os
import sys
from pathlib import Path

from cocotb_tools.runner import get_results, get_runner

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[2]
UPDATE = ROOT / "dv" / "unit" / "update"
MODEL = ROOT / "dv" / "model"
BUILD = ROOT / "build" / "update" / "cuckoo"
SEED = 20261220
TESTS = 10


def file_list(name):
    return [ROOT / line.strip() for line in (ROOT / "rtl" / name).read_text().splitlines()
            if line.strip()]


def sources():
    return [ROOT / "rtl" / "pkg" / "uaru_pkg.sv"] + file_list("common.f") + \
        [ROOT / "rtl" / "lookup" / "uaru_host_hash.sv"] + file_list("update.f") + \
        file_list("sva_common.f") + file_list("sva_update.f") + \
        [HERE / "uaru_cuckoo_tb.sv"]


def test_cuckoo():
    # The runner hands the simulator this process's module path.
    sys.path[:0] = [str(UPDATE), str(MODEL)]
    runner = get_runner("verilator")
    runner.build(
        sources=[str(source) for source in sources()],
        hdl_toplevel="uaru_cuckoo_tb",
        build_dir=str(BUILD),
        defines={"UARU_SIZE_SMALL": 1},
        build_args=["--assert", "--x-assign", "unique", "--x-initial", "unique",
                    "-Wno-fatal", "-j", "2"],
        always=False,
    )
    results = runner.test(
        hdl_toplevel="uaru_cuckoo_tb",
        test_module="cuckoo_tests",
        build_dir=str(BUILD),
        test_dir=str(BUILD),
        seed=SEED,
        plusargs=["+verilator+rand+reset+2"],
        extra_env={"PYTHONPATH": os.pathsep.join([str(HERE), str(UPDATE), str(MODEL),
                                                  os.environ.get("PYTHONPATH", "")])},
    )
    num_tests, num_failed = get_results(results)
    assert num_tests == TESTS, f"{num_tests} cocotb tests ran"
    assert num_failed == 0, f"{num_failed} of {num_tests} cocotb tests failed"
