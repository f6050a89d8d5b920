import pytest

from runner import run_top

FAULT_CASES = [
    "host_slot_errors",
    "long_prefix_errors",
    "acl_errors",
    "counter_errors",
    "dr17_cuckoo_abort",
    "exhaustion",
    "reset_with_units",
]


@pytest.mark.parametrize("case", FAULT_CASES)
def test_unit_fault(case):
    run_top("small", "cocotb_top_unit_faults", case)
