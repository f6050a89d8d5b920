import pytest

from runner import run_top

# Known issue: a repair that read the golden word before a MEM_WRITE of that word still writes
# the old data into the compare array after the MEM_WRITE.
STALE_REPAIR = pytest.mark.xfail(
    reason="a long-prefix repair writes golden data that a MEM_WRITE replaced after the repair read it", strict=True
)


@pytest.mark.parametrize(
    "case",
    [
        "test_lp_repair_commit_point",
        pytest.param("test_lp_repair_golden_rewrite", marks=STALE_REPAIR),
        "test_lp_error_counts",
    ],
)
def test_long_prefix(case):
    run_top("small", "cocotb_top_long_prefix", case)
