import pytest

from runner import run_top

SCRUB_CASES = [
    "scrub_walk_order",
    "scrub_double_error",
    "scrub_interval",
    "scrub_key_slots",
    "scrub_writeback_meets_command",
    "scrub_reset_restart",
    "scrub_pass_time",
]


@pytest.mark.parametrize("case", SCRUB_CASES)
def test_scrub_rules(case):
    run_top("small", "cocotb_top_scrub_rules", case)
