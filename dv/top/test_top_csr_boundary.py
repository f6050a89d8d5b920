from runner import run_top


def test_csr_counter_boundaries():
    run_top("small", "cocotb_top_csr_boundary", "csr_counter_boundaries")
