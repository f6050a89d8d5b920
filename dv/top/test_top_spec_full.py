import pytest

from runner import run_top

FULL_CASES = [
    "full_exact_tables_full",
    "full_trie_out_of_memory",
    "full_acl4_near_capacity",
    "full_acl6_near_capacity",
]


@pytest.mark.parametrize("case", FULL_CASES)
def test_spec_full(case):
    run_top("full", "cocotb_top_spec_full", case)


# The result memory needs about 131,000 inserts, so make test leaves this fill out.
@pytest.mark.long
def test_spec_full_result_memory():
    run_top("full", "cocotb_top_spec_full", "full_result_memory_out_of_memory")
