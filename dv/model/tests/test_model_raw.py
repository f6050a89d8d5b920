from test_model_faults import see
from test_model_units import completion, full_model, ip4, run

from uaru_model import Key, acl_node, ecmp_group, ecmp_member, mem_read, mem_write, route_add, route_del, route_mod, secded
from uaru_model.acl import AclAction, AclRoot, AclRule, acl_internal, acl_leaf, F_DST_ADDR
from uaru_model.consts import (
    FAMILY_IPV4,
    FAMILY_IPV6,
    KIND_ECMP,
    MEM_ACL_LANE0,
    MEM_ACL_L2,
    MEM_ACL_ROOT,
    MEM_ECMP_GROUP,
    MEM_ECMP_MEMBER,
    MEM_HOST_SLOT0,
    MEM_LP_ARRAY,
    MEM_LP_GOLDEN,
    RES_FORWARD,
    RES_LOOKUP_ERROR,
    RES_NO_ROUTE,
    SRC_HOST,
    SRC_LONG_PREFIX,
    ST_BAD_COMMAND,
    ST_EXISTS,
    ST_NOT_FOUND,
    ST_OK,
)
from uaru_model import acl_root, acl_rule, host_buckets, profile_word
from uaru_model.hostlp import host_slot, lp_entry

BUCKETS = 64
PREFIX = 0x2001_0DB8 << 96


def outcome(model, key, key_num):
    result = model.expected(key, key_num)
    return result.status, result.source, result.next_hop


def v6(addr):
    return Key(family=FAMILY_IPV6, dst_addr=addr)


def found(model, key, key_num):
    return sorted((expectation.result.status, expectation.result.next_hop) for expectation in model.candidates(key, key_num))


# HOST SLOTS
def test_planted_host_slot_seen_and_managed():
    model = full_model()
    host = ip4("10.1.7.9")
    way0 = host_buckets(0, FAMILY_IPV4, host, BUCKETS)[0]
    run(model, mem_write(MEM_HOST_SLOT0 + 1, way0, host_slot(FAMILY_IPV4, 0, host, 3)), commit_point=4)
    assert outcome(model, Key(dst_addr=host), 3)[1] != SRC_HOST
    assert outcome(model, Key(dst_addr=host), 4) == (RES_FORWARD, SRC_HOST, 3)
    assert model.head.route_counts.get("host", 0) == 0
    run(model, route_add(0, FAMILY_IPV4, 32, host, index=4), status=ST_EXISTS)
    run(model, route_mod(0, FAMILY_IPV4, 32, host, index=2), commit_point=6)
    assert outcome(model, Key(dst_addr=host), 6) == (RES_FORWARD, SRC_HOST, 2)
    run(model, route_del(0, FAMILY_IPV4, 32, host), commit_point=8)
    assert outcome(model, Key(dst_addr=host), 8)[1] != SRC_HOST
    assert model.head.route_counts["host"] == -1
    run(model, route_del(0, FAMILY_IPV4, 32, host), status=ST_NOT_FOUND)


# LONG-PREFIX TABLE
def test_planted_compare_entry_unknown_to_commands():
    model = full_model()
    run(model, route_add(0, FAMILY_IPV6, 80, PREFIX, index=3))
    other = PREFIX | (0x55 << 24)
    run(model, mem_write(MEM_LP_ARRAY, 1, lp_entry(0, 104, other, 4)), commit_point=2)
    assert outcome(model, v6(other | 1), 2) == (RES_FORWARD, SRC_LONG_PREFIX, 4)
    assert outcome(model, v6(PREFIX | (1 << 40)), 2) == (RES_FORWARD, SRC_LONG_PREFIX, 3)
    run(model, route_del(0, FAMILY_IPV6, 104, other), status=ST_NOT_FOUND)

    # The next insert takes entry 1, the lowest unused one, and overwrites the planted entry
    third = PREFIX | (0x77 << 24)
    run(model, route_add(0, FAMILY_IPV6, 120, third, index=2), commit_point=5)
    assert model.head.lp_entries[1] == (lp_entry(0, 120, third, 2), 0, False)
    assert outcome(model, v6(other | 1), 5) == (RES_FORWARD, SRC_LONG_PREFIX, 3)
    run(model, route_add(0, FAMILY_IPV6, 104, other, index=1), commit_point=7)
    assert outcome(model, v6(other | 1), 7) == (RES_FORWARD, SRC_LONG_PREFIX, 1)


def test_planted_golden_word_seen_by_commands_only():
    model = full_model()
    run(model, route_add(0, FAMILY_IPV6, 80, PREFIX, index=3))
    other = (0x2001_0DB9 << 96) | (0x12 << 40)
    run(model, mem_write(MEM_LP_GOLDEN, 0, lp_entry(0, 90, other, 4)), commit_point=2)
    assert outcome(model, v6(PREFIX | 1), 3) == (RES_FORWARD, SRC_LONG_PREFIX, 3)
    assert outcome(model, v6(other | 1), 3)[1] != SRC_LONG_PREFIX
    run(model, route_del(0, FAMILY_IPV6, 80, PREFIX), status=ST_NOT_FOUND)
    run(model, route_add(0, FAMILY_IPV6, 90, other, index=1), status=ST_EXISTS)
    run(model, route_mod(0, FAMILY_IPV6, 90, other, index=2), commit_point=4)
    assert outcome(model, v6(other | 1), 4) == (RES_FORWARD, SRC_LONG_PREFIX, 2)
    assert outcome(model, v6(PREFIX | 1), 4)[1] != SRC_LONG_PREFIX
    run(model, route_del(0, FAMILY_IPV6, 90, other), commit_point=6)
    assert not model.head.lp_entries


# POINTERS BEYOND A TABLE
def test_commands_with_pointers_beyond():
    model = full_model()
    assert model.decide(route_add(0, FAMILY_IPV4, 8, 0, index=1024))[0] == ST_BAD_COMMAND
    assert model.decide(route_add(0, FAMILY_IPV4, 8, 0, index=1023))[0] == ST_OK
    assert model.decide(route_mod(0, FAMILY_IPV4, 16, ip4("10.1.0.0"), kind=KIND_ECMP, index=128))[0] == ST_BAD_COMMAND
    assert model.decide(ecmp_group(1, 2040, 9))[0] == ST_BAD_COMMAND
    assert model.decide(ecmp_group(1, 2040, 8))[0] == ST_OK
    assert model.decide(ecmp_member(1, 1024))[0] == ST_BAD_COMMAND
    bad_root = AclRoot(default_action=AclAction(redirect=1, target=1024)).encode()
    assert model.decide(acl_root(1, 0, bad_root))[0] == ST_BAD_COMMAND
    assert model.decide(acl_root(1, 0, AclRoot(valid=0, default_action=AclAction(redirect=1, target=1024)).encode()))[0] == ST_OK
    counted = AclRule(FAMILY_IPV4, 256, 1, AclAction(count=1)).encode()
    assert model.decide(acl_rule(0, 0, FAMILY_IPV4, counted))[0] == ST_BAD_COMMAND
    assert model.decide(acl_rule(0, 0, FAMILY_IPV4, counted << 256))[0] == ST_BAD_COMMAND
    assert model.decide(acl_rule(0, 0, FAMILY_IPV4, AclRule(FAMILY_IPV4, 255, 1, AclAction(count=1)).encode()))[0] == ST_OK


def test_route_pointers_beyond_give_lookup_error():
    model = full_model()
    host = ip4("10.9.9.9")
    way0 = host_buckets(0, FAMILY_IPV4, host, BUCKETS)[0]
    run(model, mem_write(MEM_HOST_SLOT0, way0, host_slot(FAMILY_IPV4, 0, host, 1024)), commit_point=1)
    assert outcome(model, Key(dst_addr=host), 1)[0] == RES_LOOKUP_ERROR
    run(model, mem_write(MEM_HOST_SLOT0, way0, host_slot(FAMILY_IPV4, 0, host, 3 << 16)), commit_point=2)
    assert outcome(model, Key(dst_addr=host), 2)[0] == RES_LOOKUP_ERROR

    run(model, route_add(0, FAMILY_IPV4, 8, ip4("20.0.0.0"), kind=KIND_ECMP, index=5), commit_point=2)
    run(model, mem_write(MEM_ECMP_GROUP, 5, (9 << 16) | 2040), commit_point=3)
    assert outcome(model, Key(dst_addr=ip4("20.1.1.1")), 3)[0] == RES_LOOKUP_ERROR
    run(model, mem_write(MEM_ECMP_GROUP, 5, (1 << 16) | 2047), commit_point=4)
    assert outcome(model, Key(dst_addr=ip4("20.1.1.1")), 4) == (RES_FORWARD, 2, 0)
    run(model, mem_write(MEM_ECMP_MEMBER, 2047, 1024), commit_point=5)
    assert outcome(model, Key(dst_addr=ip4("20.1.1.1")), 5)[0] == RES_LOOKUP_ERROR
    run(model, mem_write(MEM_ECMP_GROUP, 5, 0), commit_point=6)
    assert outcome(model, Key(dst_addr=ip4("20.1.1.1")), 6)[0] == RES_NO_ROUTE


def test_acl_pointers_beyond_give_lookup_error():
    model = full_model()
    model.set_profile(0, profile_word(acl4_enable=1, acl4_table=2), 0)
    key = Key(dst_addr=ip4("10.1.2.3"))
    roots = [
        (AclRoot(node=acl_internal(252, [(F_DST_ADDR, 0, 3)])), RES_LOOKUP_ERROR),
        (AclRoot(node=acl_internal(248, [(F_DST_ADDR, 0, 3)])), RES_FORWARD),
        (AclRoot(node=acl_internal(0, [(F_DST_ADDR, 0, 5), (F_DST_ADDR, 8, 4)])), RES_LOOKUP_ERROR),
        (AclRoot(node=acl_leaf(128, 1)), RES_LOOKUP_ERROR),
        (AclRoot(node=acl_leaf(127, 1)), RES_FORWARD),
        (AclRoot(default_action=AclAction(redirect=1, target=2 << 16)), RES_LOOKUP_ERROR),
    ]
    for number, (root, status) in enumerate(roots):
        run(model, mem_write(MEM_ACL_ROOT, 4, root.encode()), commit_point=number + 1)
        assert outcome(model, key, number + 1)[0] == status, root

    rule = AclRule(FAMILY_IPV4, 300, 1, AclAction(count=1))
    run(model, mem_write(MEM_ACL_LANE0, 3, rule.encode()), commit_point=10)
    run(model, acl_root(2, 0, AclRoot(node=acl_leaf(3, 1)).encode(), rules=(rule,)), commit_point=10)
    assert outcome(model, key, 10)[0] == RES_LOOKUP_ERROR
    rule = AclRule(FAMILY_IPV4, 255, 1, AclAction(count=1))
    run(model, mem_write(MEM_ACL_LANE0, 3, rule.encode()), commit_point=11)
    run(model, acl_root(2, 0, AclRoot(node=acl_leaf(3, 1)).encode(), rules=(rule,)), commit_point=11)
    assert outcome(model, key, 11) == (RES_FORWARD, 2, 2)


def test_host_slot_written_back_over_a_placed_route():
    model = full_model()
    host = ip4("10.1.7.9")
    run(model, route_add(0, FAMILY_IPV4, 32, host, index=3), commit_point=1)
    way0 = host_buckets(0, FAMILY_IPV4, host, BUCKETS)[0]
    run(model, mem_write(MEM_HOST_SLOT0, way0, host_slot(FAMILY_IPV4, 0, host, 3)), commit_point=2)
    assert outcome(model, Key(dst_addr=host), 2) == (RES_FORWARD, SRC_HOST, 3)
    run(model, route_mod(0, FAMILY_IPV4, 32, host, index=4), commit_point=3)
    assert outcome(model, Key(dst_addr=host), 3) == (RES_FORWARD, SRC_HOST, 4)
    run(model, route_del(0, FAMILY_IPV4, 32, host), commit_point=4)
    assert outcome(model, Key(dst_addr=host), 4)[1] != SRC_HOST
    assert model.head.route_counts["host"] == 0


def test_broken_compare_entry_stands_for_its_golden_word():
    model = full_model()
    run(model, route_add(0, FAMILY_IPV6, 80, PREFIX, index=3))
    other = PREFIX | (0x55 << 24)
    run(model, mem_write(MEM_LP_ARRAY, 1, lp_entry(0, 104, other, 4)), commit_point=2)
    word = lp_entry(0, 80, PREFIX, 3)
    run(model, mem_write(MEM_LP_ARRAY, 0, word, check=secded.encode(word, 163) ^ 3, encode=False), commit_point=3)

    # The first key that meets the error cannot see its repair, a later one may
    key = v6(PREFIX | 1)
    assert found(model, key, 3) == [(RES_LOOKUP_ERROR, 0)]
    see(model, key, 3, RES_LOOKUP_ERROR)
    assert found(model, key, 4) == [(RES_FORWARD, 3), (RES_LOOKUP_ERROR, 0)]
    see(model, key, 4, RES_FORWARD)
    assert found(model, key, 5) == [(RES_FORWARD, 3)]
    assert found(model, v6(other | 1), 5) == [(RES_FORWARD, 4)]



# RESERVED BITS OF ACL WORDS
INTERNAL_RESERVED = 0xFF << 56
LEAF_RESERVED = ((1 << 35) - 1) << 29
RULE6_RESERVED = ((1 << 60) - 1) << 452


def read_back(model, mem, addr, data, check, commit_point=0):
    """The errors of a MEM_READ completion that returns data and check."""
    cmd = mem_read(mem, addr)
    cpl = completion(cmd, ST_OK, commit_point, 5, [(data >> (128 * beat)) & ((1 << 128) - 1) for beat in range(4)])
    cpl.data = check
    return model.complete(cmd, cpl).errors


def test_acl_reserved_bits_stored_and_ignored():
    model = full_model()
    run(model, route_add(0, FAMILY_IPV6, 0, 0, index=3))
    model.set_profile(0, profile_word(acl4_enable=1, acl4_table=2, acl6_enable=1, acl6_table=3), 0)

    # IPv4 tree with every reserved node bit set, and ones above the kind of an empty node
    rule4 = AclRule(FAMILY_IPV4, 7, 1, AclAction(qos=5, count=1), dst_prefix=ip4("10.1.0.0"), dst_len=16)
    leaf = acl_leaf(3, 1) | LEAF_RESERVED
    empty = ((1 << 64) - 1) ^ 3
    run(model, acl_rule(0, 3, FAMILY_IPV4, rule4.encode()), commit_point=1)
    run(model, acl_node(2, 8, leaf), commit_point=1)
    run(model, acl_node(2, 9, empty), commit_point=1)
    root4 = AclRoot(default_action=AclAction(qos=9), node=acl_internal(8, [(F_DST_ADDR, 31, 1)]) | INTERNAL_RESERVED)
    run(model, acl_root(2, 0, root4.encode(), rules=(rule4,)), commit_point=1)
    hit = model.expected(Key(dst_addr=ip4("10.1.2.3")), 1)
    miss = model.expected(Key(dst_addr=ip4("200.0.0.1")), 1)
    assert (hit.acl_hit, hit.rule_id, hit.qos) == (1, 7, 5)
    assert (miss.acl_hit, miss.qos, miss.status) == (0, 9, RES_FORWARD)

    # MEM_READ returns the word as stored, reserved bits included
    assert read_back(model, MEM_ACL_L2, 8, leaf, secded.encode(leaf, 64)) == []
    clean = leaf & ~LEAF_RESERVED
    assert read_back(model, MEM_ACL_L2, 8, clean, secded.encode(clean, 64))

    # IPv6 rule with bits 511:452 set, and a root leaf with mask bits 15:8
    rule6 = AclRule(FAMILY_IPV6, 8, 1, AclAction(qos=6), dst_prefix=1 << 127, dst_len=1, dst_port_hi=0xFFFF)
    run(model, acl_rule(2, 4, FAMILY_IPV6, rule6.encode() | RULE6_RESERVED), commit_point=2)
    upper = AclRoot(family=FAMILY_IPV6, node=acl_leaf(4, 0xF004) | LEAF_RESERVED)
    run(model, acl_root(3, 0, upper.encode(), rules=(rule6,)), status=ST_BAD_COMMAND)
    run(model, acl_root(3, 0, AclRoot(family=FAMILY_IPV6, node=acl_leaf(4, 4)).encode(), rules=(rule6,)), commit_point=2)
    for lane in range(4, 8):
        run(model, mem_write(MEM_ACL_LANE0 + lane, 4, 3, check=0, encode=False), commit_point=3)
    run(model, mem_write(MEM_ACL_ROOT, 6, upper.encode()), commit_point=3)
    key = Key(family=FAMILY_IPV6, dst_addr=(1 << 127) | 5)
    result = model.expected(key, 3)
    assert (result.status, result.acl_hit, result.rule_id) == (RES_FORWARD, 1, 8)
    word = rule6.encode() | RULE6_RESERVED
    assert read_back(model, MEM_ACL_LANE0 + 2, 4, word, secded.encode(word, 512), commit_point=3) == []
