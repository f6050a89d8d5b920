"""ACL replacement under traffic (use case 3) and ACL tables per family (DR-15)."""

import cocotb

from acl_tree import AclSpace, AclTreeBuilder, random_rules, rebuilt_rules
from builder import KeyMaker, MixedKeyMaker, TableLoader, load_acl, random_plan
from cocotb_top_usecases import VRFS, new_env, start
from env import ready_random
from review_support import Traffic
from uaru_model import acl_node, acl_root, acl_rule, acl_switch, profile_word
from uaru_model.acl import AclAction, AclRoot, acl_internal, acl_leaf, acl_search
from uaru_model.consts import (
    FAMILY_IPV4,
    FAMILY_IPV6,
    RES_DENY,
    RES_FORWARD,
    RES_LOOKUP_ERROR,
    SIZES,
    ST_OK,
)

TABLE = 7
PORT_CLASS = 0x33


def outcome(rules, key, port_class):
    """(rule id, action) of the winning rule, or None."""
    rule = acl_search(rules, key, port_class)
    return None if rule is None else (rule.rule_id, rule.action)


def garbage_commands(rng, tree, table, version, space):
    """Other well-formed words over every node and rule row of a tree that is no longer
    live, and a valid root of the other family at its root address. No key may read any
    of them any more."""
    commands = []
    for level, addr in sorted(tree.nodes):
        if rng.random() < 0.5:
            width = rng.randint(1, 8)
            base = rng.randrange(space.node_depth - (1 << width))
            word = acl_internal(base, [(rng.randrange(2), rng.randrange(32 - width + 1), width)])
        else:
            word = acl_leaf(rng.randrange(space.rows), rng.getrandbits(8))
        commands.append(acl_node(level, addr, word))
    filler = random_rules(rng, tree.family, 16, 9000)
    for row in tree.rows:
        for lane in range(8):
            if tree.family == FAMILY_IPV4:
                word = filler[2 * lane].encode() | (filler[2 * lane + 1].encode() << 256)
            else:
                word = filler[lane].encode()
            commands.append(acl_rule(lane, row, tree.family, word))
    other = FAMILY_IPV6 if tree.family == FAMILY_IPV4 else FAMILY_IPV4
    root = AclRoot(valid=1, family=other, default_action=AclAction(deny=1), node=tree.root_node).encode()
    commands.append(acl_root(table, version, root))
    return commands


# USE CASE 3
@cocotb.test()
async def uc3_acl_replace(dut):
    """Swap a 300-rule table for a rebuilt one under traffic, scribble over the old tree,
    then build a third version in the freed space and swap again."""
    env = new_env(dut, seed=1303)
    await start(env)
    rng = env.rng
    plan = random_plan(rng, 120, VRFS, next_hops=64, groups=10)
    loader = TableLoader(env)
    await loader.load(plan)
    next_hops, groups = range(1, 65), range(2, 10)

    space = AclSpace(env.size)
    builder = AclTreeBuilder(space, rng)
    counters = SIZES[env.size]["rule_counters"]
    old_rules = random_rules(rng, FAMILY_IPV4, 300, 1, next_hops, groups, counters)
    old = builder.build(TABLE, 0, FAMILY_IPV4, old_rules, AclAction(qos=1))
    await load_acl(loader, old)
    await env.set_profile(0, profile_word(acl4_enable=1, acl4_table=TABLE, port_class=PORT_CLASS))
    await env.set_profile(1, profile_word(vrf=17, vrf_override=1, acl4_enable=1, acl4_table=TABLE, port_class=PORT_CLASS))

    new_rules = rebuilt_rules(rng, old_rules, next_hops=next_hops, groups=groups, counters=counters)
    new = builder.build(TABLE, 1, FAMILY_IPV4, new_rules, AclAction(qos=2, count=1))
    kept = {rule.rule_id: rule for rule in new_rules}
    changed = [rule for rule in old_rules if rule.rule_id in kept and kept[rule.rule_id].action != rule.action]
    env.log.info("uc3: %d old rules, %d new, %d kept with a changed action", len(old_rules), len(new_rules), len(changed))

    routes = KeyMaker(rng, plan.routes, VRFS, classes=[0, 1], ipv6=False)
    maker = MixedKeyMaker(rng, routes, {FAMILY_IPV4: (old_rules + new_rules, [0, 1])}, acl_share=0.5, vrfs=VRFS)
    maker.aim_at_rules(changed, 0.4, [0, 1])
    env.set_completion_backpressure(ready_random(rng, 0.6))
    traffic = Traffic(env, maker, depth=64).start()
    await env.clocks(2_000)

    # Rebuilt tree beside the live one, then the switch
    await loader.run(new.commands())
    assert env.model.acl_active_version(TABLE) == 0
    (switch,) = await env.run_commands([acl_switch(TABLE, tag=0x5301)])
    assert switch.completion.status == ST_OK
    first_switch = switch.completion.commit_point
    await env.clocks(1_000)

    # The old tree's words are free once the switch has completed.
    space.release(old)
    await loader.run(garbage_commands(rng, old, TABLE, 0, space))
    await env.clocks(1_000)

    # A third version in the freed space, and a switch back to it
    third_rules = rebuilt_rules(rng, new_rules, next_hops=next_hops, groups=groups, counters=counters)
    third = builder.build(TABLE, 0, FAMILY_IPV4, third_rules, AclAction(deny=1))
    reused = set(third.nodes) & set(old.nodes)
    kept = {rule.rule_id: rule for rule in third_rules}
    changed_again = [rule for rule in new_rules if rule.rule_id in kept and kept[rule.rule_id].action != rule.action]
    maker.acl_sets[FAMILY_IPV4] = (new_rules + third_rules, [0, 1])
    maker.aim_at_rules(changed_again, 0.4, [0, 1])
    await loader.run(third.commands())
    (switch,) = await env.run_commands([acl_switch(TABLE, tag=0x5302)])
    second_switch = switch.completion.commit_point
    await env.clocks(3_000)
    await traffic.stop()
    await env.check_counters()
    env.finish()

    # Keys whose old and new outcomes differ, on both sides of each switch
    sides = {"before first": 0, "after first": 0, "before second": 0, "after second": 0}
    for record in env.sb.records:
        key = record.key
        if not record.checked or key.family != FAMILY_IPV4:
            continue
        if outcome(old_rules, key, PORT_CLASS) != outcome(new_rules, key, PORT_CLASS):
            if record.number < first_switch:
                sides["before first"] += 1
            elif record.number < second_switch:
                sides["after first"] += 1
        if outcome(new_rules, key, PORT_CLASS) != outcome(third_rules, key, PORT_CLASS):
            if first_switch <= record.number < second_switch:
                sides["before second"] += 1
            elif record.number >= second_switch:
                sides["after second"] += 1
    env.log.info(
        "uc3: switches at keys %d and %d, %d node words of the old tree reused, keys that tell the versions apart %s; %s",
        first_switch,
        second_switch,
        len(reused),
        sides,
        env.sb.summary(),
    )
    assert len(changed) > 50
    assert reused, "the third tree reused none of the old tree's node words"
    assert all(count > 100 for count in sides.values()), f"too few keys tell the versions apart: {sides}"


# DR-15
@cocotb.test()
async def dr15_acl_families(dut):
    """A dual-stack class with an IPv4 and an IPv6 table, and profiles naming a table of
    the wrong family."""
    env = new_env(dut, seed=1515)
    await start(env)
    rng = env.rng
    plan = random_plan(rng, 80, VRFS, next_hops=32, groups=6)
    loader = TableLoader(env)
    await loader.load(plan)
    space = AclSpace(env.size)
    builder = AclTreeBuilder(space, rng)
    rules4 = random_rules(rng, FAMILY_IPV4, 60, 1, range(1, 33), range(2, 6))
    rules6 = random_rules(rng, FAMILY_IPV6, 40, 101, range(1, 33), range(2, 6))
    await load_acl(loader, builder.build(4, 0, FAMILY_IPV4, rules4, AclAction(qos=4)))
    await load_acl(loader, builder.build(5, 0, FAMILY_IPV6, rules6, AclAction(qos=6)))
    invalid = AclRoot(valid=0, family=FAMILY_IPV6, default_action=AclAction(deny=1)).encode()
    await loader.run([acl_root(6, 0, invalid)])

    both = profile_word(acl4_enable=1, acl4_table=4, acl6_enable=1, acl6_table=5, port_class=1)
    crossed = profile_word(acl4_enable=1, acl4_table=5, acl6_enable=1, acl6_table=4)
    await env.set_profile(0, both)
    await env.set_profile(1, crossed)
    await env.set_profile(2, profile_word(acl4_enable=1, acl4_table=6, acl6_enable=1, acl6_table=6))
    await env.set_profile(3, profile_word(acl4_enable=0, acl6_enable=1, acl6_table=5))

    routes = KeyMaker(rng, plan.routes, VRFS, classes=[0, 1, 2, 3])
    maker = MixedKeyMaker(
        rng, routes, {FAMILY_IPV4: (rules4, [0, 1, 2, 3]), FAMILY_IPV6: (rules6, [0, 1, 2, 3])}, acl_share=0.6, vrfs=VRFS
    )
    traffic = Traffic(env, maker, depth=64).start()
    await env.clocks(5_000)
    await traffic.stop()
    await env.check_counters()
    env.finish()

    counts = {}
    for record in env.sb.records:
        if record.checked:
            key = (record.key.ingress_class, record.key.family, record.result.status, record.result.acl_hit)
            counts[key] = counts.get(key, 0) + 1
    env.log.info("dr15: (class, family, status, acl_hit) counts %s; %s", sorted(counts.items()), env.sb.summary())
    for family in (FAMILY_IPV4, FAMILY_IPV6):
        assert counts.get((0, family, RES_FORWARD, 1), 0) + counts.get((0, family, RES_DENY, 1), 0) > 20
        assert counts.get((1, family, RES_LOOKUP_ERROR, 0), 0) > 20
    errors = sum(value for (klass, _, status, _), value in counts.items() if klass != 1 and status == RES_LOOKUP_ERROR)
    assert errors == 0, f"{errors} lookup errors outside the class with crossed tables"
    assert not any(hit for (klass, _, _, hit) in counts if klass == 2)
    assert counts.get((3, FAMILY_IPV6, RES_DENY, 1), 0) + counts.get((3, FAMILY_IPV6, RES_FORWARD, 1), 0) > 10
