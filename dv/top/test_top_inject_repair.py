import pytest

from runner import run_top

CASES = [
    pytest.param("test_inject_beside_repair", id="inject_beside_repair"),
    pytest.param("test_queued_injects_same_entry", id="queued_injects_same_entry"),
    pytest.param("test_queued_injects_other_entry", id="queued_injects_other_entry"),
]


@pytest.mark.parametrize("case", CASES)
def test_top_inject_repair(case):
    run_top("small", "cocotb_top_inject_repair", case)
