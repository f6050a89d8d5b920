import pytest

from runner import run_top

ALLOC_CASES = [
    "alloc_free_out_of_memory_edge",
    "alloc_free_result_memory_edge",
    "alloc_delete_reserve",
    "entry_reserved_bits",
]


@pytest.mark.parametrize("case", ALLOC_CASES)
def test_spec_alloc(case):
    run_top("small", "cocotb_top_spec_alloc", case)
