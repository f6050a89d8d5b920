import pytest

from runner import run_top

RESULT_CASES = [
    "results_ecmp_slot_boundaries",
    "results_vrf_family_isolation",
    "results_prefix_precedence",
    "results_status_fields",
    "results_acl_priority_width",
    "results_acl_merge",
    "results_profile_per_class",
]


@pytest.mark.parametrize("case", RESULT_CASES)
def test_spec_results(case):
    run_top("small", "cocotb_top_spec_results", case)
