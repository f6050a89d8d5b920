import pytest

from runner import run_top


@pytest.mark.parametrize("case", ["test_hostlp_lookups", "test_hostlp_repair"])
def test_hostlp(case):
    run_top("small", "cocotb_top_hostlp", case)
