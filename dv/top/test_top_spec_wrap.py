import re

import pytest

from cocotb_top_spec_wrap import LOAD_MARK
from env import CLOCK_PERIOD_PS
from runner import run_top

WRAP_CASES = [
    "wrap_traffic_commits",
    "wrap_exact_points",
]

# The load of the key number register breaks the intake checker's step rule once, by design.
# That one failure is let through, so a second failed assertion of any kind still ends the
# run, and the log must show exactly that failure at the edge after the load.
STEP_ASSERTION = "u_key_intake_sva.a_key_num_step"


def check_one_step_failure(results):
    log = (results.parent / "sim.log").read_text()
    errors = [line for line in log.splitlines() if "%Error" in line]
    loads = [int(time) for time in re.findall(LOAD_MARK + r" (\d+) ps", log)]
    assert len(errors) == 1 and STEP_ASSERTION in errors[0], f"expected one failure of {STEP_ASSERTION}, the log has {errors}"
    assert len(loads) == 1, f"expected one key number load, the log has {len(loads)}"
    failed_at = int(re.match(r"\[(\d+)\]", errors[0]).group(1))
    assert 0 < failed_at - loads[0] <= CLOCK_PERIOD_PS, (
        f"{STEP_ASSERTION} failed at {failed_at} ps, the register was loaded at {loads[0]} ps"
    )


@pytest.mark.parametrize("case", WRAP_CASES)
def test_spec_wrap(case):
    check_one_step_failure(run_top("small", "cocotb_top_spec_wrap", case, assertion_failures=1))
