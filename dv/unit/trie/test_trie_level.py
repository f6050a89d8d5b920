import os
import random
from collections import Counter

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

from trie_model import (
    FULL_DEPTHS,
    LOOKUP_KEY,
    MAX_TRIE_LEN,
    SLOT,
    SRC_DEFAULT,
    SRC_TRIE,
    STRIDE,
    TRIE_BEST,
    TRIE_WALK,
    chunk,
    has_child_level,
    level_reference,
    node_word,
)

INT_BITMAP_W = 126
EXT_BITMAP_W = 64
RECORDS = 3000


# ---------------------------------------------------------------------------
# STIMULUS
# ---------------------------------------------------------------------------
def random_bitmap(rng, width, mode):
    if mode == "empty":
        return 0
    if mode == "full":
        return (1 << width) - 1
    density = {"sparse": 0.05, "half": 0.5, "dense": 0.9}[mode]
    return sum(1 << i for i in range(width) if rng.random() < density)


def random_node(rng):
    int_mode = rng.choice(["empty", "full", "sparse", "sparse", "half", "dense"])
    ext_mode = rng.choice(["empty", "full", "sparse", "half", "dense"])
    return {
        "int": random_bitmap(rng, INT_BITMAP_W, int_mode),
        "ext": random_bitmap(rng, EXT_BITMAP_W, ext_mode),
        "child_base": rng.getrandbits(16),
        "result_base": rng.getrandbits(17),
    }


def directed_nodes(rng, level):
    """One node per relative length holding exactly the key's bit, for both families, and
    children placed on the last word of the next bank, one word past it, and past the top of
    the 16-bit child address."""
    cases = []
    for family in (0, 1):
        for r in range(1, STRIDE + 1):
            addr = rng.getrandbits(128)
            value = chunk(family, addr, level)
            index = (1 << r) - 2 + (value >> (STRIDE - r))
            node = random_node(rng)
            node["int"] = (1 << index) | random_bitmap(rng, index, "sparse")
            node["ext"] = 1 << value
            cases.append((family, addr, node))
    if level + 1 in FULL_DEPTHS:
        depth = FULL_DEPTHS[level + 1]
        for base, below in ((depth - 1, 0), (depth, 0), (0xFFFF, 1)):
            if base >= 1 << 16:
                continue
            for family in (0, 1):
                # A family with no child below this level has an all-zero chunk here
                if not has_child_level(level, family):
                    continue
                addr = rng.getrandbits(128)
                while chunk(family, addr, level) == 0:
                    addr = rng.getrandbits(128)
                value = chunk(family, addr, level)
                node = random_node(rng)
                node["ext"] = (1 << value) | below
                node["child_base"] = base
                cases.append((family, addr, node))
    return cases


def random_walk(rng, level, key_num, directed):
    valid = rng.random() < 0.92
    is_key = valid and rng.random() < 0.9
    if directed:
        family, addr, node = directed
        valid = is_key = True
    else:
        family = rng.randrange(2)
        addr = rng.getrandbits(128)
        node = random_node(rng)
    read = is_key and (directed is not None or rng.random() < 0.85)
    best_valid = rng.random() < 0.5
    best = {
        "valid": int(best_valid),
        "source": rng.choice([SRC_DEFAULT, SRC_TRIE]) if best_valid else 0,
        "length": rng.randrange(0, STRIDE * (level - 1) + 1),
        "entry": rng.getrandbits(20),
        "default_result": rng.getrandbits(18),
    }
    pending = {
        "valid": int(rng.random() < 0.4),
        "length": rng.randrange(0, STRIDE * (level - 1) + 1),
        "result_base": rng.getrandbits(17),
        "prefix_rank": rng.randrange(0, 63),
        "region_rank": rng.randrange(0, 64),
    }
    key = {
        "slot": {
            "valid": int(valid),
            "key": int(is_key),
            "seq": rng.getrandbits(16),
            "key_num": key_num,
        },
        "tag": rng.getrandbits(16),
        "family": family,
        "vrf": rng.getrandbits(8),
        "dst_addr": addr,
        "flow_hash": rng.getrandbits(32),
        "pkt_len": rng.getrandbits(16),
        "route_enable": int(is_key),
    }
    walk = {
        "key": key,
        "read": int(read),
        "child_addr": rng.getrandbits(16),
        "error": int(rng.random() < 0.05),
        "best": best,
        "pending": pending,
    }
    second = random_node(rng)
    if directed is not None:
        second["int"] = random_bitmap(rng, INT_BITMAP_W, "half")
    return {
        "walk": walk,
        "first": node,
        "first_err": int(rng.random() < 0.05),
        "second": second,
        "second_err": int(rng.random() < 0.05),
    }


# ---------------------------------------------------------------------------
# REFERENCE
# ---------------------------------------------------------------------------
def resolve(pending, best):
    best = dict(best)
    if pending["valid"]:
        best.update(
            valid=1,
            source=SRC_TRIE,
            length=pending["length"],
            entry=pending["result_base"] * 4 + pending["prefix_rank"] + pending["region_rank"],
        )
    return best


def apply_level(level, family, addr, node, best, coverage):
    match, ext_hit, child = level_reference(
        level, family, addr, node["int"], node["ext"], node["result_base"], node["child_base"]
    )
    if match:
        length, entry = match
        best = dict(best, valid=1, source=SRC_TRIE, length=length, entry=entry)
        coverage[("match", family, length - STRIDE * (level - 1))] += 1
    longest_set = max(
        (
            r
            for r in range(1, STRIDE + 1)
            if (node["int"] >> ((1 << r) - 2 + (chunk(family, addr, level) >> (STRIDE - r)))) & 1
        ),
        default=0,
    )
    if longest_set and STRIDE * (level - 1) + longest_set > MAX_TRIE_LEN[family]:
        coverage[("masked", family)] += 1
    return best, ext_hit, child


def expect(level, record, coverage):
    walk = record["walk"]
    key = walk["key"]
    family, addr = key["family"], key["dst_addr"]
    best = resolve(walk["pending"], walk["best"])
    error = walk["error"]
    read2 = 0
    addr2 = None
    if walk["read"]:
        error |= record["first_err"]
        if not record["first_err"]:
            best, ext_hit, child = apply_level(level, family, addr, record["first"], best, coverage)
            wanted = ext_hit and has_child_level(level, family)
            beyond = wanted and child >= FULL_DEPTHS[level + 1]
            read2 = int(wanted and not beyond)
            error |= int(beyond)
            addr2 = child
            coverage[("child", read2)] += 1
            coverage[("beyond", int(beyond))] += wanted
    read3 = 0
    child3 = None
    if read2:
        error |= record["second_err"]
        if not record["second_err"]:
            second = record["second"]
            best, ext_hit, child = apply_level(level + 1, family, addr, second, best, coverage)
            wanted = ext_hit and has_child_level(level + 1, family)
            beyond = wanted and child >= FULL_DEPTHS[level + 2]
            read3 = int(wanted and not beyond)
            error |= int(beyond)
            child3 = child
    return {
        "read2": read2,
        "addr2": addr2,
        "read3": read3,
        "child3": child3,
        "error": error,
        "best": best,
    }


def first_address(level, walk):
    key = walk["key"]
    if level == 1:
        return (key["family"] << 8) | key["vrf"]
    return walk["child_addr"] % FULL_DEPTHS[level]


# ---------------------------------------------------------------------------
# TEST
# ---------------------------------------------------------------------------
@cocotb.test()
async def level_pair_against_reference(dut):
    """Random and directed node words through two chained levels, checked every cycle."""
    level = int(os.environ["TRIE_LEVEL"])
    rng = random.Random(1000 + level)
    coverage = Counter()
    Clock(dut.clk, 10, unit="ns").start()

    dut.rst_n.value = 0
    dut.tb_first_walk_sm1.value = 0
    dut.tb_first_node_s2.value = 0
    dut.tb_first_err_s2.value = 0
    dut.tb_second_node_s5.value = 0
    dut.tb_second_err_s5.value = 0
    for _ in range(3):
        await FallingEdge(dut.clk)
    dut.rst_n.value = 1

    directed = directed_nodes(rng, level)
    records = []
    for i in range(RECORDS):
        records.append(random_walk(rng, level, i, directed[i] if i < len(directed) else None))
    expected = [expect(level, record, coverage) for record in records]

    checked = 0
    for cycle in range(RECORDS + 8):
        await FallingEdge(dut.clk)
        record = records[cycle] if cycle < RECORDS else None
        dut.tb_first_walk_sm1.value = TRIE_WALK.pack(record["walk"]) if record else 0

        # Node words come back three cycles after each address, garbage otherwise
        first_source = records[cycle - 3] if 3 <= cycle < RECORDS + 3 else None
        if first_source and first_source["walk"]["read"]:
            node = first_source["first"]
            dut.tb_first_node_s2.value = node_word(
                node["result_base"], node["child_base"], node["ext"], node["int"]
            )
            dut.tb_first_err_s2.value = first_source["first_err"]
        else:
            dut.tb_first_node_s2.value = rng.getrandbits(224)
            dut.tb_first_err_s2.value = rng.randrange(2)
        second_index = cycle - 6
        if 0 <= second_index < RECORDS and expected[second_index]["read2"]:
            node = records[second_index]["second"]
            dut.tb_second_node_s5.value = node_word(
                node["result_base"], node["child_base"], node["ext"], node["int"]
            )
            dut.tb_second_err_s5.value = records[second_index]["second_err"]
        else:
            dut.tb_second_node_s5.value = rng.getrandbits(224)
            dut.tb_second_err_s5.value = rng.randrange(2)

        await ReadOnly()

        # First access
        if record:
            walk = record["walk"]
            slot = walk["key"]["slot"]
            want_read = slot["valid"] and slot["key"] and walk["read"]
            assert int(dut.first_tb_rd_en_sm1.value) == want_read, f"record {cycle} first read"
            if want_read:
                assert int(dut.first_tb_addr_sm1.value) == first_address(level, walk), (
                    f"record {cycle} first address"
                )

        # Second access
        index = cycle - 3
        if 0 <= index < RECORDS:
            slot = records[index]["walk"]["key"]["slot"]
            want = expected[index]
            got_read = int(dut.second_tb_rd_en_s2.value)
            assert got_read == (slot["valid"] and want["read2"]), f"record {index} second read"
            if got_read:
                assert int(dut.second_tb_addr_s2.value) == want["addr2"], (
                    f"record {index} child address"
                )

        # Walk leaving the second level
        index = cycle - 6
        if 0 <= index < RECORDS:
            record_in = records[index]
            want = expected[index]
            walk_out = TRIE_WALK.unpack(dut.second_tb_walk_s5.value)
            slot_in = record_in["walk"]["key"]["slot"]
            assert walk_out["key"]["slot"]["valid"] == slot_in["valid"], f"record {index} valid"
            if slot_in["valid"]:
                assert walk_out["key"] == record_in["walk"]["key"], f"record {index} key"
                assert walk_out["error"] == want["error"], f"record {index} error"
                assert walk_out["read"] == want["read3"], f"record {index} next read"
                if want["read3"]:
                    assert walk_out["child_addr"] == want["child3"], f"record {index} next child"
                got_best = TRIE_BEST.unpack(dut.second_tb_best_s5.value)
                assert got_best == want["best"], (
                    f"record {index} best {got_best} expected {want['best']}"
                )
                checked += 1

    dut._log.info("level %d: %d records checked, coverage %s", level, checked, dict(coverage))
    assert checked > RECORDS // 2
    for family in (0, 1):
        for r in range(1, STRIDE + 1):
            allowed = [
                upper
                for upper in (level, level + 1)
                if STRIDE * (upper - 1) + r <= MAX_TRIE_LEN[family]
                and (family == 1 or upper <= 6)
            ]
            if allowed:
                assert coverage[("match", family, r)] > 0, f"no match of length {r}, family {family}"
    assert coverage[("child", 1)] > 0 and coverage[("child", 0)] > 0
    assert coverage[("beyond", 1)] > 0, "no child past the next bank"
    if level + 1 >= 6:
        assert coverage[("masked", 0)] > 0, "IPv4 length masking never exercised"
    if level + 1 == 11:
        assert coverage[("masked", 1)] > 0, "IPv6 length masking never exercised"


# ---------------------------------------------------------------------------
# PYTEST ENTRY
# ---------------------------------------------------------------------------
@pytest.mark.parametrize("level", [1, 3, 5, 10])
def test_trie_level(level):
    from trie_runner import run

    run(
        toplevel="uaru_trie_level_tb",
        test_module="test_trie_level",
        build_name=f"level_{level}",
        extra_sources=["uaru_trie_level_tb.sv"],
        parameters={"Level": level},
        env={"TRIE_LEVEL": str(level)},
    )
