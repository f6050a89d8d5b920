import pytest

from runner import run_top

RESERVED_CASES = [
    "reserved_trees",
    "reserved_bit_walk",
    "reserved_word_checks",
]


@pytest.mark.parametrize("case", RESERVED_CASES)
def test_spec_reserved(case):
    run_top("small", "cocotb_top_spec_reserved", case)
