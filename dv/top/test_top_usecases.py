import pytest

from runner import run_top

SMALL_CASES = ["uc2_route_changes", "uc4_ecmp_rebalance", "uc6_counters"]


def test_uc1_line_rate():
    run_top("full", "cocotb_top_usecases", "uc1_line_rate")


@pytest.mark.parametrize("case", SMALL_CASES)
def test_usecase(case):
    run_top("small", "cocotb_top_usecases", case)
