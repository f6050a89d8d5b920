import pytest

from runner import run_top

RULE_CASES = [
    "config_register",
    "mem_read_last_word",
    "irq_event_beats_clear",
    "error_log_meets",
    "command_buffering",
    "csr_write_visibility",
    "registers_at_completion",
    "bubbles_after_delete",
    "command_time_bound",
    "scrub_enabled_during_init",
]


@pytest.mark.parametrize("case", RULE_CASES)
def test_rules(case):
    run_top("small", "cocotb_top_rules", case)
