import bisect
from dataclasses import replace

import cocotb

from acl_tree import AclSpace, AclTreeBuilder, key_for_rule, random_rules
from cocotb_top_spec_commands import RESERVED, with_reserved
from cocotb_top_spec_keys import CSR_ACL_VERSION_LO, DEFAULT_QOS, default_routes, placed_lanes, root_command
from cocotb_top_spec_results import finish, send_and_check, setup
from review_support import MemWord, Traffic, double_error
from uaru_model import mem_read, mem_write, profile_word, secded
from uaru_model.acl import (
    F_DST_ADDR,
    F_DST_PORT,
    F_PORT_CLASS,
    F_SRC_PORT,
    FIELD_NAMES,
    AclAction,
    AclRoot,
    AclRule,
    acl_internal,
    acl_leaf,
    field_bits,
    key_field,
)
from uaru_model.codec import acl_node, acl_root, acl_rule, acl_switch
from uaru_model.consts import (
    ADDR_BITS,
    FAMILY_IPV4,
    FAMILY_IPV6,
    MEM_ACL_L2,
    MEM_ACL_LANE0,
    MEM_ACL_ROOT,
    RES_LOOKUP_ERROR,
    SIZES,
    ST_BAD_COMMAND,
    ST_OK,
    mem_data_bits,
)

SMALL = SIZES["small"]
NODES = SMALL["acl_nodes"]
ROWS = SMALL["acl_rows"]
FAMILIES = (FAMILY_IPV4, FAMILY_IPV6)

# RESERVED FIELDS OF THE STORED WORDS
ALL64 = (1 << 64) - 1
INTERNAL_RESERVED = ALL64 ^ ((1 << 56) - 1)  # acl_internal_t 63:56
LEAF_RESERVED = ALL64 ^ ((1 << 29) - 1)  # acl_leaf_t 63:29
EMPTY_SPARE = ALL64 ^ 3  # everything above the kind of an empty node
UNUSED_CUT = 0x3FF0  # field and offset of a cut of width 0
RULE6_RESERVED = ((1 << 512) - 1) ^ ((1 << 452) - 1)  # acl_rule6_t 511:452
V6_UPPER_SLOTS = 0xFF << 21  # leaf slot mask bits 15:8, which IPv6 keys ignore


def node_spare(word):
    """The bits of a node word that no key may look at, by its kind. Those of an internal node
    include the field and offset of each cut of width 0."""
    kind = word & 3
    if kind == 1:
        unused = [number for number in range(3) if not (word >> (2 + 14 * number)) & 0xF]
        return INTERNAL_RESERVED | sum(UNUSED_CUT << (2 + 14 * number) for number in unused)
    if kind == 2:
        return LEAF_RESERVED
    if kind == 0:
        return EMPTY_SPARE
    return 0


def lane_spare(family):
    return RULE6_RESERVED if family == FAMILY_IPV6 else 0


def upper_slots(word, family, pattern):
    """IPv6 leaf mask bits 15:8 from pattern, as many as keep the mask at 8 bits set."""
    if family != FAMILY_IPV6 or word & 3 != 2:
        return 0
    room = 8 - bin((word >> 13) & 0xFFFF).count("1")
    chosen = 0
    for bit in range(8, 16):
        if room and (pattern >> (13 + bit)) & 1:
            chosen |= 1 << (13 + bit)
            room -= 1
    return chosen


def dirty_node(word, family, pattern, upper=True):
    """word with the bits of pattern that fall in its reserved fields."""
    value = word | (pattern & node_spare(word))
    if upper:
        value |= upper_slots(word, family, pattern)
    return value


def dirty_root(tree, pattern, upper=False):
    node = dirty_node(tree.root_node, tree.family, pattern, upper)
    return AclRoot(valid=1, family=tree.family, default_action=tree.default_action, node=node).encode()


# TREES
class ReservedTrees:
    """One rule set per family built twice by the tree builder: a clean tree, and the same tree
    in other words with every reserved bit set."""

    def __init__(self, rng, tables, counts, next_hops):
        self.space = AclSpace("small")
        builder = AclTreeBuilder(self.space, rng)
        self.rules = {}
        self.clean = {}
        self.dirty = {}
        first_id = 1
        for family in FAMILIES:
            rules = random_rules(rng, family, counts[family], first_id, next_hops, (), SMALL["rule_counters"])
            first_id += counts[family]
            default = AclAction(qos=5 + family, count=family)
            self.rules[family] = rules
            self.clean[family] = builder.build(tables[family][0], 0, family, rules, default)
            self.dirty[family] = builder.build(tables[family][1], 0, family, rules, default)

    def dirty_words(self, family):
        """{(memory, address): word} of the dirty tree below its root, every reserved bit set."""
        tree = self.dirty[family]
        words = {(MEM_ACL_LANE0 + lane, row): word | lane_spare(family) for (row, lane), word in tree.lane_words().items()}
        for (level, addr), word in tree.nodes.items():
            words[(MEM_ACL_L2 + level - 2, addr)] = dirty_node(word, family, -1)
        return words


def raw_write(mem, addr, word):
    """MEM_WRITE of a word with every reserved payload bit set and ones in the data bits above
    the memory's width."""
    command = with_reserved(mem_write(mem, addr, word), RESERVED["write"])
    width = mem_data_bits(mem)
    command.payload |= ((1 << (512 - width)) - 1) << (96 + width)
    return command


def write_commands(tree, words, raw_share, rng):
    """Commands that store words, each by its ACL command with every reserved payload bit set
    or, in about raw_share of them, by MEM_WRITE."""
    commands = []
    for (mem, addr), word in sorted(words.items()):
        if rng.random() < raw_share:
            commands.append(raw_write(mem, addr, word))
        elif mem >= MEM_ACL_LANE0:
            commands.append(with_reserved(acl_rule(mem - MEM_ACL_LANE0, addr, tree.family, word), RESERVED["rule"]))
        else:
            commands.append(with_reserved(acl_node(mem - MEM_ACL_L2 + 2, addr, word), RESERVED["node"]))
    return commands


def root_write(tree, word):
    """ACL_ROOT of a root word with every reserved payload bit set, carrying the tree's rules."""
    return with_reserved(acl_root(tree.table, tree.version, word, rules=tree.rules), RESERVED["root"])


# CORNER KEYS
def rule_edges(rng, rule):
    """Keys on both sides of every edge of a rule: the first and last address of each prefix
    and the ones just outside, each port bound and its outer neighbour, and each masked field
    with its lowest cared-for bit flipped."""
    width = ADDR_BITS[rule.family]
    keys = []

    def variant(name, value):
        key = key_for_rule(rng, rule)
        setattr(key, name, value)
        keys.append(key)

    for name, prefix, length in (("src_addr", rule.src_prefix, rule.src_len), ("dst_addr", rule.dst_prefix, rule.dst_len)):
        if not length:
            continue
        span = width - min(length, width)
        low = (prefix >> span) << span
        high = low | ((1 << span) - 1)
        for value in (low, high, low - 1, high + 1):
            if 0 <= value < 1 << width:
                variant(name, value)
    for name, low, high in (("src_port", rule.src_port_lo, rule.src_port_hi), ("dst_port", rule.dst_port_lo, rule.dst_port_hi)):
        for value in (low, high, low - 1, high + 1):
            if 0 <= value <= 0xFFFF:
                variant(name, value)
    for name in ("proto", "dscp", "tcp_flags"):
        mask = getattr(rule, name + "_mask")
        if mask:
            key = key_for_rule(rng, rule)
            setattr(key, name, getattr(key, name) ^ (mask & -mask))
            keys.append(key)
    return keys


def walk(tree, key, port_class):
    """The cuts and the (level, address) of every node below the root on the walk of key, by
    the builder's words. It only places keys, and no expected value comes from it."""
    node = tree.root_node
    level = 1
    cuts, path = [], []
    while node & 3 == 1:
        index = 0
        for number in range(3):
            cut = (node >> (2 + 14 * number)) & 0x3FFF
            width, offset, field_id = cut & 0xF, (cut >> 4) & 0x7F, cut >> 11
            if width:
                cuts.append((field_id, offset))
                index = (index << width) | ((key_field(key, field_id, port_class) >> offset) & ((1 << width) - 1))
        level += 1
        path.append((level, ((node >> 44) & 0xFFF) + index))
        node = tree.nodes[path[-1]]
    return cuts, path, node


def cut_edges(tree, key, port_class):
    """Keys on both sides of every cut boundary on the walk of key: the field of each cut at
    the lowest and highest value of the key's child and at the values just across."""
    keys = []
    for field_id, offset in walk(tree, key, port_class)[0]:
        if field_id == F_PORT_CLASS:
            continue
        value = key_field(key, field_id, port_class)
        low = (value >> offset) << offset
        high = low | ((1 << offset) - 1)
        for edge in (low, high, low - 1, high + 1):
            if 0 <= edge < 1 << field_bits(tree.family, field_id):
                keys.append(replace(key, **{FIELD_NAMES[field_id]: edge}))
    return keys


def corner_keys(rng, tree, port_class):
    """Edge keys of every rule of a tree, and the cut edges on the walk of a key of each rule."""
    keys = []
    for rule in tree.rules:
        keys += rule_edges(rng, rule)
        keys += cut_edges(tree, key_for_rule(rng, rule), port_class)
    for number, key in enumerate(keys):
        key.tag = number & 0xFFFF
        key.vrf = 0
    return keys


def through(keys, ingress_class):
    return [replace(key, ingress_class=ingress_class) for key in keys]


async def check_stored(env, words):
    """MEM_READ, with every reserved payload bit set, of every (memory, address): word. Each
    must return the word as sent, reserved bits included, under check bits computed over the
    whole word. The model checks the same reads against the words it holds."""
    wrong = []
    for (mem, addr), word in sorted(words.items()):
        completion = await env.command(with_reserved(mem_read(mem, addr, tag=0x6000), RESERVED["read"]))
        assert completion.status == ST_OK, f"MEM_READ of memory {mem} word {addr}: {completion.status_name}"
        stored = MemWord(mem, addr, completion)
        held = env.model.head.word(mem, addr)
        want = (word, secded.encode(word, mem_data_bits(mem)), 0)
        if held[0] != word or (stored.data, stored.check, stored.syndrome) != want:
            wrong.append(f"memory {mem} word {addr}: data {stored.data:#x} check {stored.check:#x} syndrome {stored.syndrome:#x}, sent {word:#x}")
    assert not wrong, f"{len(wrong)} of {len(words)} words not stored as sent, first {wrong[:3]}"


# TREES WITH EVERY RESERVED BIT SET
TREE_TABLES = {FAMILY_IPV4: (10, 11), FAMILY_IPV6: (12, 13)}
TREE_RULES = {FAMILY_IPV4: 160, FAMILY_IPV6: 64}
CLASS_CLEAN, CLASS_DIRTY = 1, 2
SWITCHED_DEFAULT = AclAction(deny=1, qos=13)
TREE_PORT_CLASS = 0x5A
RAW_SHARE = 0.3


def tree_profile(trees, side):
    tables = {family: getattr(trees, side)[family].table for family in FAMILIES}
    return profile_word(
        port_class=TREE_PORT_CLASS, acl4_enable=1, acl4_table=tables[FAMILY_IPV4], acl6_enable=1, acl6_table=tables[FAMILY_IPV6]
    )


@cocotb.test()
async def reserved_trees(dut):
    """An IPv4 and an IPv6 rule set, each built twice by the tree builder: once as built, and
    once with every reserved bit of every root, node and IPv6 rule word set, including the
    bits above the kind of empty nodes, the field and offset of cuts of width 0, and the IPv6
    leaf mask bits 15:8 up to eight slots. The dirty words go by ACL_RULE, ACL_NODE and ACL_ROOT with every reserved payload bit set, and
    about a third of the node and rule words by MEM_WRITE with ones above the memory's width.
    Keys on both sides of every rule edge and of the cut boundaries on their walks, of both
    families, go through both trees and must each give the model's result. MEM_READ must return
    every dirty word as sent. Then dirty roots with another default action go into version 1 of
    the clean tables, ACL_SWITCH with every reserved payload bit set moves to them, and
    ACL_VERSION_LO and the same keys must follow the model."""
    env, loader, entries = await setup(dut, seed=6201)
    rng = env.rng
    await default_routes(loader)
    trees = ReservedTrees(rng, TREE_TABLES, TREE_RULES, range(1, 17))

    stored = {}
    for family in FAMILIES:
        await loader.run(trees.clean[family].commands())
        dirty = trees.dirty[family]
        words = trees.dirty_words(family)
        root = dirty_root(dirty, -1)
        await loader.run(write_commands(dirty, words, RAW_SHARE, rng) + [root_write(dirty, root)])
        stored.update(words)
        stored[(MEM_ACL_ROOT, 2 * dirty.table + dirty.version)] = root
    await env.set_profile(CLASS_CLEAN, tree_profile(trees, "clean"))
    await env.set_profile(CLASS_DIRTY, tree_profile(trees, "dirty"))
    await check_stored(env, stored)

    keys = []
    for family in FAMILIES:
        keys += corner_keys(rng, trees.clean[family], TREE_PORT_CLASS)
    env.log.info("reserved trees: %d corner keys per tree pair, %d dirty words", len(keys), len(stored))
    clean = await send_and_check(env, through(keys, CLASS_CLEAN))
    dirty = await send_and_check(env, through(keys, CLASS_DIRTY))

    # Most rules must win a key, and keys must reach every node word
    won = {record.result.rule_id for record in dirty if record.result.acl_hit}
    for family in FAMILIES:
        missed = [rule.rule_id for rule in trees.rules[family] if rule.rule_id not in won]
        assert len(missed) <= len(trees.rules[family]) // 4, f"family {family}: rules no key won {missed}"
        tree = trees.clean[family]
        reached = {where for key in keys if key.family == family for where in walk(tree, key, TREE_PORT_CLASS)[1]}
        unreached = sorted(set(tree.nodes) - reached)
        assert not unreached, f"family {family}: node words no key reached {unreached}"
    differ = [(a.number, b.number) for a, b in zip(clean, dirty) if a.result.differences(b.result, ignore=("tag",))]
    assert not differ, f"{len(differ)} keys differ between the clean and the dirty tree, first {differ[:3]}"

    # Dirty roots with another default action into version 1 of the clean tables, then the switch
    commands = []
    for family in FAMILIES:
        dirty = trees.dirty[family]
        node = dirty_node(dirty.root_node, family, -1, upper=False)
        root = AclRoot(valid=1, family=family, default_action=SWITCHED_DEFAULT, node=node).encode()
        commands.append(with_reserved(acl_root(trees.clean[family].table, 1, root, rules=dirty.rules), RESERVED["root"]))
    commands += [with_reserved(acl_switch(trees.clean[family].table), RESERVED["switch"]) for family in FAMILIES]
    await loader.run(commands)
    active = sum(env.model.acl_active_version(table) << table for table in range(32))
    version = await env.csr_read(CSR_ACL_VERSION_LO)
    assert version == active, f"ACL_VERSION_LO {version:#010x} after the switches, expected {active:#010x}"
    switched = await send_and_check(env, through(keys, CLASS_CLEAN))
    moved = sum(1 for a, b in zip(clean, switched) if a.result.qos != b.result.qos)
    assert moved, "no key told the switched version from the first one"
    await finish(env)


# ONE RESERVED BIT AT A TIME UNDER FULL KEY RATE
WALK_TABLES = {FAMILY_IPV4: 20, FAMILY_IPV6: 21}
WALK_RULES = {FAMILY_IPV4: 48, FAMILY_IPV6: 32}
CLASS_WALK = 3
WALK_PORT_CLASS = 0x21
RANDOM_ROUNDS = 3
TARGET_SHARE = 0.6


def target_rule(rng, tree):
    """The rule that wins most of its own keys, and the words its keys read: the root's node,
    each node on the walk and the lane of its slot."""
    best = None
    for rule in tree.rules:
        keys = [key_for_rule(rng, rule) for _ in range(16)]
        wins = sum(tree.classify(key, WALK_PORT_CLASS) is rule for key in keys)
        if best is None or wins > best[0]:
            best = (wins, rule, keys[0])
    _, rule, key = best
    _, path, node = walk(tree, key, WALK_PORT_CLASS)
    path = [(MEM_ACL_L2 + level - 2, addr) for level, addr in path]
    row = (node >> 2) & 0x7FF
    slot = next(slot for (where, slot), placed in tree.slots.items() if where == row and placed is rule)
    lane = slot if tree.family == FAMILY_IPV6 else slot // 2
    return rule, path, (MEM_ACL_LANE0 + lane, row)


def single_bits(mask):
    return [1 << bit for bit in range(mask.bit_length()) if (mask >> bit) & 1]


@cocotb.test()
async def reserved_bit_walk(dut):
    """Under keys offered every clock, the words that one rule's keys read in an IPv4 and an
    IPv6 tree are rewritten with one reserved bit set at a time: each bit of the root's node,
    of every node on the walk, of the IPv6 leaf mask bits 15:8, and of the IPv6 rule word
    (511:452). Then every word of both trees takes a random pattern in its reserved bits, three
    times over. Every key must give the model's result at every commit point, and keys hitting
    the rule must fall between most pairs of commit points."""
    env, loader, entries = await setup(dut, seed=6202)
    rng = env.rng
    await default_routes(loader)
    space = AclSpace("small")
    builder = AclTreeBuilder(space, rng)
    trees, targets = {}, {}
    first_id = 1
    for family in FAMILIES:
        rules = random_rules(rng, family, WALK_RULES[family], first_id, range(1, 17), (), SMALL["rule_counters"])
        first_id += WALK_RULES[family]
        trees[family] = builder.build(WALK_TABLES[family], 0, family, rules, AclAction(qos=9))
        await loader.run(trees[family].commands())
        targets[family] = target_rule(rng, trees[family])
    await env.set_profile(CLASS_WALK, profile_word(port_class=WALK_PORT_CLASS, acl4_enable=1, acl4_table=WALK_TABLES[FAMILY_IPV4], acl6_enable=1, acl6_table=WALK_TABLES[FAMILY_IPV6]))

    # Commands, one reserved bit per word written
    def clean_words(family):
        tree = trees[family]
        words = {(MEM_ACL_LANE0 + lane, row): word for (row, lane), word in tree.lane_words().items()}
        words.update({(MEM_ACL_L2 + level - 2, addr): word for (level, addr), word in tree.nodes.items()})
        return words

    def rewrite(family, mem, addr, word):
        if mem >= MEM_ACL_LANE0:
            return acl_rule(mem - MEM_ACL_LANE0, addr, family, word)
        return acl_node(mem - MEM_ACL_L2 + 2, addr, word)

    commands = []
    walked_family = []
    for family in FAMILIES:
        tree = trees[family]
        words = clean_words(family)
        rule, path, lane = targets[family]
        for bit in single_bits(node_spare(tree.root_node)):
            root = AclRoot(valid=1, family=family, default_action=tree.default_action, node=tree.root_node | bit).encode()
            commands.append(acl_root(tree.table, 0, root, rules=tree.rules))
        for mem, addr in path:
            word = words[(mem, addr)]
            spare = node_spare(word)
            if upper_slots(word, family, V6_UPPER_SLOTS):
                spare |= V6_UPPER_SLOTS
            commands += [rewrite(family, mem, addr, word | bit) for bit in single_bits(spare)]
            commands.append(rewrite(family, mem, addr, word))
        commands += [rewrite(family, *lane, words[lane] | bit) for bit in single_bits(lane_spare(family))]
        commands.append(rewrite(family, *lane, words[lane]))
        walked_family += [family] * (len(commands) - len(walked_family))
    walked = len(commands)
    for _ in range(RANDOM_ROUNDS):
        for family in FAMILIES:
            tree = trees[family]
            for (mem, addr), word in sorted(clean_words(family).items()):
                pattern = rng.getrandbits(512)
                if mem >= MEM_ACL_LANE0:
                    dirty = word | (pattern & lane_spare(family))
                else:
                    dirty = dirty_node(word, family, pattern)
                commands.append(rewrite(family, mem, addr, dirty))
            root = dirty_root(tree, rng.getrandbits(64))
            commands.append(acl_root(tree.table, 0, root, rules=tree.rules))
    for number, command in enumerate(commands):
        command.tag = 0x6400 + number

    # Keys at the rules' edges, most of them at the two target rules
    pools = {family: [key_for_rule(rng, targets[family][0]) for _ in range(64)] + rule_edges(rng, targets[family][0]) for family in FAMILIES}
    others = []
    for family in FAMILIES:
        for rule in trees[family].rules:
            others += rule_edges(rng, rule)

    def make_key():
        if rng.random() < TARGET_SHARE:
            key = replace(rng.choice(pools[rng.choice(FAMILIES)]))
        else:
            key = replace(rng.choice(others))
        key.ingress_class = CLASS_WALK
        key.vrf = 0
        key.tag = rng.getrandbits(16)
        return key

    traffic = Traffic(env, make_key, depth=64).start()
    await env.clocks(200)
    records = await env.run_commands(commands, limit=400_000)
    await env.clocks(200)
    await traffic.stop()
    refused = [f"{record.command}: {record.completion.status_name}" for record in records if record.completion.status != ST_OK]
    assert not refused, f"rewrites with reserved bits refused: {refused[:3]}"

    # Target hits between the commit points of the single-bit rewrites
    points = [record.completion.commit_point for record in records[: walked + 1]]
    hits = {family: [] for family in FAMILIES}
    for record in env.sb.records:
        if record.checked and record.result.acl_hit and record.result.rule_id == targets[record.key.family][0].rule_id:
            hits[record.key.family].append(record.number)
    empty = 0
    for number in range(walked):
        seen = hits[walked_family[number]]
        first = bisect.bisect_left(seen, points[number])
        if first == len(seen) or seen[first] >= points[number + 1]:
            empty += 1
    counts = {family: len(seen) for family, seen in hits.items()}
    env.log.info("bit walk: %d single-bit rewrites, %d random ones, target hits %s, %d windows without one", walked, len(commands) - walked, counts, empty)
    assert empty <= walked // 10, f"{empty} of {walked} single-bit rewrites had no target key before the next one"
    await finish(env)


# FORMAT CHECKS WITH RESERVED BITS SET
CHECK_TABLE4, CHECK_TABLE6 = 30, 31
CLASS_CHECK = 4
ROW_LAST, ROW_CATCH, ROW_SUB, ROW_V6 = ROWS - 1, ROWS - 2, ROWS - 3, ROWS - 4
LEVEL2_BASE = NODES - 4
LEVEL3_BASE = NODES - 8


def check_rules():
    """IPv4 rules of the boundary tree by slot and row, and the IPv6 rules of the leaf root."""
    v4 = {}
    for slot in range(8, 16):
        low = 4096 * (slot - 8)
        v4[(ROW_LAST, slot)] = AclRule(
            family=FAMILY_IPV4, rule_id=50 + slot, rank=20 - slot, action=AclAction(qos=slot % 16, count=1),
            dst_prefix=0, dst_len=2, dst_port_lo=low, dst_port_hi=low + 4095,
        )
    v4[(ROW_CATCH, 0)] = AclRule(family=FAMILY_IPV4, rule_id=70, rank=1, action=AclAction(deny=1, qos=3), dst_prefix=3 << 30, dst_len=2)
    for slot in (0, 1, 2, 4, 5, 6):
        v4[(ROW_SUB, slot)] = AclRule(
            family=FAMILY_IPV4, rule_id=80 + slot, rank=2, action=AclAction(qos=slot, count=slot % 2),
            dst_prefix=(1 << 30) | (slot << 27), dst_len=5, proto=17, proto_mask=0xFF,
        )
    v6 = {}
    for slot in range(4):
        v6[slot] = AclRule(
            family=FAMILY_IPV6, rule_id=90 + slot, rank=slot, action=AclAction(qos=12 - slot, count=1),
            dst_prefix=slot << 126, dst_len=2, dst_port_lo=0, dst_port_hi=0xFFFF,
        )
    v6[0] = replace(v6[0], src_prefix=(1 << 128) - 1, src_len=128, src_port_lo=1, src_port_hi=0xFFFF)
    return v4, v6


def boundary_nodes():
    """(level, address, word) of the IPv4 boundary tree below its root, reserved bits set.
    Children 3 and 7 of the lower block are empty nodes."""
    level2 = [
        acl_leaf(ROW_LAST, 0xFF00),
        acl_internal(LEVEL3_BASE, [(F_DST_ADDR, 27, 3)]),
        0,
        acl_leaf(ROW_CATCH, 1),
    ]
    words = [(2, LEVEL2_BASE + index, dirty_node(word, FAMILY_IPV4, -1)) for index, word in enumerate(level2)]
    for index in range(8):
        word = acl_leaf(ROW_SUB, 1 << index) if index % 4 != 3 else 0
        words.append((3, LEVEL3_BASE + index, dirty_node(word, FAMILY_IPV4, -1)))
    return words


def refused_nodes():
    """ACL_NODE words that fail a check whatever their reserved bits, aimed at live words."""
    return [
        (2, LEVEL2_BASE + 1, acl_internal(LEVEL3_BASE + 1, [(F_DST_ADDR, 27, 3)])),
        (2, LEVEL2_BASE, acl_leaf(ROWS, 0xFF00)),
        (2, LEVEL2_BASE, acl_leaf(ROW_LAST, 0xFF80)),
        (2, LEVEL2_BASE + 3, acl_internal(0, [(F_DST_ADDR, 29, 3), (F_DST_PORT, 0, 3), (F_SRC_PORT, 0, 3)])),
        (2, LEVEL2_BASE + 2, 3 | EMPTY_SPARE),
        (9, 10, acl_internal(0, [(F_DST_ADDR, 31, 1)])),
    ]


def check_key(rng, family, top_bits, **fields):
    """A key of the check tables whose destination starts with the five bits top_bits."""
    width = ADDR_BITS[family]
    key = key_for_rule(rng, AclRule(family=family, rule_id=0, rank=0), tag=rng.getrandbits(16), ingress_class=CLASS_CHECK)
    key.dst_addr = (top_bits << (width - 5)) | rng.getrandbits(width - 5)
    key.proto = rng.choice([17, 6])
    for name, value in fields.items():
        setattr(key, name, value)
    return key


def check_keys(rng):
    """Keys through every child of the check tables, at the port edges of the first leaf's rules
    and at the one source address of the IPv6 rule of length 128."""
    keys = []
    for top in range(32):
        keys += [check_key(rng, FAMILY_IPV4, top) for _ in range(3)]
        keys += [check_key(rng, FAMILY_IPV6, top) for _ in range(2)]
    for slot in range(8):
        for port in (4096 * slot, 4096 * slot + 4095):
            keys.append(check_key(rng, FAMILY_IPV4, rng.getrandbits(3), dst_port=port))
    for port in (0, 1, 0xFFFF):
        keys.append(check_key(rng, FAMILY_IPV6, rng.getrandbits(3), src_addr=(1 << 128) - 1, src_port=port))
        keys.append(check_key(rng, FAMILY_IPV6, rng.getrandbits(3), src_addr=(1 << 128) - 2, src_port=port))
    return keys


@cocotb.test()
async def reserved_word_checks(dut):
    """ACL command format checks with every reserved bit of the word and of the payload set.
    Words at the accepting side of a check (a child block ending at the bank depth, the last
    row, eight slot mask bits, an IPv6 rule with a source length of 128 and a port bound of
    0xFFFF, an empty node with ones above its kind) must complete OK and be walked by keys as the model says.
    Their refused twins (a block one word past the bank, row 128, nine mask bits, cut widths of
    9, kind 3, a level-9 internal node, an IPv6 length of 129, a valid IPv6 root leaf with mask
    bits 15:8) must complete BAD_COMMAND and leave the live words and the keys unchanged. The
    same IPv6 root by MEM_WRITE must be used with mask bits 15:8 ignored, beside uncorrectable
    words in the lanes those bits would name. An ACL_ROOT with valid clear takes it unchecked."""
    env, loader, entries = await setup(dut, seed=6203)
    rng = env.rng
    await default_routes(loader)
    rules4, rules6 = check_rules()

    commands = []
    for row in (ROW_LAST, ROW_CATCH, ROW_SUB):
        placed = {slot: rule for (where, slot), rule in rules4.items() if where == row}
        commands += [with_reserved(command, RESERVED["rule"]) for command in placed_lanes(FAMILY_IPV4, row, placed)]
    lanes6 = placed_lanes(FAMILY_IPV6, ROW_V6, rules6)
    for command in lanes6:
        command.payload |= RULE6_RESERVED << 96
    commands += [with_reserved(command, RESERVED["rule"]) for command in lanes6]
    commands += [with_reserved(acl_node(level, addr, word), RESERVED["node"]) for level, addr, word in boundary_nodes()]
    root4 = dirty_node(acl_internal(LEVEL2_BASE, [(F_DST_ADDR, 30, 2)]), FAMILY_IPV4, -1)
    commands.append(with_reserved(root_command(CHECK_TABLE4, FAMILY_IPV4, root4, rules4.values()), RESERVED["root"]))
    leaf6 = acl_leaf(ROW_V6, 0x000F) | LEAF_RESERVED
    commands.append(with_reserved(root_command(CHECK_TABLE6, FAMILY_IPV6, leaf6, rules6.values()), RESERVED["root"]))
    commands += [double_error(MEM_ACL_LANE0 + lane, ROW_V6, 0) for lane in range(4, 8)]
    await loader.run(commands)
    await env.set_profile(CLASS_CHECK, profile_word(acl4_enable=1, acl4_table=CHECK_TABLE4, acl6_enable=1, acl6_table=CHECK_TABLE6))

    first = await send_and_check(env, check_keys(rng))

    # Refused twins with every reserved bit set
    upper6 = acl_leaf(ROW_V6, 0xF00F) | LEAF_RESERVED
    refused = [with_reserved(acl_node(level, addr, dirty_node(word, FAMILY_IPV4, -1)), RESERVED["node"]) for level, addr, word in refused_nodes()]
    long6 = replace(rules6[1], src_len=129).encode() | RULE6_RESERVED
    refused.append(with_reserved(acl_rule(1, ROW_V6, FAMILY_IPV6, long6), RESERVED["rule"]))
    deny = AclAction(deny=1, qos=7)
    refused.append(with_reserved(root_command(CHECK_TABLE6, FAMILY_IPV6, upper6, rules6.values(), deny), RESERVED["root"]))
    records = await env.run_commands(refused)
    wrong = [f"{record.command}: {record.completion.status_name}" for record in records if record.completion.status != ST_BAD_COMMAND]
    assert not wrong, f"refused twins taken: {wrong}"
    live_words = {(MEM_ACL_L2 + level - 2, addr): word for level, addr, word in boundary_nodes()}
    live_words.update({(MEM_ACL_LANE0 + slot, ROW_V6): rule.encode() | RULE6_RESERVED for slot, rule in rules6.items()})
    live_words[(MEM_ACL_ROOT, 2 * CHECK_TABLE6)] = AclRoot(valid=1, family=FAMILY_IPV6, default_action=AclAction(qos=DEFAULT_QOS), node=leaf6).encode()
    live_words[(MEM_ACL_L2 + 7, 10)] = 0
    await check_stored(env, live_words)
    second = await send_and_check(env, check_keys(rng))

    # The IPv6 root with mask bits 15:8, unchecked with valid clear, then by MEM_WRITE
    off = AclRoot(valid=0, family=FAMILY_IPV6, default_action=AclAction(deny=1), node=upper6).encode()
    (record,) = await env.run_commands([acl_root(CHECK_TABLE6, 0, off, rules=tuple(rules6.values()))])
    assert record.completion.status == ST_OK, f"ACL_ROOT with valid clear: {record.completion.status_name}"
    await send_and_check(env, check_keys(rng))
    live = AclRoot(valid=1, family=FAMILY_IPV6, default_action=AclAction(qos=DEFAULT_QOS), node=upper6).encode()
    (record,) = await env.run_commands([with_reserved(mem_write(MEM_ACL_ROOT, 2 * CHECK_TABLE6, live), RESERVED["write"])])
    assert record.completion.status == ST_OK
    third = await send_and_check(env, check_keys(rng))

    hits = {record.result.rule_id for record in first + second + third if record.result.acl_hit}
    missed = sorted({rule.rule_id for rule in list(rules4.values()) + list(rules6.values())} - hits)
    errors = [record.number for record in first + second + third if record.result.status == RES_LOOKUP_ERROR]
    assert not missed, f"rules no key hit: {missed}"
    assert not errors, f"{len(errors)} keys met an error, first {errors[:3]}"
    live_words[(MEM_ACL_ROOT, 2 * CHECK_TABLE6)] = live
    await check_stored(env, live_words)
    await finish(env)
