import pytest

from runner import run_top

CSR_CASES = [
    "csr_writable_reset_and_fields",
    "csr_w1c_and_strobes",
    "csr_errlog_merge_newest",
    "csr_errlog_corrected_full",
    "csr_errlog_snapshot_rules",
    "csr_errlog_repeat_saturates",
    "csr_secded_layout",
    "csr_read_channel",
    "csr_alloc_free_abort",
]


@pytest.mark.parametrize("case", CSR_CASES)
def test_spec_csr(case):
    run_top("small", "cocotb_top_spec_csr", case)
