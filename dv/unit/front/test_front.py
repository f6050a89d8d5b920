import os
import xml.etree.ElementTree as ElementTree
from pathlib import Path

import pytest
from cocotb_tools.runner import get_runner

UNIT_DIR = Path(__file__).resolve().parent
REPO = UNIT_DIR.parents[2]
BUILD = REPO / "build" / "front"


def file_list(name):
    sources = []
    for line in (REPO / "rtl" / name).read_text().splitlines():
        line = line.strip()
        if not line or line.startswith("//") or line.startswith("#"):
            continue
        if line.startswith("-f "):
            sources += file_list(Path(line[3:].strip()).name)
        else:
            sources.append(REPO / line)
    return sources


def sources(harness):
    return (
        [REPO / "rtl/pkg/uaru_pkg.sv"]
        + file_list("common.f")
        + file_list("front.f")
        + file_list("sva_common.f")
        + file_list("sva_front.f")
        + [REPO / "rtl/sva/uaru_result_path_sva.sv"]
        + [UNIT_DIR / harness]
    )


def run(toplevel, module, defines, expected_tests, seed):
    build_dir = BUILD / toplevel
    runner = get_runner("verilator")
    runner.build(
        sources=sources(f"{toplevel}.sv"),
        hdl_toplevel=toplevel,
        build_dir=build_dir,
        defines=defines,
        build_args=[
            "--assert",
            "--x-assign", "unique",
            "--x-initial", "unique",
            "-Wno-fatal",
            "-Wno-lint",
            "-Wno-style",
            "-O2",
        ],
        always=True,
    )
    results = runner.test(
        test_module=module,
        hdl_toplevel=toplevel,
        build_dir=build_dir,
        test_dir=build_dir,
        test_args=["+verilator+rand+reset+2"],
        seed=seed,
        extra_env={"PYTHONPATH": str(UNIT_DIR) + os.pathsep + os.environ.get("PYTHONPATH", "")},
    )
    # The runner only raises on failures it finds in the file, so count the
    # passes too and catch a run that stopped early.
    root = ElementTree.parse(results).getroot()
    cases = root.findall(".//testcase")
    failed = [c.get("name") for c in cases if c.find("failure") is not None or c.find("error") is not None]
    assert not failed, f"failed: {failed}"
    assert len(cases) == expected_tests, f"{len(cases)} of {expected_tests} tests ran"


def test_intake_and_output():
    run("uaru_front_harness", "cocotb_intake", {}, expected_tests=5, seed=1234)


def test_nexthop():
    run("uaru_nexthop_harness", "cocotb_nexthop", {"UARU_SIZE_SMALL": 1}, expected_tests=6, seed=4321)
