import pytest

from runner import run_top

LIMIT_CASES = [
    "table_full_registers_edge",
    "ipv6_trie_out_of_memory",
    "vrf_walking_ones",
    "reset_clock_stopped",
]


@pytest.mark.parametrize("case", LIMIT_CASES)
def test_spec_limits(case):
    run_top("small", "cocotb_top_spec_limits", case)
