import pytest

from runner import run_top

KEY_CASES = [
    "keys_acl_field_decode",
    "reset_outputs_async",
    "init_keys_and_done",
    "acl_lane_slots",
    "acl_walk_levels",
    "acl_rule_compares",
    "acl_merge_precedence",
    "acl_switch_traffic",
    "acl_command_checks",
]


@pytest.mark.parametrize("case", KEY_CASES)
def test_spec_keys(case):
    run_top("small", "cocotb_top_spec_keys", case)
