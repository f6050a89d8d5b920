import random
import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "top"))

from acl_tree import (  # noqa: E402
    AclSpace,
    AclTreeBuilder,
    key_for_rule,
    random_rules,
    rebuilt_rules,
)
from uaru_model import Key  # noqa: E402
from uaru_model.acl import AclRule, acl_search  # noqa: E402
from uaru_model.consts import ACL_CUT_BITS, FAMILY_IPV4, FAMILY_IPV6, OP_ACL_NODE, OP_ACL_ROOT, OP_ACL_RULE  # noqa: E402


def random_key(rng, family):
    width = 32 if family == FAMILY_IPV4 else 128
    return Key(
        family=family,
        src_addr=rng.getrandbits(width),
        dst_addr=rng.getrandbits(width),
        proto=rng.choice([6, 17, 1, rng.getrandbits(8)]),
        src_port=rng.getrandbits(16),
        dst_port=rng.choice([80, 443, rng.getrandbits(16)]),
        dscp=rng.getrandbits(6),
        tcp_flags=rng.getrandbits(8),
    )


def mismatches(tree, rules, rng, count):
    bad = []
    for number in range(count):
        if number % 4:
            key = key_for_rule(rng, rng.choice(rules))
        else:
            key = random_key(rng, rules[0].family)
        port_class = rng.getrandbits(8)
        if tree.classify(key, port_class) != acl_search(rules, key, port_class):
            bad.append(key)
    return bad


def check_limits(tree, space):
    for (level, addr), word in tree.nodes.items():
        assert 2 <= level <= 9 and addr < space.node_depth
        kind = word & 3
        assert kind in (0, 1, 2)
        if kind == 1:
            assert level <= 8
            widths = [((word >> (2 + 14 * n)) & 0xF) for n in range(3)]
            assert sum(widths) <= ACL_CUT_BITS
        if kind == 2:
            mask = (word >> 13) & 0xFFFF
            assert 0 < bin(mask).count("1") <= 8
            if tree.family == FAMILY_IPV6:
                assert mask < 0x100
            assert ((word >> 2) & 0x7FF) < space.rows
    assert tree.depth <= 9


@pytest.mark.parametrize("size", ["small", "full"])
@pytest.mark.parametrize("family", [FAMILY_IPV4, FAMILY_IPV6])
def test_tree_matches_linear_search(size, family):
    rng = random.Random(40 + family)
    count = 300 if family == FAMILY_IPV4 or size == "full" else 100
    rules = random_rules(rng, family, count, next_hops=range(1, 9), groups=range(4))
    space = AclSpace(size)
    tree = AclTreeBuilder(space, rng).build(3, 0, family, rules)
    check_limits(tree, space)
    assert tree.copies >= len(rules)
    assert not mismatches(tree, rules, rng, 4000)


def test_check_catches_a_lost_rule_copy():
    rng = random.Random(7)
    rules = random_rules(rng, FAMILY_IPV4, 300)
    tree = AclTreeBuilder(AclSpace("small"), rng).build(0, 0, FAMILY_IPV4, rules)
    # Drop the best-ranked rule from every slot it was copied to.
    victim = min((rule for rule in rules if not rule.port_class_mask), key=lambda rule: (rule.rank, rule.rule_id))
    for where, rule in list(tree.slots.items()):
        if rule is victim:
            tree.slots[where] = AclRule(family=FAMILY_IPV4, rule_id=0, rank=0, valid=0)
    aimed = [key_for_rule(rng, victim) for _ in range(200)]
    assert all(acl_search(rules, key, 0) is victim for key in aimed)
    assert all(tree.classify(key, 0) is not victim for key in aimed)


def test_rebuild_beside_live_tree_and_reuse():
    rng = random.Random(9)
    space = AclSpace("small")
    builder = AclTreeBuilder(space, rng)
    old_rules = random_rules(rng, FAMILY_IPV4, 300)
    old = builder.build(1, 0, FAMILY_IPV4, old_rules)
    new_rules = rebuilt_rules(rng, old_rules)
    new = builder.build(1, 1, FAMILY_IPV4, new_rules)
    assert not set(old.nodes) & set(new.nodes)
    assert not set(old.rows) & set(new.rows)
    kept = {rule.rule_id: rule for rule in new_rules}
    changed = [rule for rule in old_rules if rule.rule_id in kept and kept[rule.rule_id].action != rule.action]
    assert len(changed) > 50
    assert not mismatches(new, new_rules, rng, 2000)
    space.release(old)
    again = builder.build(1, 0, FAMILY_IPV4, rebuilt_rules(rng, new_rules))
    assert set(again.nodes) & set(old.nodes)


def test_commands_of_a_tree():
    rng = random.Random(11)
    rules = random_rules(rng, FAMILY_IPV6, 40)
    tree = AclTreeBuilder(AclSpace("small"), rng).build(2, 1, FAMILY_IPV6, rules)
    commands = tree.commands()
    assert commands[-1].opcode == OP_ACL_ROOT and commands[-1].rules == tree.rules
    assert {command.opcode for command in commands[:-1]} <= {OP_ACL_NODE, OP_ACL_RULE}
    lanes = [command for command in commands if command.opcode == OP_ACL_RULE]
    assert len(lanes) == len(tree.slots)
    for command in lanes:
        assert (command.payload >> 24) & 1 == FAMILY_IPV6
