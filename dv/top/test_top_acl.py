import pytest

from runner import run_top

# Two 300-rule trees side by side need more node words than the small build has.
ACL_SIZES = {"uc3_acl_replace": "full", "dr15_acl_families": "small"}
ACL_CASES = sorted(ACL_SIZES)


@pytest.mark.parametrize("case", ACL_CASES)
def test_acl(case):
    run_top(ACL_SIZES[case], "cocotb_top_acl", case)
