from runner import run_top


def test_counters_small():
    run_top("small", "cocotb_top_counters", "test_counters")
