import pytest

from runner import run_top

CASES = [
    pytest.param(
        "test_inject_beside_repair",
        id="inject_beside_repair",
        marks=pytest.mark.xfail(
            strict=True,
            reason="a long-prefix repair started by keys that meet an injected compare-entry error posts its "
            "write between the read and the write of a following MEM_INJECT of a next-hop word, which the "
            "interface specification rules out and a_inject_no_write_between asserts",
        ),
    ),
]


@pytest.mark.parametrize("case", CASES)
def test_top_inject_repair(case):
    run_top("small", "cocotb_top_inject_repair", case)
