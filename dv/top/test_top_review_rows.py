import pytest

from runner import run_top

ROW_CASES = [
    "dr05_rule_slots_full",
]


@pytest.mark.parametrize("case", ROW_CASES)
def test_review_rows(case):
    run_top("small", "cocotb_top_review_rows", case)
