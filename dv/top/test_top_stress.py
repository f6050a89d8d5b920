import pytest

from runner import run_top

CASES = [
    pytest.param("stress_mixed", id="mixed"),
    pytest.param("stress_counter_read_hang", id="counter_read_hang"),
    pytest.param("stress_inject_beside_repair", id="inject_beside_repair"),
    pytest.param("stress_host_insert_hang", id="host_insert_hang"),
]


@pytest.mark.parametrize("case", CASES)
def test_top_stress(case):
    run_top("small", "cocotb_top_stress", case)
