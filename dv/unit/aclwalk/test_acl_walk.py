import os
import sys
import xml.etree.ElementTree as ElementTree
from pathlib import Path

from cocotb_tools.runner import get_runner

UNIT_DIR = Path(__file__).resolve().parent
COMMON = UNIT_DIR.parent / "common"

# The simulator's Python path is taken from this process
if str(COMMON) not in sys.path:
    sys.path.insert(0, str(COMMON))

from unit_build import REPO, filelist, package  # noqa: E402

BUILD = REPO / "build" / "aclwalk"


def sources():
    files = package()
    for name in ("common", "fabric", "front", "host", "acl", "sva_common", "sva_fabric", "sva_front",
                 "sva_acl"):
        files += filelist(name)
    return files + [UNIT_DIR / "uaru_acl_walk_harness.sv"]


def test_acl_walk():
    toplevel = "uaru_acl_walk_harness"
    runner = get_runner("verilator")
    runner.build(
        sources=sources(),
        hdl_toplevel=toplevel,
        build_dir=BUILD,
        defines={"UARU_SIZE_SMALL": 1},
        build_args=[
            "--assert",
            "--x-assign", "unique",
            "--x-initial", "unique",
            "-Wno-fatal",
            "-Wno-lint",
            "-Wno-style",
            "-O2",
        ],
        always=False,
    )
    results = runner.test(
        test_module="cocotb_acl_walk",
        hdl_toplevel=toplevel,
        build_dir=BUILD,
        test_dir=BUILD,
        test_args=["+verilator+rand+reset+2"],
        seed=2027,
        extra_env={
            "PYTHONPATH": os.pathsep.join(
                [str(UNIT_DIR), str(COMMON), os.environ.get("PYTHONPATH", "")]),
            "UARU_ACL_SEED": os.environ.get("UARU_ACL_SEED", "0"),
        },
    )
    root = ElementTree.parse(results).getroot()
    cases = root.findall(".//testcase")
    failed = [c.get("name") for c in cases if c.find("failure") is not None or c.find("error") is not None]
    assert not failed, f"failed: {failed}"
    assert len(cases) == 6, f"{len(cases)} of 6 tests ran"
