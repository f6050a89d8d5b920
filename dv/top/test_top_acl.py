import pytest

from runner import run_top

ACL_CASES = ["uc3_acl_replace", "dr15_acl_families"]


@pytest.mark.parametrize("case", ACL_CASES)
def test_acl(case):
    run_top("small", "cocotb_top_acl", case)
