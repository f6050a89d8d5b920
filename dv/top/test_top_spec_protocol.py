import pytest

from runner import run_top

PROTOCOL_CASES = [
    "delete_then_nh_write",
    "bubble_wrap_delete",
    "aborted_insert_reclaim",
    "ecc_abort_reclaim",
]


@pytest.mark.parametrize("case", PROTOCOL_CASES)
def test_spec_protocol(case):
    run_top("small", "cocotb_top_spec_protocol", case)
