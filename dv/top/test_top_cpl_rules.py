import pytest

from runner import run_top

CPL_CASES = [
    "cpl_queue_multibeat",
    "cpl_counters_multibeat",
    "cpl_status_bits",
    "cmd_partial_gaps",
    "cpl_every_status",
]


@pytest.mark.parametrize("case", CPL_CASES)
def test_cpl_rules(case):
    run_top("small", "cocotb_top_cpl_rules", case)
