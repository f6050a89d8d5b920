import pytest

from runner import run_top

REGISTER_CASES = [
    "regs_unmapped_and_read_only",
    "regs_byte_strobes",
    "regs_bad_command_irq",
    "regs_bad_command_irq_cycle",
    "regs_scrub_pause",
    "regs_prot_ignored",
]


@pytest.mark.parametrize("case", REGISTER_CASES)
def test_spec_regs(case):
    run_top("small", "cocotb_top_spec_regs", case)
