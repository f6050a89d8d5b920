import pytest

from runner import run_top

SPEC_CASES = [
    "spec_read_buffer",
    "spec_route_bits_ignored",
    "spec_key_bits_ignored",
    "spec_unread_words",
]


@pytest.mark.parametrize("case", SPEC_CASES)
def test_spec_check(case):
    run_top("small", "cocotb_top_spec_checks", case)
