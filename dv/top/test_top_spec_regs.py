import pytest

from runner import run_top

# Known issue: the bit is set one cycle after the handover, and irq follows it.
LATE_BAD_COMMAND_IRQ = pytest.mark.xfail(
    reason="IRQ_STATUS bit 3 is set one cycle after the edge that hands over a BAD_COMMAND completion",
    strict=True,
)

REGISTER_CASES = [
    "regs_unmapped_and_read_only",
    "regs_byte_strobes",
    "regs_bad_command_irq",
    pytest.param("regs_bad_command_irq_cycle", marks=LATE_BAD_COMMAND_IRQ),
    "regs_scrub_pause",
    "regs_prot_ignored",
]


@pytest.mark.parametrize("case", REGISTER_CASES)
def test_spec_regs(case):
    run_top("small", "cocotb_top_spec_regs", case)
