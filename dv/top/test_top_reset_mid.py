import pytest

from runner import run_top


@pytest.mark.parametrize("case", ["reset_mid_cuckoo_move", "reset_mid_acl_switch", "reset_mid_counter_read"])
def test_reset_mid_command(case):
    run_top("small", "cocotb_top_reset_mid", case)
