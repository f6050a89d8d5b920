import pytest

from runner import run_top

ACL_CASES = [
    "init_every_word",
    "acl_version_cycle",
    "acl_root_rewrite",
    "acl_reserved_stored",
    "acl_unread_lanes",
    "acl_rule_row_beyond",
]


@pytest.mark.parametrize("case", ACL_CASES)
def test_spec_acl(case):
    run_top("small", "cocotb_top_spec_acl", case)
