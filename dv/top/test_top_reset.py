from runner import run_top


def test_reset_mid_traffic():
    run_top("small", "cocotb_top_reset", "reset_mid_traffic")
