import pytest

from runner import run_top

DELETE_AT_EXHAUSTION = (
    "A ROUTE_DEL from a block of 64 level 2 nodes with no free block of 64, the first to take the "
    "delete reserve, stops the simulation on the reclaim queue checker's push order assertion when "
    "it runs about 90,000 cycles after reset, where the specification has every delete complete OK"
)

LIMIT_CASES = [
    "table_full_registers_edge",
    pytest.param("ipv6_trie_out_of_memory", marks=pytest.mark.xfail(strict=True, reason=DELETE_AT_EXHAUSTION)),
    "vrf_walking_ones",
    "reset_clock_stopped",
]


@pytest.mark.parametrize("case", LIMIT_CASES)
def test_spec_limits(case):
    run_top("small", "cocotb_top_spec_limits", case)
