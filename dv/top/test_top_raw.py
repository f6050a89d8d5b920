import pytest

from runner import run_top

# Known issue: the RTL on main takes a pointer beyond its table modulo the depth and accepts
# commands that carry one. The tests stay in the suite until the range checks land.
NO_RANGE_CHECKS = pytest.mark.xfail(
    reason="no depth check of route results, group, member, ACL and trie pointers on main", strict=False
)

SMALL_CASES = [
    "raw_range_refused",
    "raw_lp_array_unused",
    "raw_lp_golden_in_use",
    "raw_host_slot",
    "raw_counter_word",
    "raw_free_blocks_overwritten",
    "raw_acl_rows",
    pytest.param("raw_commands_beyond", marks=NO_RANGE_CHECKS),
    pytest.param("raw_route_pointers_beyond", marks=NO_RANGE_CHECKS),
    pytest.param("raw_acl_pointers_beyond", marks=NO_RANGE_CHECKS),
    pytest.param("raw_trie_pointers_beyond", marks=NO_RANGE_CHECKS),
]


@pytest.mark.parametrize("case", SMALL_CASES)
def test_raw(case):
    run_top("small", "cocotb_top_raw", case)


def test_raw_range_host_full():
    run_top("full", "cocotb_top_raw", "raw_range_host_full")
