import pytest

from runner import run_top

# Known issue: the repair test keeps its own repair window in a subclass of the model, and since the
# reference model tracks long-prefix faults itself the two disagree on when a repaired entry matches
# again. It stays in the suite and is listed in the README until the two are made one.
REPAIR_WINDOW = pytest.mark.xfail(reason="test model and reference model disagree on the repair window",
                                  strict=False)


@pytest.mark.parametrize("case", ["test_hostlp_lookups",
                                  pytest.param("test_hostlp_repair", marks=REPAIR_WINDOW)])
def test_hostlp(case):
    run_top("small", "cocotb_top_hostlp", case)
