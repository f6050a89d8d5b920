from runner import run_top


def test_fill_and_drain():
    run_top("small", "cocotb_top_exhaust", "fill_and_drain")
