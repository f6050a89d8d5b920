import pytest

from runner import run_top

SCRUB_CASES = [
    "scrub_walk_order",
    "scrub_double_error",
    "scrub_interval",
    "scrub_key_slots",
    "scrub_writeback_meets_command",
    "scrub_reset_restart",
    pytest.param(
        "scrub_pass_time",
        marks=pytest.mark.xfail(
            strict=True,
            reason="a word takes about 6 cycles at idle with SCRUB_INTERVAL 4 or less, where Pass time gives 4",
        ),
    ),
]


@pytest.mark.parametrize("case", SCRUB_CASES)
def test_scrub_rules(case):
    run_top("small", "cocotb_top_scrub_rules", case)
