import sys
from pathlib import Path

UNIT_DIR = Path(__file__).resolve().parent
sys.path.insert(0, str(UNIT_DIR.parent / "common"))

from unit_build import filelist, package, run_unit  # noqa: E402


def test_acl_leaf():
    sources = (package() + filelist("common") + filelist("acl_leaf") + filelist("sva_common")
               + filelist("sva_acl_leaf") + [UNIT_DIR / "uaru_acl_leaf_harness.sv"])
    run_unit("acl_leaf", "uaru_acl_leaf_harness", sources, "cocotb_aclleaf", UNIT_DIR, seed=2718,
             defines={"UARU_SIZE_SMALL": 1})
