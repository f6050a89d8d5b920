import pytest

from runner import run_top


@pytest.mark.parametrize(
    "case",
    [
        "test_lp_repair_commit_point",
        "test_lp_repair_golden_rewrite",
        "test_lp_error_counts",
    ],
)
def test_long_prefix(case):
    run_top("small", "cocotb_top_long_prefix", case)
