import pytest

from runner import run_top

CASES = [
    pytest.param("stress_mixed", id="mixed"),
    pytest.param(
        "stress_counter_read_hang",
        id="counter_read_hang",
        marks=pytest.mark.xfail(
            strict=True,
            reason="on seed 9101 a COUNTER_READ started with long-prefix and golden-copy errors under "
            "repair and the scrubber on never completes, while STATUS.CMD_BUSY stays set and bubbles go on",
        ),
    ),
    pytest.param(
        "stress_inject_beside_repair",
        id="inject_beside_repair",
        marks=pytest.mark.xfail(
            strict=True,
            reason="on seed 17 a long-prefix repair posts its write between the read and the write of a "
            "MEM_INJECT, which the interface specification rules out and a_inject_no_write_between asserts",
        ),
    ),
    pytest.param(
        "stress_host_insert_hang",
        id="host_insert_hang",
        marks=pytest.mark.xfail(
            strict=True,
            reason="on seed 102 without compare-array injects a host ROUTE_ADD never completes, far past "
            "its service-time bound, while STATUS.CMD_BUSY stays set and bubbles go on",
        ),
    ),
]


@pytest.mark.parametrize("case", CASES)
def test_top_stress(case):
    run_top("small", "cocotb_top_stress", case)
