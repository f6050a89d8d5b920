import cocotb

from builder import Route
from cocotb_top_spec_tables import finish, key_in, lane_commands, send_and_check, setup
from uaru_model import profile_word
from uaru_model.acl import F_DST_ADDR, AclAction, AclRoot, AclRule, acl_internal, acl_leaf
from uaru_model.codec import acl_node, acl_root
from uaru_model.consts import ACL_SLOTS_PER_ROW, FAMILY_IPV4, KIND_NEXT_HOP, RES_DENY, RES_FORWARD, SIZES

# DR-05: EVERY RULE SLOT OF THE SMALL BUILD
# The root cuts the top destination byte into 256 leaves, two leaves per row. Each leaf holds
# seven rules of its own /8 and a copy of one catch-all rule, so the 128 rows of the small build
# hold 1,792 rules and 256 catch-all copies, every slot in use.
ACL_TABLE = 3
REGIONS = 256
RULES_PER_LEAF = 7
LEAF_SLOTS = ACL_SLOTS_PER_ROW // 2
SUB_BLOCK_BITS = 3
CATCH_ALL_ID = 2_000
CATCH_ALL_RANK = 0xFFFF


def region_rules(region):
    """The seven rules of one /8, rule k matching the k-th /11 below it."""
    rules = []
    for block in range(RULES_PER_LEAF):
        rules.append(
            AclRule(
                family=FAMILY_IPV4,
                rule_id=1 + RULES_PER_LEAF * region + block,
                rank=(region * 37 + block * 11) % 1_000,
                action=AclAction(deny=int((region + block) % 5 == 0), qos=(region + block) % 16),
                dst_prefix=(region << 24) | (block << (24 - SUB_BLOCK_BITS)),
                dst_len=8 + SUB_BLOCK_BITS,
                slot=(region % 2) * LEAF_SLOTS + block,
            )
        )
    return rules


@cocotb.test()
async def dr05_rule_slots_full(dut):
    """Every slot of every rule row in use at once, leaves sharing rows through their slot
    masks and a catch-all rule copied into every leaf. A key aimed at each slot must hit the
    rule that the slot holds."""
    env, loader = await setup(dut, seed=5005)
    rng = env.rng
    rows = SIZES[env.size]["acl_rows"]
    assert rows * 2 == REGIONS, f"{rows} rule rows, the case needs {REGIONS // 2}"
    assert SIZES[env.size]["acl_nodes"] >= REGIONS
    await loader.routes([Route(0, FAMILY_IPV4, 0, 0, KIND_NEXT_HOP, 1)])

    # Rows, leaves and root
    catch_all = AclRule(family=FAMILY_IPV4, rule_id=CATCH_ALL_ID, rank=CATCH_ALL_RANK, action=AclAction(qos=15))
    rules = []
    placed_rows = {}
    leaves = []
    for region in range(REGIONS):
        own = region_rules(region)
        rules += own
        first = (region % 2) * LEAF_SLOTS
        placed = placed_rows.setdefault(region // 2, {})
        placed.update({rule.slot: rule for rule in own})
        placed[first + RULES_PER_LEAF] = catch_all
        leaves.append(acl_leaf(region // 2, ((1 << LEAF_SLOTS) - 1) << first))
    assert all(len(placed) == ACL_SLOTS_PER_ROW for placed in placed_rows.values())
    commands = []
    for row, placed in sorted(placed_rows.items()):
        commands += lane_commands(FAMILY_IPV4, row, placed)
    commands += [acl_node(2, region, word) for region, word in enumerate(leaves)]
    top_byte = acl_internal(0, [(F_DST_ADDR, 24, 8)])
    root = AclRoot(valid=1, family=FAMILY_IPV4, default_action=AclAction(qos=9), node=top_byte)
    commands.append(acl_root(ACL_TABLE, 0, root.encode(), rules=tuple(rules + [catch_all])))
    await loader.run(commands)
    await env.set_profile(0, profile_word(acl4_enable=1, acl4_table=ACL_TABLE))

    # One key per slot
    keys = []
    aimed = {}
    for region in range(REGIONS):
        for block in range(LEAF_SLOTS):
            prefix = (region << 24) | (block << (24 - SUB_BLOCK_BITS))
            keys.append(key_in(rng, FAMILY_IPV4, 0, prefix, 8 + SUB_BLOCK_BITS))
            aimed[id(keys[-1])] = (region, block)
    rng.shuffle(keys)
    records = await send_and_check(env, keys)

    # Rule of each slot
    wrong = []
    for record in records:
        region, block = aimed[id(record.key)]
        rule = catch_all if block == RULES_PER_LEAF else region_rules(region)[block]
        want = (RES_DENY if rule.action.deny else RES_FORWARD, 1, rule.rule_id, rule.action.qos)
        seen = (record.result.status, record.result.acl_hit, record.result.rule_id, record.result.qos)
        if seen != want:
            wrong.append((region, block, want, seen))
    env.log.info("DR-05: %d rules and %d catch-all copies in %d rows, %d keys, %d hit another rule",
                 len(rules), REGIONS, rows, len(records), len(wrong))
    assert not wrong, f"{len(wrong)} slots answered with another rule, first (region, block, want, seen): {wrong[:4]}"
    await finish(env)
