import pytest

from runner import run_top

TABLE_CASES = [
    "tables_host_slot_tie",
    "tables_long_prefix_select",
    "tables_acl_leaf",
    "tables_ecmp_group_bounds",
    "tables_errlog_order",
]


@pytest.mark.parametrize("case", TABLE_CASES)
def test_spec_tables(case):
    run_top("small", "cocotb_top_spec_tables", case)
