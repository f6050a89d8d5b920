import pytest

from runner import run_top

GAP_CASES = [
    "gap_single_bit_errors",
    "gap_double_bit_result_word",
    "gap_ipv6_traffic",
    "gap_reset_csr_write",
    "gap_key_ready_independent",
    "gap_mem_read_syndrome",
]


@pytest.mark.parametrize("case", GAP_CASES)
def test_gap(case):
    run_top("small", "cocotb_top_gaps", case)
