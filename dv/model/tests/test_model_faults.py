from test_model_units import acl_model, completion, full_model, ip4, rule4, run

from uaru_model import Completion, Key, acl_node, host_buckets, mem_inject, mem_read, mem_write, route_add, route_del, route_mod, secded
from uaru_model.acl import AclAction, AclRoot, acl_internal, acl_leaf, F_DST_ADDR
from uaru_model.consts import (
    FAMILY_IPV4,
    FAMILY_IPV6,
    MEM_ACL_L2,
    MEM_ACL_LANE0,
    MEM_HOST_SLOT0,
    MEM_LP_ARRAY,
    MEM_LP_GOLDEN,
    RES_FORWARD,
    RES_LOOKUP_ERROR,
    SRC_LONG_PREFIX,
    ST_OK,
)
from uaru_model import acl_root, acl_rule
from uaru_model.hostlp import lp_entry

BUCKETS = 64


def statuses(model, key, key_num):
    return sorted(expectation.result.status for expectation in model.candidates(key, key_num))


# HOST SLOTS
def test_host_double_bit_hits_both_ways_keys_only():
    model = full_model()
    key = Key(dst_addr=ip4("10.1.7.9"))
    way0, way1 = host_buckets(0, FAMILY_IPV4, ip4("10.1.7.9"), BUCKETS)
    run(model, mem_inject(MEM_HOST_SLOT0 + 2, way0, 3), commit_point=5)
    assert statuses(model, key, 6) == [RES_FORWARD]
    run(model, mem_inject(MEM_HOST_SLOT0 + 4 + 1, way1, 3, 140), commit_point=8)
    assert statuses(model, key, 7) == [RES_FORWARD]
    assert statuses(model, key, 8) == [RES_LOOKUP_ERROR]
    others = [Key(dst_addr=ip4(f"10.1.{n}.1")) for n in range(40)]
    clean = [other for other in others if host_buckets(0, FAMILY_IPV4, other.dst_addr, BUCKETS)[1] != way1]
    assert clean and all(statuses(model, other, 9) == [RES_FORWARD] for other in clean)

    # A raw MEM_WRITE of a clean codeword repairs the word
    run(model, mem_write(MEM_HOST_SLOT0 + 5, way1, 0), commit_point=12)
    assert statuses(model, key, 12) == [RES_FORWARD]


def test_host_bucket_of_profile_vrf():
    model = full_model()
    run(model, route_add(4, FAMILY_IPV4, 0, 0, index=3))
    key = Key(dst_addr=ip4("10.1.7.9"), vrf=4)
    way0 = host_buckets(4, FAMILY_IPV4, key.dst_addr, BUCKETS)[0]
    run(model, mem_inject(MEM_HOST_SLOT0, way0, 1, 2), commit_point=1)
    assert statuses(model, key, 2) == [RES_LOOKUP_ERROR]


# LONG-PREFIX ARRAY
V6_PREFIX = 0x2001_0DB8 << 96


def long_prefix_model():
    """A /80 in entry 0, a /96 inside it in entry 1, and a host route inside both."""
    model = full_model()
    run(model, route_add(0, FAMILY_IPV6, 80, V6_PREFIX, index=3))
    run(model, route_add(0, FAMILY_IPV6, 96, V6_PREFIX | (7 << 32), index=2))
    run(model, route_add(0, FAMILY_IPV6, 128, V6_PREFIX | 5, index=4))
    return model


def see(model, key, key_num, status):
    """Check key number key_num the way the scoreboard does, with a result of the given
    status, and return the expectation it matched."""
    for expectation in model.candidates(key, key_num):
        if expectation.result.status == status:
            model.observed(key_num, expectation)
            return expectation
    raise AssertionError(f"key {key_num}: no candidate with status {status}")


def clean_read(model, entry, commit_point):
    run(model, mem_read(MEM_LP_ARRAY, entry), commit_point=commit_point, beats=5, extra_beats=(0, 0, 0, 0))


def test_long_prefix_routes_take_the_lowest_free_entry():
    model = long_prefix_model()
    assert sorted(model.head.lp_entries) == [0, 1]
    run(model, route_del(0, FAMILY_IPV6, 80, V6_PREFIX))
    run(model, route_add(0, FAMILY_IPV6, 100, V6_PREFIX | (1 << 40), index=1))
    assert model.head.lp_index[(0, 100, (V6_PREFIX | (1 << 40)) >> 28)] == 0
    key = Key(family=FAMILY_IPV6, dst_addr=V6_PREFIX | (7 << 32) | 9)
    assert model.expected(key, 0).match_len == 96


def test_long_prefix_error_until_repair():
    model = long_prefix_model()
    inner = Key(family=FAMILY_IPV6, dst_addr=V6_PREFIX | (7 << 32) | 9)
    host = Key(family=FAMILY_IPV6, dst_addr=V6_PREFIX | 5)
    v4 = Key(dst_addr=ip4("10.1.1.1"))

    # One bit changes no result
    run(model, mem_inject(MEM_LP_ARRAY, 1, 10), commit_point=4)
    assert statuses(model, inner, 5) == [RES_FORWARD]
    assert model.candidates(inner, 5)[0].result.source == SRC_LONG_PREFIX
    clean_read(model, 1, 6)

    # Two bits: the first key that meets them sees the error, later ones may see the repair
    run(model, mem_inject(MEM_LP_ARRAY, 1, 10, 11), commit_point=8)
    assert statuses(model, inner, 7) == [RES_FORWARD]
    assert statuses(model, inner, 8) == [RES_LOOKUP_ERROR]
    see(model, inner, 8, RES_LOOKUP_ERROR)
    assert statuses(model, host, 9) == [RES_FORWARD]
    assert statuses(model, v4, 9) == [RES_FORWARD]
    assert statuses(model, inner, 9) == [RES_FORWARD, RES_LOOKUP_ERROR]
    see(model, inner, 9, RES_LOOKUP_ERROR)
    repaired = see(model, inner, 10, RES_FORWARD)
    assert repaired.repair == (1,) and repaired.result.match_len == 96
    assert statuses(model, inner, 11) == [RES_FORWARD]
    assert model.long_prefix_event_bounds() == (2, 2)


def test_long_prefix_clean_read_ends_the_window():
    model = long_prefix_model()
    inner = Key(family=FAMILY_IPV6, dst_addr=V6_PREFIX | (7 << 32) | 9)
    run(model, mem_inject(MEM_LP_ARRAY, 1, 10, 11), commit_point=2)
    see(model, inner, 2, RES_LOOKUP_ERROR)

    # A MEM_READ that still shows the error changes nothing, a clean one ends the window
    _, syndrome, _, _ = secded.decode(0b11 << 10, 0, 163)
    cmd = mem_read(MEM_LP_ARRAY, 1)
    header = cmd.opcode | (5 << 8) | (ST_OK << 32) | (9 << 64) | ((syndrome << 16 | 1 << 29) << 96)
    assert not model.complete(cmd, Completion.decode([header, 0b11 << 10, 0, 0, 0])).errors
    assert statuses(model, inner, 10) == [RES_FORWARD, RES_LOOKUP_ERROR]
    clean_read(model, 1, 11)
    assert statuses(model, inner, 10) == [RES_FORWARD, RES_LOOKUP_ERROR]
    assert statuses(model, inner, 11) == [RES_FORWARD]


def test_long_prefix_repair_gives_up_on_a_broken_golden_word():
    model = long_prefix_model()
    inner = Key(family=FAMILY_IPV6, dst_addr=V6_PREFIX | (7 << 32) | 9)
    run(model, mem_inject(MEM_LP_GOLDEN, 1, 3, 4), commit_point=1)
    run(model, mem_inject(MEM_LP_ARRAY, 1, 10, 11), commit_point=2)
    see(model, inner, 2, RES_LOOKUP_ERROR)
    assert statuses(model, inner, 3) == [RES_LOOKUP_ERROR]
    model.view.lp_reload((1,))
    assert model.view.lp_gave_up == {1} and model.view.lp_errors() == []
    assert statuses(model, inner, 4) == [RES_LOOKUP_ERROR]

    # A write of the golden word lets the entry be reported and repaired again
    good = lp_entry(0, 96, V6_PREFIX | (7 << 32), 2)
    run(model, mem_write(MEM_LP_GOLDEN, 1, good), commit_point=6)
    see(model, inner, 6, RES_LOOKUP_ERROR)
    assert see(model, inner, 7, RES_FORWARD).repair == (1,)


def test_long_prefix_repair_sees_no_command_ahead_of_its_commit():
    model = long_prefix_model()
    inner = Key(family=FAMILY_IPV6, dst_addr=V6_PREFIX | (7 << 32) | 9)
    run(model, mem_inject(MEM_LP_ARRAY, 1, 10, 11), commit_point=2)
    run(model, route_mod(0, FAMILY_IPV6, 96, V6_PREFIX | (7 << 32), index=1), commit_point=20)
    see(model, inner, 3, RES_LOOKUP_ERROR)
    old = [expectation.result.next_hop for expectation in model.candidates(inner, 10)]
    assert old == [0, 2], "below the commit point: the broken entry or its old golden data"
    assert [expectation.result.next_hop for expectation in model.candidates(inner, 20)] == [1]


def test_long_prefix_events_count_keys():
    model = long_prefix_model()
    inner = Key(family=FAMILY_IPV6, dst_addr=V6_PREFIX | (7 << 32) | 9)
    host = Key(family=FAMILY_IPV6, dst_addr=V6_PREFIX | 5)
    run(model, mem_inject(MEM_LP_ARRAY, 0, 30, 31), commit_point=1)
    run(model, mem_inject(MEM_LP_ARRAY, 1, 10, 11), commit_point=1)
    see(model, host, 1, RES_FORWARD)
    see(model, inner, 2, RES_LOOKUP_ERROR)
    see(model, host, 3, RES_FORWARD)
    see(model, inner, 4, RES_LOOKUP_ERROR)
    see(model, host, 5, RES_FORWARD)
    see(model, inner, 6, RES_FORWARD)
    see(model, host, 7, RES_FORWARD)
    assert [event.entry for event in model.long_prefix_events] == [0] * 5
    assert model.long_prefix_event_bounds() == (4, 5)
    assert model.long_prefix_event_bounds(2, 5) == (3, 3)


# ACL WALK
def test_acl_node_and_lane_errors_follow_the_walk():
    low = rule4(1, 1, AclAction(qos=4), dst_prefix=ip4("10.1.0.0"), dst_len=16)
    high = rule4(2, 1, AclAction(qos=5), dst_prefix=ip4("10.129.0.0"), dst_len=16)
    model = acl_model([low, high])
    # Root cuts one bit of the destination (bit 23), children at level 2 words 8 and 9
    root = AclRoot(valid=1, family=FAMILY_IPV4, default_action=AclAction(qos=3), node=acl_internal(8, [(F_DST_ADDR, 23, 1)]))
    run(model, acl_rule(0, 6, FAMILY_IPV4, low.encode()))
    run(model, acl_rule(1, 6, FAMILY_IPV4, high.encode()))
    run(model, acl_node(2, 8, acl_leaf(6, 0b0001)))
    run(model, acl_node(2, 9, acl_leaf(6, 0b0100)))
    run(model, acl_root(5, 0, root.encode(), rules=[low, high]))
    left = Key(dst_addr=ip4("10.1.3.3"))
    right = Key(dst_addr=ip4("10.129.3.3"))
    assert model.expected(left, 1).qos == 4 and model.expected(right, 1).qos == 5

    run(model, mem_inject(MEM_ACL_L2, 8, 7, 9), commit_point=2)
    assert statuses(model, left, 2) == [RES_LOOKUP_ERROR]
    assert statuses(model, right, 2) == [RES_FORWARD]
    run(model, mem_write(MEM_ACL_L2, 8, acl_leaf(6, 0b0001)), commit_point=3)
    assert statuses(model, left, 3) == [RES_FORWARD]

    # Lane 1 holds slots 2 and 3: the right leaf reads it, the left leaf reads lane 0 only
    run(model, mem_inject(MEM_ACL_LANE0 + 1, 6, 0, 300), commit_point=4)
    assert statuses(model, right, 4) == [RES_LOOKUP_ERROR]
    assert statuses(model, left, 4) == [RES_FORWARD]
    run(model, mem_inject(MEM_ACL_LANE0 + 1, 6, 0, 300), commit_point=5)
    run(model, mem_inject(MEM_ACL_LANE0, 6, 12), commit_point=6)
    assert statuses(model, left, 6) == [RES_FORWARD] and statuses(model, right, 6) == [RES_FORWARD]
    assert model.expected(left, 6).qos == 4


# INJECT CHECKS
def test_inject_same_bit_twice_is_refused():
    model = full_model()
    assert model.decide(mem_inject(MEM_HOST_SLOT0, 3, 9, 9))[0] != ST_OK
    assert model.decide(mem_inject(MEM_HOST_SLOT0, 3, 9, 10))[0] == ST_OK


def test_acl_switch_reports_the_new_version():
    model = full_model()
    from uaru_model import acl_switch

    cmd = acl_switch(7)
    assert model.complete(cmd, completion(cmd, ST_OK, 0)).errors
    header = cmd.opcode | (1 << 8) | (ST_OK << 32) | (1 << 96)
    model = full_model()
    assert not model.complete(cmd, Completion.decode([header])).errors
    header = cmd.opcode | (1 << 8) | (ST_OK << 32) | (3 << 64)
    assert not model.complete(cmd, Completion.decode([header])).errors
