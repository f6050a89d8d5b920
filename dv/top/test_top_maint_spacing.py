import pytest

from runner import run_top

CASES = ["counter_read_beside_repair", "mem_read_beside_counter_scrub"]


@pytest.mark.parametrize("case", CASES)
def test_top_maint_spacing(case):
    run_top("small", "cocotb_top_maint_spacing", case)
