import pytest

from runner import run_top

ROUTE_CASES = [
    "routes_host_fill",
    "routes_host_command_ecc",
    "routes_host_slot_match",
    "routes_lp_full",
    "routes_lp_golden_abort",
    "routes_counter_clear_burst",
    "routes_counter_replaced",
    "routes_counter_acl_switch",
    "routes_counter_redirect",
]


@pytest.mark.parametrize("case", ROUTE_CASES)
def test_spec_routes(case):
    run_top("small", "cocotb_top_spec_routes", case)
