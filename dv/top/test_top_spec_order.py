import pytest

from runner import run_top

ORDER_CASES = [
    "order_unchanged_commit",
    "order_profile_switch",
    "order_insert_limits",
    "order_errlog_memories",
]


@pytest.mark.parametrize("case", ORDER_CASES)
def test_spec_order(case):
    run_top("small", "cocotb_top_spec_order", case)
