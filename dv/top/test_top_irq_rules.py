import pytest

from runner import run_top

IRQ_CASES = [
    "irq_w1c_meets_handover",
    "irq_enable_meets_handover",
    "irq_two_bad_commands",
    "irq_stalled_then_reset",
    "irq_each_malformation",
]


@pytest.mark.parametrize("case", IRQ_CASES)
def test_irq_rules(case):
    run_top("small", "cocotb_top_irq_rules", case)
