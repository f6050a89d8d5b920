"""Build and run a unit testbench with the cocotb runner and Verilator."""

import os
from pathlib import Path

from cocotb_tools.runner import get_results, get_runner

REPO = Path(__file__).resolve().parents[3]

BUILD_ARGS = [
    "--assert",
    "--x-assign",
    "unique",
    "--x-initial",
    "unique",
    "-Wno-fatal",
    "-Wno-lint",
    "-Wno-style",
]
PLUSARGS = ["+verilator+rand+reset+2"]


def filelist(name):
    """Sources of rtl/<name>.f, relative to the repository root."""
    lines = (REPO / "rtl" / f"{name}.f").read_text().splitlines()
    return [REPO / line.strip() for line in lines if line.strip() and not line.startswith("//")]


def package():
    return [REPO / "rtl" / "pkg" / "uaru_pkg.sv"]


def macro_models():
    return sorted((REPO / "dv" / "models").glob("*.sv"))


def run_unit(build_name, toplevel, sources, test_module, test_dir, seed, parameters=None,
             defines=None, testcase=None, plusargs=None):
    """Build into build/fabric/<build_name> and run the cocotb tests of test_module."""
    build_dir = REPO / "build" / "fabric" / build_name
    runner = get_runner("verilator")
    runner.build(
        sources=[str(source) for source in sources],
        hdl_toplevel=toplevel,
        build_dir=str(build_dir),
        build_args=BUILD_ARGS,
        parameters=parameters or {},
        defines=defines or {},
        always=False,
    )
    results = runner.test(
        hdl_toplevel=toplevel,
        test_module=test_module,
        test_dir=str(build_dir),
        build_dir=str(build_dir),
        results_xml=str(build_dir / f"{test_module}.results.xml"),
        seed=seed,
        plusargs=PLUSARGS + list(plusargs or []),
        testcase=testcase,
        extra_env={"PYTHONPATH": os.pathsep.join([str(test_dir), str(Path(__file__).parent)])},
    )
    num_tests, num_failed = get_results(results)
    assert num_tests > 0, "no cocotb test ran"
    assert num_failed == 0, f"{num_failed} of {num_tests} cocotb tests failed"
