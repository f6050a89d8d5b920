import zlib

import pytest

from uaru_model.consts import LEGACY_UNITS

from uaru_model import (
    Completion,
    Key,
    UaruModel,
    acl_node,
    acl_root,
    acl_rule,
    acl_switch,
    counter_read,
    crc32c,
    ecmp_group,
    ecmp_member,
    host_buckets,
    mem_inject,
    mem_read,
    next_hop_entry,
    nh_write,
    profile_word,
    route_add,
    route_del,
    route_mod,
    secded,
)
from uaru_model.acl import AclAction, AclRoot, AclRule, acl_internal, acl_leaf
from uaru_model.consts import (
    ALL_UNITS,
    FAMILY_IPV4,
    FAMILY_IPV6,
    KIND_ECMP,
    KIND_NEXT_HOP,
    MEM_ACL_ROOT,
    MEM_NEXT_HOP,
    MEM_NH_COUNTER,
    MEM_RULE_COUNTER,
    OP_ACL_SWITCH,
    RES_BYPASS,
    RES_DENY,
    RES_FORWARD,
    RES_LOOKUP_ERROR,
    RES_NO_ROUTE,
    SRC_DEFAULT,
    SRC_HOST,
    SRC_LONG_PREFIX,
    SRC_NONE,
    SRC_REDIRECT,
    SRC_TRIE,
    ST_BAD_COMMAND,
    ST_ECC_ERROR,
    ST_EXISTS,
    ST_OK,
    ST_TABLE_FULL,
    ST_UNSUPPORTED,
)
from uaru_model.codec import route_result


def ip4(text):
    a, b, c, d = (int(part) for part in text.split("."))
    return (a << 24) | (b << 16) | (c << 8) | d


def completion(cmd, status=ST_OK, commit_point=0, beats=1, extra_beats=()):
    header = cmd.opcode | (beats << 8) | (cmd.tag << 16) | (status << 32) | (commit_point << 64)
    return Completion.decode([header, *extra_beats])


def run(model, cmd, status=ST_OK, commit_point=0, beats=1, extra_beats=()):
    check = model.complete(cmd, completion(cmd, status, commit_point, beats, extra_beats))
    assert check.errors == [], check.errors
    return check


def full_model(**options):
    model = UaruModel("small", units=ALL_UNITS, **options)
    for index, port in ((1, 11), (2, 22), (3, 33), (4, 44)):
        run(model, nh_write(index, next_hop_entry(egress_port=port)))
    run(model, route_add(0, FAMILY_IPV4, 0, 0, index=1))
    run(model, route_add(0, FAMILY_IPV4, 16, ip4("10.1.0.0"), index=2))
    return model


# HASHES
def test_crc32c_check_value():
    assert crc32c(b"123456789") == 0xE3069283
    assert crc32c(b"") == 0


def test_host_bucket_by_hand():
    data = bytes([0, 7]) + bytes(12) + bytes([10, 1, 2, 3])
    way0 = (zlib.crc32(data) * 64) >> 32
    way1 = (crc32c(data) * 64) >> 32
    assert host_buckets(7, FAMILY_IPV4, ip4("10.1.2.3") | (0xFF << 40), 64) == (way0, way1)
    data6 = bytes([1, 0]) + (0x2001_0DB8 << 96 | 5).to_bytes(16, "big")
    assert host_buckets(0, FAMILY_IPV6, 0x2001_0DB8 << 96 | 5, 12288)[0] == (zlib.crc32(data6) * 12288) >> 32


# ROUTES
def test_route_sources_and_precedence():
    model = full_model()
    run(model, route_add(0, FAMILY_IPV4, 32, ip4("10.1.2.3"), index=3))
    prefix6 = 0x2001_0DB8_0000_0001 << 64
    run(model, route_add(0, FAMILY_IPV6, 48, prefix6, index=1))
    run(model, route_add(0, FAMILY_IPV6, 100, prefix6 | (0xABC << 28), index=2))
    run(model, route_add(0, FAMILY_IPV6, 128, prefix6 | (0xABC << 28) | 5, index=4))
    cases = [
        (Key(dst_addr=ip4("10.1.2.3")), RES_FORWARD, SRC_HOST, 32, 3),
        (Key(dst_addr=ip4("10.1.2.4")), RES_FORWARD, SRC_TRIE, 16, 2),
        (Key(dst_addr=ip4("11.0.0.0")), RES_FORWARD, SRC_DEFAULT, 0, 1),
        (Key(family=FAMILY_IPV6, dst_addr=prefix6 | (0xABC << 28) | 5), RES_FORWARD, SRC_HOST, 128, 4),
        (Key(family=FAMILY_IPV6, dst_addr=prefix6 | (0xABC << 28) | 6), RES_FORWARD, SRC_LONG_PREFIX, 100, 2),
        (Key(family=FAMILY_IPV6, dst_addr=prefix6 | 6), RES_FORWARD, SRC_TRIE, 48, 1),
        (Key(family=FAMILY_IPV6, dst_addr=1), RES_NO_ROUTE, SRC_NONE, 0, 0),
    ]
    for key, status, source, length, hop in cases:
        result = model.expected(key, 0)
        assert (result.status, result.source, result.match_len, result.next_hop) == (status, source, length, hop)


def test_host_and_long_prefix_statuses():
    model = full_model()
    assert model.decide(route_add(0, FAMILY_IPV4, 32, 1))[0] == ST_OK
    legacy = UaruModel("small", units=LEGACY_UNITS)
    assert legacy.decide(route_add(0, FAMILY_IPV4, 32, 1))[0] == ST_UNSUPPORTED
    for number in range(16):
        run(model, route_add(0, FAMILY_IPV6, 70, (number + 1) << 100, index=1))
    assert model.decide(route_add(0, FAMILY_IPV6, 70, 1 << 127))[0] == ST_TABLE_FULL
    assert model.decide(route_add(0, FAMILY_IPV6, 70, 1 << 100))[0] == ST_EXISTS
    run(model, route_del(0, FAMILY_IPV6, 70, 1 << 100))
    assert model.decide(route_add(0, FAMILY_IPV6, 70, 1 << 127))[0] == ST_OK
    run(model, route_add(0, FAMILY_IPV4, 32, ip4("1.1.1.1"), index=2))
    cmd = route_add(0, FAMILY_IPV4, 32, ip4("1.1.1.2"), index=2)
    assert model.complete(cmd, completion(cmd, ST_TABLE_FULL, 0)).errors
    tolerant = full_model(allow_table_full=True)
    assert not tolerant.complete(cmd, completion(cmd, ST_TABLE_FULL, 0)).errors
    cmd = route_add(0, FAMILY_IPV6, 70, 1 << 120)
    assert tolerant.complete(cmd, completion(cmd, ST_TABLE_FULL, 0)).errors


# ACL
def rule4(rule_id, rank, action, **fields):
    return AclRule(family=FAMILY_IPV4, rule_id=rule_id, rank=rank, action=action, **fields)


def acl_model(rules, default=AclAction(qos=3), family=FAMILY_IPV4, table=5):
    model = full_model()
    root = AclRoot(valid=1, family=family, default_action=default, node=acl_leaf(0, 1)).encode()
    run(model, acl_root(table, 0, root, rules=rules))
    model.set_profile(0, profile_word(acl4_enable=1, acl4_table=table, port_class=0x5A), 0)
    return model


def test_acl_priority_and_ties():
    permit = AclAction(qos=7, count=1)
    deny = AclAction(deny=1, qos=2)
    rules = [
        rule4(40, 10, permit, dst_prefix=ip4("10.1.0.0"), dst_len=16),
        rule4(30, 10, deny, dst_prefix=ip4("10.1.2.0"), dst_len=24, dst_port_lo=80, dst_port_hi=80),
        rule4(20, 50, deny, dst_prefix=ip4("10.0.0.0"), dst_len=8),
    ]
    model = acl_model(rules)
    result = model.expected(Key(dst_addr=ip4("10.1.2.3"), dst_port=80), 0)
    assert (result.status, result.acl_hit, result.rule_id, result.qos, result.acl_count) == (RES_DENY, 1, 30, 2, 0)
    assert (result.source, result.next_hop, result.match_len) == (SRC_NONE, 0, 0)
    result = model.expected(Key(dst_addr=ip4("10.1.2.3"), dst_port=81), 0)
    assert (result.status, result.rule_id, result.qos, result.acl_count, result.next_hop) == (RES_FORWARD, 40, 7, 1, 2)
    result = model.expected(Key(dst_addr=ip4("10.9.0.1")), 0)
    assert (result.status, result.rule_id) == (RES_DENY, 20)
    result = model.expected(Key(dst_addr=ip4("11.0.0.1")), 0)
    assert (result.status, result.acl_hit, result.rule_id, result.qos, result.source) == (RES_FORWARD, 0, 0, 3, SRC_DEFAULT)



def test_acl_tie_goes_to_lowest_slot():
    tied = [
        rule4(9, 4, AclAction(qos=slot), slot=slot, dst_prefix=ip4("10.1.0.0"), dst_len=16)
        for slot in (11, 6, 14, 7)
    ]
    worse = [
        rule4(9, 5, AclAction(qos=1), slot=1, dst_prefix=ip4("10.1.0.0"), dst_len=16),
        rule4(10, 4, AclAction(qos=2), slot=2, dst_prefix=ip4("10.1.0.0"), dst_len=16),
    ]
    model = acl_model(tied + worse)
    result = model.expected(Key(dst_addr=ip4("10.1.2.3")), 0)
    assert (result.acl_hit, result.rule_id, result.qos) == (1, 9, 6)
    model = acl_model(worse + tied[::-1])
    assert model.expected(Key(dst_addr=ip4("10.1.2.3")), 0).qos == 6
    better = rule4(9, 4, AclAction(deny=1, qos=3), slot=3, dst_prefix=ip4("10.1.2.0"), dst_len=24)
    model = acl_model(tied + [better])
    result = model.expected(Key(dst_addr=ip4("10.1.2.3")), 0)
    assert (result.status, result.qos) == (RES_DENY, 3)
    assert model.expected(Key(dst_addr=ip4("10.1.9.3")), 0).qos == 6
    assert AclRule.decode(FAMILY_IPV4, tied[0].encode()) == rule4(9, 4, AclAction(qos=11), dst_prefix=ip4("10.1.0.0"), dst_len=16)

def test_acl_fields_and_port_class():
    action = AclAction(deny=1)
    rules = [
        rule4(1, 1, action, src_prefix=ip4("192.168.1.0"), src_len=24),
        rule4(2, 1, action, src_port_lo=1000, src_port_hi=2000),
        rule4(3, 1, action, proto=17, proto_mask=0xFF),
        rule4(4, 1, action, dscp=0x2E, dscp_mask=0x3F),
        rule4(5, 1, action, tcp_flags=0x02, tcp_flags_mask=0x12),
        rule4(6, 1, action, port_class=0x50, port_class_mask=0xF0),
    ]
    base = dict(dst_addr=ip4("10.1.0.1"), src_addr=ip4("1.1.1.1"), src_port=5, proto=6, dscp=0, tcp_flags=0x10)
    model = acl_model(rules[:5])
    assert model.expected(Key(**base), 0).status == RES_FORWARD
    hits = [
        (dict(src_addr=ip4("192.168.1.77") | (0xF << 60)), 1),
        (dict(src_port=2000), 2),
        (dict(proto=17), 3),
        (dict(dscp=0x2E), 4),
        (dict(tcp_flags=0x02 | 0x40), 5),
    ]
    for change, rule_id in hits:
        result = model.expected(Key(**{**base, **change}), 0)
        assert (result.status, result.rule_id) == (RES_DENY, rule_id), change
    assert model.expected(Key(**{**base, "src_port": 2001}), 0).status == RES_FORWARD
    assert model.expected(Key(**{**base, "tcp_flags": 0x12}), 0).status == RES_FORWARD
    assert acl_model(rules[5:]).expected(Key(**base), 0).rule_id == 6


def test_acl_redirect_bypass_and_empty_group():
    redirect = AclAction(redirect=1, qos=9, count=1, target=route_result(KIND_NEXT_HOP, 4))
    to_group = AclAction(redirect=1, target=route_result(KIND_ECMP, 3))
    rules = [
        rule4(7, 1, redirect, dst_prefix=ip4("10.1.0.0"), dst_len=16),
        rule4(8, 1, to_group, dst_prefix=ip4("20.0.0.0"), dst_len=8),
    ]
    model = acl_model(rules)
    result = model.expected(Key(dst_addr=ip4("10.1.1.1")), 0)
    assert (result.status, result.source, result.match_len, result.next_hop, result.egress_port) == (
        RES_FORWARD,
        SRC_REDIRECT,
        0,
        4,
        44,
    )
    assert (result.qos, result.acl_hit, result.acl_count, result.rule_id) == (9, 1, 1, 7)
    result = model.expected(Key(dst_addr=ip4("20.1.1.1")), 0)
    assert (result.status, result.source, result.match_len, result.next_hop) == (RES_NO_ROUTE, SRC_REDIRECT, 0, 0)
    model.set_profile(0, profile_word(route_enable=0, acl4_enable=1, acl4_table=5), 10)
    result = model.expected(Key(dst_addr=ip4("10.1.1.1")), 10)
    assert (result.status, result.source, result.next_hop) == (RES_FORWARD, SRC_REDIRECT, 4)
    result = model.expected(Key(dst_addr=ip4("30.1.1.1")), 10)
    assert (result.status, result.qos, result.acl_hit) == (RES_BYPASS, 3, 0)


def test_acl_family_errors_and_invalid_root():
    model = acl_model([], family=FAMILY_IPV6)
    result = model.expected(Key(dst_addr=ip4("10.1.1.1")), 0)
    assert (result.status, result.source, result.match_len, result.qos) == (RES_LOOKUP_ERROR, SRC_NONE, 0, 0)
    invalid = AclRoot(valid=0, family=FAMILY_IPV6, default_action=AclAction(deny=1)).encode()
    run(model, acl_root(5, 0, invalid), commit_point=4)
    result = model.expected(Key(dst_addr=ip4("10.1.1.1")), 4)
    assert (result.status, result.qos, result.acl_hit) == (RES_FORWARD, 0, 0)
    model.set_profile(0, profile_word(acl6_enable=1, acl6_table=5), 5)
    assert model.expected(Key(dst_addr=ip4("10.1.1.1")), 5).qos == 0


def test_acl_root_uncorrectable():
    model = acl_model([])
    run(model, mem_inject(MEM_ACL_ROOT, 10, 3, 9), commit_point=6)
    assert model.expected(Key(dst_addr=ip4("10.1.1.1")), 5).status == RES_FORWARD
    assert model.expected(Key(dst_addr=ip4("10.1.1.1")), 6).status == RES_LOOKUP_ERROR


def test_acl_switch_by_commit_point():
    old = [rule4(1, 1, AclAction(deny=1), dst_prefix=ip4("10.1.0.0"), dst_len=16)]
    new = [rule4(1, 1, AclAction(qos=4), dst_prefix=ip4("10.1.0.0"), dst_len=16)]
    model = acl_model(old)
    root = AclRoot(valid=1, family=FAMILY_IPV4, node=acl_leaf(1, 1)).encode()
    run(model, acl_root(5, 1, root, rules=new), commit_point=10)
    key = Key(dst_addr=ip4("10.1.1.1"))
    assert model.expected(key, 15).status == RES_DENY
    switch = acl_switch(5)
    header = switch.opcode | (1 << 8) | (20 << 64) | (1 << 96)  # data bit 0: the new version
    assert not model.complete(switch, Completion.decode([header])).errors
    assert model.acl_active_version(5) == 1
    assert model.expected(key, 19).status == RES_DENY
    result = model.expected(key, 20)
    assert (result.status, result.qos, result.rule_id) == (RES_FORWARD, 4, 1)
    run(model, acl_root(5, 0, 0), commit_point=21)
    run(model, acl_node(3, 9, acl_internal(4, [(1, 0, 4)])), commit_point=21)
    assert model.expected(key, 25).qos == 4


def test_acl_command_checks():
    model = full_model()
    assert model.decide(acl_node(1, 0, 0))[0] == ST_BAD_COMMAND
    assert model.decide(acl_node(10, 0, 0))[0] == ST_BAD_COMMAND
    assert model.decide(acl_node(9, 255, 0))[0] == ST_OK
    assert model.decide(acl_node(2, 256, 0))[0] == ST_BAD_COMMAND
    assert model.decide(acl_rule(7, 127, FAMILY_IPV6, 0))[0] == ST_OK
    assert model.decide(acl_rule(0, 128, FAMILY_IPV4, 0))[0] == ST_BAD_COMMAND
    # Node words: cut ends, widths, child blocks, kinds, leaf rows and masks
    assert model.decide(acl_node(2, 0, acl_internal(0, [(1, 125, 3)])))[0] == ST_OK
    assert model.decide(acl_node(2, 0, acl_internal(0, [(1, 126, 3)])))[0] == ST_BAD_COMMAND
    assert model.decide(acl_node(2, 0, acl_internal(0, [(5, 2, 4), (4, 99, 0)])))[0] == ST_OK
    assert model.decide(acl_node(2, 0, acl_internal(0, [(5, 3, 4)])))[0] == ST_BAD_COMMAND
    assert model.decide(acl_node(2, 0, acl_internal(0, [(0, 0, 3), (1, 0, 3), (4, 0, 3)])))[0] == ST_BAD_COMMAND
    assert model.decide(acl_node(8, 0, acl_internal(254, [(4, 0, 1)])))[0] == ST_OK
    assert model.decide(acl_node(8, 0, acl_internal(255, [(4, 0, 1)])))[0] == ST_BAD_COMMAND
    assert model.decide(acl_node(9, 0, acl_internal(0, [(4, 0, 1)])))[0] == ST_BAD_COMMAND
    assert model.decide(acl_node(2, 0, 3))[0] == ST_BAD_COMMAND
    assert model.decide(acl_node(2, 0, acl_leaf(127, 0xFF00)))[0] == ST_OK
    assert model.decide(acl_node(2, 0, acl_leaf(128, 1)))[0] == ST_BAD_COMMAND
    assert model.decide(acl_node(2, 0, acl_leaf(0, 0x1FF)))[0] == ST_BAD_COMMAND
    # A valid root knows its family, and a root with valid clear is not checked
    v6_leaf = AclRoot(valid=1, family=FAMILY_IPV6, node=acl_leaf(0, 0x100)).encode()
    v4_leaf = AclRoot(valid=1, family=FAMILY_IPV4, node=acl_leaf(0, 0x100)).encode()
    assert model.decide(acl_root(1, 0, v6_leaf))[0] == ST_BAD_COMMAND
    assert model.decide(acl_root(1, 0, v4_leaf))[0] == ST_OK
    assert model.decide(acl_root(1, 0, AclRoot(valid=0, node=3).encode()))[0] == ST_OK
    # Rule prefix lengths within the address width, valid rules only
    long4 = AclRule(family=FAMILY_IPV4, rule_id=1, rank=1, src_len=33).encode()
    assert model.decide(acl_rule(0, 0, FAMILY_IPV4, long4))[0] == ST_BAD_COMMAND
    assert model.decide(acl_rule(0, 0, FAMILY_IPV4, long4 & ~(1 << 255)))[0] == ST_OK
    long6 = AclRule(family=FAMILY_IPV6, rule_id=1, rank=1, dst_len=129).encode()
    assert model.decide(acl_rule(0, 0, FAMILY_IPV6, long6))[0] == ST_BAD_COMMAND
    assert UaruModel("small", units=LEGACY_UNITS).decide(acl_switch(1))[0] == ST_UNSUPPORTED
    assert acl_switch(1).opcode == OP_ACL_SWITCH


def test_rule_word_layout():
    rule = AclRule(
        family=FAMILY_IPV4,
        rule_id=0x1234,
        rank=0xBEEF,
        action=AclAction(deny=1, qos=5, target=route_result(KIND_ECMP, 9)),
        src_prefix=0x01020304,
        dst_prefix=0x0A0B0C0D,
        src_len=24,
        dst_len=32,
        dst_port_lo=80,
        dst_port_hi=81,
        port_class_mask=0xFF,
        port_class=0x77,
    )
    word = rule.encode()
    assert word & 0xFFFFFFFF == 0x01020304
    assert (word >> 32) & 0xFFFFFFFF == 0x0A0B0C0D
    assert (word >> 70) & 0x3F == 32
    assert (word >> 108) & 0xFFFF == 80
    assert (word >> 184) & 0xFF == 0x77
    assert (word >> 200) & 0xFFFF == 0xBEEF
    assert (word >> 216) & 0x3FFF == 0x1234
    assert (word >> 230) & ((1 << 25) - 1) == (1 << 24) | (5 << 18) | (1 << 16) | 9
    assert word >> 255 == 1
    assert AclRule.decode(FAMILY_IPV4, word) == rule
    six = AclRule(family=FAMILY_IPV6, rule_id=3, rank=2, dst_prefix=1 << 127, dst_len=1)
    assert six.encode() >> 451 == 1 and (six.encode() >> 264) & 0xFF == 1
    assert AclRule.decode(FAMILY_IPV6, six.encode()) == six


def test_node_and_root_layout():
    assert acl_leaf(0x7FF, 0x8001) == 2 | (0x7FF << 2) | (0x8001 << 13)
    node = acl_internal(0xABC, [(1, 24, 8)])
    assert node & 3 == 1 and (node >> 44) & 0xFFF == 0xABC and (node >> 2) & 0x3FFF == (1 << 11) | (24 << 4) | 8
    root = AclRoot(valid=1, family=1, default_action=AclAction(count=1), node=5).encode()
    assert root >> 90 == 1 and (root >> 89) & 1 == 1 and (root >> 64) & 0x1FFFFFF == 1 << 22 and root & 0xFF == 5


# COUNTERS
def counter_completion(model, cmd, commit_point, packets, byte_count):
    return model.complete(cmd, completion(cmd, ST_OK, commit_point, 2, ((byte_count << 64) | packets,)))


def test_counter_read_by_commit_point():
    model = full_model()
    count = AclAction(count=1)
    rules = [rule4(9, 1, count, dst_prefix=ip4("10.1.0.0"), dst_len=16)]
    run(model, acl_root(5, 0, AclRoot(valid=1, node=acl_leaf(0, 1)).encode(), rules=rules))
    model.set_profile(0, profile_word(acl4_enable=1, acl4_table=5), 0)
    key = Key(dst_addr=ip4("10.1.1.1"), pkt_len=100)
    other = Key(dst_addr=ip4("11.1.1.1"), pkt_len=7)
    read = counter_read(MEM_RULE_COUNTER, 9, clear=True)
    assert not counter_completion(model, read, 3, 3, 300).errors
    nh_read = counter_read(MEM_NH_COUNTER, 2)
    assert not counter_completion(model, nh_read, 5, 5, 500).errors
    for number in range(6):
        model.account(number, model.expected(key, number), key.pkt_len)
    model.account(6, model.expected(other, 6), other.pkt_len)
    model.settle_counters(7)
    assert model.counter_errors == []
    assert model.counter_reads_checked == 2
    assert model.counter_total(MEM_RULE_COUNTER, 9) == (3, 300)
    assert model.counter_total(MEM_NH_COUNTER, 2) == (6, 600)
    assert model.counter_total(MEM_NH_COUNTER, 1) == (1, 7)


def test_counter_read_mismatch_and_poison():
    model = full_model()
    key = Key(dst_addr=ip4("10.1.1.1"), pkt_len=64)
    assert not counter_completion(model, counter_read(MEM_NH_COUNTER, 2), 2, 1, 64).errors
    run(model, mem_inject(MEM_NH_COUNTER, 2, 0, 1), commit_point=3)
    assert model.decide(counter_read(MEM_NH_COUNTER, 2))[0] == ST_ECC_ERROR
    run(model, counter_read(MEM_NH_COUNTER, 2, clear=True), status=ST_ECC_ERROR, commit_point=4)
    assert not counter_completion(model, counter_read(MEM_NH_COUNTER, 2), 5, 1, 64).errors
    for number in range(5):
        model.account(number, model.expected(key, number), key.pkt_len)
    model.settle_counters(5)
    assert len(model.counter_errors) == 1 and "expected 2 packets" in model.counter_errors[0]
    model.account(5, model.expected(key, 5), key.pkt_len)
    model.settle_counters(6)
    assert len(model.counter_errors) == 1
    assert model.decide(counter_read(MEM_NEXT_HOP, 2))[0] == ST_BAD_COMMAND
    assert model.decide(counter_read(MEM_RULE_COUNTER, 256))[0] == ST_BAD_COMMAND


def test_counter_read_beats():
    model = full_model()
    cmd = counter_read(MEM_NH_COUNTER, 1)
    assert model.complete(cmd, completion(cmd, ST_OK, 0, 1)).errors


# INJECT
def test_inject_on_tracked_words():
    model = full_model()
    run(model, mem_inject(MEM_NEXT_HOP, 2, 4), commit_point=2)
    key = Key(dst_addr=ip4("10.1.1.1"))
    assert model.expected(key, 3).egress_port == 22
    run(model, mem_inject(MEM_NEXT_HOP, 1, 5, 32 + 1), commit_point=4)
    other = Key(dst_addr=ip4("11.1.1.1"))
    assert model.expected(other, 3).status == RES_FORWARD
    assert model.expected(other, 4).status == RES_LOOKUP_ERROR
    assert model.expected(key, 4).status == RES_FORWARD
    width_bits = 32 + secded.check_bits(32)
    assert model.decide(mem_inject(MEM_NEXT_HOP, 2, width_bits))[0] == ST_BAD_COMMAND
    cmd = mem_read(MEM_NEXT_HOP, 2)
    assert model.decide(cmd)[0] == ST_OK


@pytest.mark.parametrize("mem", [15, 24, 33, 41, 42])
def test_new_memories_readable(mem):
    assert UaruModel("small", units=ALL_UNITS).decide(mem_read(mem, 0))[0] == ST_OK
    assert UaruModel("small", units=LEGACY_UNITS).decide(mem_read(mem, 0))[0] == ST_BAD_COMMAND


def test_ecmp_rebalance_moves_only_changed_slots():
    model = full_model()
    members = [1] * 4 + [2] * 4 + [3] * 4 + [4] * 4
    for offset, hop in enumerate(members):
        run(model, ecmp_member(100 + offset, hop))
    run(model, ecmp_group(3, 100, len(members)))
    run(model, route_mod(0, FAMILY_IPV4, 16, ip4("10.1.0.0"), KIND_ECMP, 3))
    keys = [Key(dst_addr=ip4("10.1.0.0") | n, src_port=n) for n in range(200)]
    before = [model.expected(key, 0).next_hop for key in keys]
    run(model, ecmp_member(100 + 8, 1), commit_point=1)
    after = [model.expected(key, 1).next_hop for key in keys]
    for key, old, new in zip(keys, before, after):
        slot = ((zlib.crc32(ip4("0.0.0.0").to_bytes(4, "big") + key.dst_addr.to_bytes(4, "big") + bytes([6]) + key.src_port.to_bytes(2, "big") + bytes(2)) & 0xFFFF) * 16) >> 16
        assert (old != new) == (slot == 8)
