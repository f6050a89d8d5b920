import zlib

import pytest

from uaru_model.consts import LEGACY_UNITS

from uaru_model import (
    Completion,
    Key,
    Result,
    UaruModel,
    ecmp_group,
    ecmp_member,
    malformed,
    mem_read,
    mem_write,
    next_hop_entry,
    nh_write,
    profile_word,
    route_add,
    route_del,
    route_mod,
    route_raw,
    secded,
    sync,
    unbuilt,
)
from uaru_model.consts import (
    FAMILY_IPV4,
    FAMILY_IPV6,
    KIND_ECMP,
    OP_ACL_RULE,
    OP_COUNTER_READ,
    OP_MEM_INJECT,
    OP_ROUTE_ADD,
    RES_BYPASS,
    RES_FORWARD,
    RES_LOOKUP_ERROR,
    RES_NO_ROUTE,
    SRC_DEFAULT,
    SRC_NONE,
    SRC_TRIE,
    ST_BAD_COMMAND,
    ST_EXISTS,
    ST_NOT_FOUND,
    ST_OK,
    ST_OUT_OF_MEMORY,
    ST_UNSUPPORTED,
)


def ip4(text):
    a, b, c, d = (int(part) for part in text.split("."))
    return (a << 24) | (b << 16) | (c << 8) | d


def completion(cmd, status=ST_OK, commit_point=0, beats=1, data=0, extra_beats=()):
    header = cmd.opcode | (beats << 8) | (cmd.tag << 16) | (status << 32) | (commit_point << 64) | (data << 96)
    return Completion.decode([header, *extra_beats])


def run(model, cmd, status=ST_OK, commit_point=0):
    check = model.complete(cmd, completion(cmd, status, commit_point))
    assert check.errors == [], check.errors
    return check


# ENCODINGS
def test_key_bit_positions():
    key = Key(tag=0xBEEF, ingress_class=0x2A, family=1, vrf=0x5C, pkt_len=0x1234, proto=0x11)
    key.src_addr = 1
    key.dst_addr = 1 << 127
    key.src_port, key.dst_port, key.dscp, key.tcp_flags = 0xA1B2, 0xC3D4, 0x3F, 0x81
    value = key.encode()
    assert value & 0xFFFF == 0xBEEF
    assert (value >> 16) & 0x3F == 0x2A
    assert (value >> 22) & 1 == 1
    assert (value >> 23) & 1 == 0
    assert (value >> 24) & 0xFF == 0x5C
    assert (value >> 32) & 0xFFFF == 0x1234
    assert (value >> 48) & 1 == 1
    assert (value >> 303) & 1 == 1
    assert (value >> 304) & 0xFF == 0x11
    assert (value >> 312) & 0xFFFF == 0xA1B2
    assert (value >> 328) & 0xFFFF == 0xC3D4
    assert (value >> 344) & 0x3F == 0x3F
    assert (value >> 350) & 0xFF == 0x81
    assert value >> 358 == 0
    assert Key.decode(value) == key
    assert len(key.to_bytes()) == 64 and key.to_bytes()[0] == 0xEF


def test_flow_hash_ipv4_by_hand():
    key = Key(src_addr=ip4("10.0.0.1"), dst_addr=ip4("192.168.1.2"), proto=6, src_port=1234, dst_port=80)
    by_hand = bytes.fromhex("0a000001" "c0a80102" "06" "04d2" "0050")
    assert Result.decode(0).flow_hash == 0
    from uaru_model import flow_hash

    assert flow_hash(key) == zlib.crc32(by_hand)
    key.dst_addr |= 0xDEAD << 64
    assert flow_hash(key) == zlib.crc32(by_hand)


def test_flow_hash_ipv6_by_hand():
    from uaru_model import flow_hash

    key = Key(family=1, src_addr=0x20010DB8 << 96, dst_addr=1, proto=17, src_port=53, dst_port=5353)
    by_hand = bytes.fromhex("20010db8" + "00" * 12 + "00" * 15 + "01" + "11" + "0035" + "14e9")
    assert flow_hash(key) == zlib.crc32(by_hand)


def test_result_fields():
    value = 0x7
    value |= 1 << 16
    value |= 2 << 20
    value |= 0x1234 << 24
    value |= 0x56 << 40
    value |= 0x789A << 48
    value |= 0b11 << 64
    value |= 0xCAFEF00D << 88
    value |= 24 << 120
    result = Result.decode(value.to_bytes(16, "little"))
    assert (result.tag, result.status, result.source) == (7, 1, 2)
    assert (result.next_hop, result.egress_port, result.rewrite_idx) == (0x1234, 0x56, 0x789A)
    assert (result.drop, result.punt, result.acl_hit) == (1, 1, 0)
    assert (result.flow_hash, result.match_len, result.reserved) == (0xCAFEF00D, 24, 0)
    assert result.encode() == value
    assert Result.decode(1 << 23).reserved == 1
    assert Result.decode(1 << 87).reserved == 4


def test_route_add_beats():
    cmd = route_add(vrf=7, family=FAMILY_IPV4, length=24, prefix=ip4("10.1.2.0"), kind=KIND_ECMP, index=9, tag=0x55)
    header, beat1 = cmd.beat_values()
    assert header & 0xFF == 0x01
    assert (header >> 8) & 0xF == 2
    assert (header >> 16) & 0xFFFF == 0x55
    assert (header >> 32) & 0xFF == 24
    assert (header >> 40) & 1 == 0
    assert (header >> 48) & 0xFF == 7
    assert (header >> 56) & 0x3FFFF == (1 << 16) | 9
    assert beat1 == ip4("10.1.2.0")
    frame = cmd.to_bytes()
    assert len(frame) == 32 and frame[0] == 0x01 and frame[16:20] == bytes([0, 2, 1, 10])


def test_mem_write_beats():
    cmd = mem_write(mem=12, addr=0x123, data=(1 << 511) | 5, check=0x7F, encode=False)
    beats = cmd.beat_values()
    assert len(beats) == 5
    assert (beats[0] >> 32) & 0x3F == 12
    assert (beats[0] >> 40) & 0xFFFFFF == 0x123
    assert (beats[0] >> 64) & 0xFFFF == 0x7F
    assert (beats[0] >> 80) & 1 == 0
    assert beats[1] == 5 and beats[4] == 1 << 127


def test_malformed_frames():
    cmd = malformed(nh_write(3, 0), beats=2)
    assert len(cmd.beat_values()) == 1 and (cmd.beat_values()[0] >> 8) & 0xF == 2
    cmd = malformed(route_add(0, 0, 8, 0), frame_beats=3)
    assert len(cmd.beat_values()) == 3 and (cmd.beat_values()[0] >> 8) & 0xF == 2


def test_secded_by_hand():
    # d0 sits at position 3, so c0 and c1 are set, and the overall parity of three ones is odd.
    assert secded.check_bits(32) == 7
    assert secded.encode(1, 32) == 0b1000011
    assert secded.encode(0, 224) == 0
    data = 0x1234_5678
    check = secded.encode(data, 32)
    assert secded.decode(data, check, 32) == (data, 0, 0, 0)
    fixed, syndrome, corrected, uncorrectable = secded.decode(data ^ (1 << 9), check, 32)
    assert (fixed, corrected, uncorrectable) == (data, 1, 0)
    assert syndrome & 0x3F == 14  # d9 is at position 14
    _, _, corrected, uncorrectable = secded.decode(data ^ 0b11, check, 32)
    assert (corrected, uncorrectable) == (0, 1)
    _, syndrome, corrected, _ = secded.decode(data, check ^ (1 << 6), 32)
    assert (syndrome, corrected) == (1 << 6, 1)


# LOOKUPS
def loaded_model():
    model = UaruModel("small")
    run(model, nh_write(1, next_hop_entry(egress_port=11, rewrite_idx=0x111)), commit_point=0)
    run(model, nh_write(2, next_hop_entry(egress_port=22, drop=1)), commit_point=0)
    run(model, nh_write(3, next_hop_entry(egress_port=33, punt=1)), commit_point=0)
    run(model, route_add(0, FAMILY_IPV4, 8, ip4("10.0.0.0"), index=1), commit_point=0)
    run(model, route_add(0, FAMILY_IPV4, 16, ip4("10.1.0.0"), index=2), commit_point=0)
    run(model, route_add(0, FAMILY_IPV4, 0, 0, index=3), commit_point=0)
    return model


def test_longest_match_by_hand():
    model = loaded_model()
    result = model.expected(Key(tag=1, dst_addr=ip4("10.1.2.3")), 0)
    assert (result.status, result.source, result.match_len, result.next_hop) == (RES_FORWARD, SRC_TRIE, 16, 2)
    assert (result.egress_port, result.drop, result.punt) == (22, 1, 0)
    result = model.expected(Key(tag=2, dst_addr=ip4("10.2.0.1")), 0)
    assert (result.next_hop, result.match_len, result.egress_port, result.rewrite_idx) == (1, 8, 11, 0x111)
    result = model.expected(Key(tag=3, dst_addr=ip4("11.0.0.1")), 0)
    assert (result.status, result.source, result.match_len, result.next_hop, result.punt) == (
        RES_FORWARD,
        SRC_DEFAULT,
        0,
        3,
        1,
    )
    result = model.expected(Key(tag=4, vrf=5, dst_addr=ip4("10.1.2.3")), 0)
    assert (result.status, result.source, result.next_hop, result.egress_port) == (RES_NO_ROUTE, SRC_NONE, 0, 0)
    result = model.expected(Key(tag=5, family=FAMILY_IPV6, dst_addr=ip4("10.1.2.3")), 0)
    assert result.status == RES_NO_ROUTE


def test_ipv6_match_and_upper_bits():
    model = loaded_model()
    prefix = 0x2001_0DB8_0001 << 80
    run(model, route_add(0, FAMILY_IPV6, 48, prefix, index=3))
    result = model.expected(Key(family=FAMILY_IPV6, dst_addr=prefix | 0xFFFF), 0)
    assert (result.match_len, result.next_hop) == (48, 3)
    result = model.expected(Key(dst_addr=(0xABCD << 100) | ip4("10.1.9.9")), 0)
    assert result.match_len == 16


def test_ecmp_select_by_hand():
    model = loaded_model()
    run(model, ecmp_group(5, slot_base=100, slot_count=3))
    for slot, hop in ((100, 1), (101, 2), (102, 3)):
        run(model, ecmp_member(slot, hop))
    run(model, route_add(0, FAMILY_IPV4, 24, ip4("10.9.9.0"), kind=KIND_ECMP, index=5))
    key = Key(dst_addr=ip4("10.9.9.9"), src_addr=ip4("1.2.3.4"), proto=6, src_port=1000, dst_port=80)
    hashed = zlib.crc32(bytes.fromhex("01020304" "0a090909" "06" "03e8" "0050"))
    slot = 100 + ((hashed & 0xFFFF) * 3 >> 16)
    result = model.expected(key, 0)
    assert (result.status, result.source, result.match_len) == (RES_FORWARD, SRC_TRIE, 24)
    assert result.next_hop == slot - 99 and result.flow_hash == hashed
    run(model, ecmp_group(5, slot_base=100, slot_count=0))
    result = model.expected(key, 0)
    assert (result.status, result.source, result.match_len, result.next_hop) == (RES_NO_ROUTE, SRC_TRIE, 24, 0)


def test_profiles():
    model = loaded_model()
    key = Key(ingress_class=9, vrf=3, dst_addr=ip4("10.1.0.1"))
    assert model.expected(key, 0).status == RES_NO_ROUTE
    model.set_profile(9, profile_word(vrf=0, vrf_override=1), key_lo=10, key_hi=20)
    assert model.expected(key, 5).status == RES_NO_ROUTE
    assert len(model.candidates(key, 15)) == 2
    assert model.expected(key, 20).next_hop == 2
    model.set_profile(9, profile_word(route_enable=0), key_lo=30)
    result = model.expected(key, 30)
    assert (result.status, result.source, result.next_hop) == (RES_BYPASS, SRC_NONE, 0)


def test_lookup_error_from_planted_word():
    model = loaded_model()
    data = next_hop_entry(egress_port=22, drop=1)
    run(model, mem_write(12, 2, data, check=secded.encode(data, 32) ^ 0b11, encode=False))
    assert model.expected(Key(dst_addr=ip4("10.1.2.3")), 0).status == RES_LOOKUP_ERROR
    run(model, mem_write(12, 2, data ^ 1, check=secded.encode(data, 32), encode=False))
    assert model.expected(Key(dst_addr=ip4("10.1.2.3")), 0).egress_port == 22


# COMMANDS
def test_route_statuses():
    model = loaded_model()
    assert model.decide(route_add(0, FAMILY_IPV4, 8, ip4("10.0.0.0")))[0] == ST_EXISTS
    assert model.decide(route_add(0, FAMILY_IPV4, 8, ip4("10.255.0.0")))[0] == ST_EXISTS
    assert model.decide(route_add(1, FAMILY_IPV4, 8, ip4("10.0.0.0")))[0] == ST_OK
    assert model.decide(route_del(0, FAMILY_IPV4, 12, ip4("10.0.0.0")))[0] == ST_NOT_FOUND
    assert model.decide(route_mod(0, FAMILY_IPV6, 8, 0))[0] == ST_NOT_FOUND
    assert model.decide(route_add(0, FAMILY_IPV4, 33, 0))[0] == ST_BAD_COMMAND
    assert model.decide(route_add(0, FAMILY_IPV6, 129, 0))[0] == ST_BAD_COMMAND
    assert model.decide(route_raw(OP_ROUTE_ADD, 0, FAMILY_IPV4, 9, 0, 2 << 16))[0] == ST_BAD_COMMAND
    assert model.decide(route_del(0, FAMILY_IPV4, 8, ip4("10.0.0.0"), result=3 << 16))[0] == ST_OK
    assert model.decide(route_add(0, FAMILY_IPV4, 32, 0))[0] == ST_OK
    assert model.decide(route_add(0, FAMILY_IPV6, 64, 0))[0] == ST_OK
    assert model.decide(route_add(0, FAMILY_IPV6, 65, 0))[0] == ST_OK
    assert model.decide(route_add(0, FAMILY_IPV6, 128, 0))[0] == ST_OK
    assert model.decide(route_del(0, FAMILY_IPV4, 32, 0))[0] == ST_NOT_FOUND
    assert model.decide(route_mod(0, FAMILY_IPV6, 100, 0))[0] == ST_NOT_FOUND


def test_frame_and_table_checks():
    model = UaruModel("small", units=LEGACY_UNITS)
    assert model.decide(malformed(sync(), beats=2))[0] == ST_BAD_COMMAND
    assert model.decide(malformed(route_add(0, 0, 8, 0), frame_beats=1))[0] == ST_BAD_COMMAND
    assert model.decide(malformed(sync(), opcode=0x77))[0] == ST_BAD_COMMAND
    assert model.decide(nh_write(1023, 0))[0] == ST_OK
    assert model.decide(nh_write(1024, 0))[0] == ST_BAD_COMMAND
    assert UaruModel("full").decide(nh_write(1024, 0))[0] == ST_OK
    assert model.decide(ecmp_group(127, 0, 2048))[0] == ST_OK
    assert model.decide(ecmp_group(127, 1, 2048))[0] == ST_BAD_COMMAND
    assert UaruModel("full").decide(ecmp_group(127, 0, 4096))[0] == ST_OK
    assert model.decide(ecmp_group(128, 0, 1))[0] == ST_BAD_COMMAND
    assert model.decide(ecmp_group(1, 0, 4097))[0] == ST_BAD_COMMAND
    assert model.decide(ecmp_member(2047, 1023))[0] == ST_OK
    assert model.decide(ecmp_member(2047, 1024))[0] == ST_BAD_COMMAND
    assert model.decide(ecmp_member(2048, 1))[0] == ST_BAD_COMMAND
    assert model.decide(route_add(0, 0, 8, 0, index=1024))[0] == ST_BAD_COMMAND
    assert model.decide(route_add(0, 0, 8, 0, kind=1, index=128))[0] == ST_BAD_COMMAND
    assert model.decide(mem_read(14, 2047))[0] == ST_OK
    assert model.decide(mem_read(15, 0))[0] == ST_BAD_COMMAND
    assert model.decide(mem_read(0, 512))[0] == ST_BAD_COMMAND
    for opcode in (OP_ACL_RULE, OP_COUNTER_READ, OP_MEM_INJECT):
        assert model.decide(unbuilt(opcode))[0] == ST_UNSUPPORTED
    assert model.decide(malformed(unbuilt(OP_ACL_RULE), beats=1, frame_beats=1))[0] == ST_BAD_COMMAND


def test_completion_checks():
    model = UaruModel("small", units=LEGACY_UNITS)
    cmd = route_add(0, FAMILY_IPV4, 24, ip4("10.1.2.0"), tag=77)
    check = model.complete(cmd, completion(cmd, ST_EXISTS, 5))
    assert check.errors and "status" in check.errors[0]
    cmd = route_add(0, FAMILY_IPV4, 33, 0, tag=78)
    check = model.complete(cmd, completion(cmd, ST_BAD_COMMAND, 5))
    assert any("commit point" in error for error in check.errors)
    cmd = nh_write(1, 5, tag=79)
    bad = completion(cmd, ST_OK, 3)
    bad.tag = 80
    assert any("tag" in error for error in model.complete(cmd, bad).errors)
    cmd = nh_write(1, 5, tag=81)
    assert any("below" in error for error in model.complete(cmd, completion(cmd, ST_OK, 2)).errors)
    cmd = route_add(0, FAMILY_IPV4, 24, ip4("10.1.3.0"))
    assert model.complete(cmd, completion(cmd, ST_OUT_OF_MEMORY, 9)).errors
    tolerant = UaruModel("small", allow_out_of_memory=True, units=LEGACY_UNITS)
    assert not tolerant.complete(cmd, completion(cmd, ST_OUT_OF_MEMORY, 9)).errors
    assert not tolerant.route_present(0, FAMILY_IPV4, 24, ip4("10.1.3.0"))


def test_mem_read_completion():
    model = UaruModel("small", units=LEGACY_UNITS)
    run(model, nh_write(7, 0xABCD))
    cmd = mem_read(12, 7)
    good = completion(cmd, beats=5, data=secded.encode(0xABCD, 32), extra_beats=(0xABCD, 0, 0, 0))
    assert model.complete(cmd, good).errors == []
    wrong = completion(cmd, beats=5, data=secded.encode(0xABCD, 32), extra_beats=(0xABCE, 0, 0, 0))
    assert model.complete(cmd, wrong).errors
    short = completion(cmd, beats=1, data=secded.encode(0xABCD, 32))
    assert model.complete(cmd, short).errors


def test_commit_log_before_and_after():
    model = loaded_model()
    key = Key(dst_addr=ip4("10.1.2.3"))
    run(model, route_add(0, FAMILY_IPV4, 24, ip4("10.1.2.0"), index=3), commit_point=100)
    run(model, nh_write(3, next_hop_entry(egress_port=99)), commit_point=150)
    run(model, route_del(0, FAMILY_IPV4, 24, ip4("10.1.2.0")), commit_point=150)
    assert model.decide(route_add(0, FAMILY_IPV4, 24, ip4("10.1.2.0")))[0] == ST_OK
    assert model.expected(key, 99).match_len == 16
    result = model.expected(key, 100)
    assert (result.match_len, result.egress_port) == (24, 33)
    assert model.expected(key, 149).egress_port == 33
    assert model.expected(key, 150).match_len == 16
    assert model.expected(key, 120).match_len == 24
    check = model.complete(sync(), completion(sync(), ST_OK, 140))
    assert check.errors


def test_default_route_modify_and_delete():
    model = loaded_model()
    key = Key(dst_addr=ip4("192.0.2.1"))
    run(model, route_mod(0, FAMILY_IPV4, 0, 0xFFFFFFFF, index=1), commit_point=5)
    assert model.expected(key, 5).next_hop == 1 and model.expected(key, 4).next_hop == 3
    run(model, route_del(0, FAMILY_IPV4, 0, 0), commit_point=6)
    assert model.expected(key, 6).status == RES_NO_ROUTE


@pytest.mark.parametrize("length", [1, 7, 31])
def test_prefix_bits_beyond_length_ignored(length):
    model = UaruModel("small", units=LEGACY_UNITS)
    run(model, route_add(0, FAMILY_IPV4, length, 0xFFFFFFFF, index=4))
    top_only = ((1 << length) - 1) << (32 - length)
    assert model.decide(route_add(0, FAMILY_IPV4, length, top_only))[0] == ST_EXISTS
    assert model.decide(route_add(0, FAMILY_IPV4, length, top_only ^ (1 << 31)))[0] == ST_OK
    assert model.expected(Key(dst_addr=top_only), 0).match_len == length
