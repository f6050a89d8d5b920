import pytest

from runner import run_top

SMALL_CASES = [
    "raw_range_refused",
    "raw_lp_array_unused",
    "raw_lp_golden_in_use",
    "raw_host_slot",
    "raw_counter_word",
    "raw_free_blocks_overwritten",
    "raw_acl_rows",
    "raw_commands_beyond",
    "raw_route_pointers_beyond",
    "raw_acl_pointers_beyond",
    "raw_trie_pointers_beyond",
]


@pytest.mark.parametrize("case", SMALL_CASES)
def test_raw(case):
    run_top("small", "cocotb_top_raw", case)


def test_raw_range_host_full():
    run_top("full", "cocotb_top_raw", "raw_range_host_full")
