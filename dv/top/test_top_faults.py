import pytest

from runner import run_top

FAULT_CASES = [
    "faults_scrub_line_rate",
    "faults_scrub_repairs",
    "faults_inject_single",
    "faults_inject_double",
    "faults_inject_burst",
    "faults_inject_commit_words",
    "faults_reset_mid_scrub",
    "faults_reset_mid_inject",
    "faults_errlog_snapshot",
]


@pytest.mark.parametrize("case", FAULT_CASES)
def test_faults(case):
    run_top("small", "cocotb_top_faults", case)
