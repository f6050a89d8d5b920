import pytest

from runner import run_top

COMMAND_CASES = [
    "spec_cmd_resync_lookalike",
    "spec_cmd_reserved_every_opcode",
    "spec_cmd_refusal_boundaries",
    "spec_cmd_refusal_boundaries_v6",
    "spec_cmd_commit_boundary",
    "spec_cmd_commit_boundary_v6",
    "spec_cmd_same_word_order",
    "spec_cmd_shared_result_word",
    "spec_cmd_mod_when_full",
]


@pytest.mark.parametrize("case", COMMAND_CASES)
def test_spec_commands(case):
    run_top("small", "cocotb_top_spec_commands", case)


def test_spec_commands_group_bounds_full():
    run_top("full", "cocotb_top_spec_commands", "spec_cmd_group_bounds_full")
