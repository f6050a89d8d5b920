import pytest

from review_support import child_address, errlog_entry, internal_bit, ipv4, node_children, node_fields, stride_value
from runner import run_top

REVIEW_CASES = [
    "dr01_large_copy",
    "dr01_child_block_copy",
    "dr02_add_then_nh_write",
    "dr03_cpl_backpressure",
    "dr04_latency_after_stall",
    "dr08_update_time",
    "dr08_bubble_rate",
    "dr10_ecc_abort",
    "dr13_shared_result_word",
    "dr16_error_log",
    "malformed_under_traffic",
    "sync_ordering",
    "profile_fields",
    "prefix_lengths",
]


@pytest.mark.parametrize("case", REVIEW_CASES)
def test_review(case):
    run_top("small", "cocotb_top_review", case)


# HELPER CHECKS
def test_stride_values():
    address = ipv4(10, 1, 64, 0)
    assert stride_value(0, address, 1) == 0b000010
    assert stride_value(0, address, 2) == 0b100000
    assert stride_value(0, address, 3) == 0b000101
    assert stride_value(0, address, 4) == 0b000000
    assert stride_value(1, 0x2001 << 112, 1) == 0b001000
    assert stride_value(0, ipv4(0, 0, 0, 3), 6) == 0b110000


def test_child_address_by_popcount():
    word = (0x40 << 191) | (0b1011_0000 << 127)
    fields = node_fields(word)
    assert fields["child_base"] == 0x40
    assert child_address(fields, 4) == 0x40
    assert child_address(fields, 5) == 0x41
    assert child_address(fields, 7) == 0x42
    assert child_address(fields, 6) is None


def test_node_children_from_routes():
    routes = [
        (24, ipv4(10, 32, 0, 0)),
        (20, ipv4(10, 33, 64, 0)),
        (22, ipv4(10, 33, 68, 0)),
        (18, ipv4(10, 34, 0, 0)),
        (19, ipv4(10, 48, 0, 0)),
        (32, ipv4(10, 35, 0, 1)),
        (12, ipv4(10, 32, 0, 0)),
    ]
    assert node_children(routes, 0, ipv4(10, 32, 0, 0), 3) == {0b000000, 0b000101}
    assert node_children(routes, 0, ipv4(10, 32, 0, 0), 2) == {0b100010, 0b100011}
    assert node_children(routes, 0, ipv4(10, 33, 64, 0), 4) == set()


def test_internal_bits():
    assert internal_bit(1, 0) == 0
    assert internal_bit(1, 1) == 1
    assert internal_bit(2, 0) == 2
    assert internal_bit(6, 63) == 125


def test_errlog_entry_fields():
    value = 12 | (9 << 6) | (0x43 << 30) | (1 << 46) | (2 << 47) | (300 << 49)
    entry = errlog_entry(value & 0xFFFFFFFF, value >> 32)
    assert entry == {"mem": 12, "addr": 9, "syndrome": 0x43, "uncorrectable": 1, "source": 2, "repeat": 300}
