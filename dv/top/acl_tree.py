"""ACL decision-tree builder of the testbench, as host software would build it.

The builder cuts the rule space over the key fields, copies each rule into every leaf it can
reach, lets leaves share rule rows and emits the ACL_RULE, ACL_NODE and ACL_ROOT commands of
one table version. Node words and rule rows come from an AclSpace, so a rebuilt tree can be
written beside the live one and the old tree's words freed once its switch has completed.
The model never reads what the builder writes: it checks the tree through the results.
"""

import random
from dataclasses import dataclass, field

from uaru_model import Key, acl_node, acl_root, acl_rule
from uaru_model.acl import (
    F_DST_ADDR,
    F_DST_PORT,
    F_SRC_ADDR,
    F_SRC_PORT,
    MASKED_FIELD_BITS,
    AclAction,
    AclRoot,
    AclRule,
    acl_internal,
    acl_leaf,
    acl_search,
    field_bits,
    key_field,
)
from uaru_model.consts import (
    ACL_CUT_BITS,
    ACL_CUT_LEVELS,
    ACL_MAX_LEAF_RULES,
    ACL_SLOTS_PER_ROW,
    ADDR_BITS,
    FAMILY_IPV4,
    KIND_ECMP,
    KIND_NEXT_HOP,
    SIZES,
)
from uaru_model.codec import route_result

ADDRESS_FIELDS = (F_SRC_ADDR, F_DST_ADDR)
PORT_FIELDS = (F_SRC_PORT, F_DST_PORT)
MAX_COPIES = 8  # total rule copies of a cut, per rule of the node
BLOCK_WORD_COST = 16


class AclBuildError(Exception):
    """The rules cannot be placed within the tree limits or the free space."""


# SPACE
class AclSpace:
    """Free node words of levels 2 to 9 and free rule rows."""

    def __init__(self, size):
        self.node_depth = SIZES[size]["acl_nodes"]
        self.rows = SIZES[size]["acl_rows"]
        self.node_used = {level: bytearray(self.node_depth) for level in range(2, 10)}
        self.row_used = bytearray(self.rows)

    def take_block(self, level, count):
        used = self.node_used[level]
        run = 0
        for addr in range(self.node_depth):
            run = run + 1 if not used[addr] else 0
            if run == count:
                start = addr - count + 1
                for word in range(start, start + count):
                    used[word] = 1
                return start
        raise AclBuildError(f"no {count} free node words at level {level}")

    def take_row(self):
        for row in range(self.rows):
            if not self.row_used[row]:
                self.row_used[row] = 1
                return row
        raise AclBuildError("no free rule row")

    def release(self, tree):
        for level, start, count in tree.blocks:
            for word in range(start, start + count):
                self.node_used[level][word] = 0
        for row in tree.rows:
            self.row_used[row] = 0


# TREE
@dataclass
class AclTree:
    """One built tree: its root word, node writes, rows and the commands that load it."""

    table: int
    version: int
    family: int
    rules: tuple
    default_action: AclAction
    root_node: int = 0
    nodes: dict = field(default_factory=dict)  # (level, addr): word
    blocks: list = field(default_factory=list)  # (level, start, count)
    rows: list = field(default_factory=list)
    slots: dict = field(default_factory=dict)  # (row, slot): rule
    leaves: int = 0
    copies: int = 0
    depth: int = 1

    def root_word(self):
        return AclRoot(valid=1, family=self.family, default_action=self.default_action, node=self.root_node).encode()

    def lane_words(self):
        """{(row, lane): 512-bit word} of every lane that holds a rule."""
        words = {}
        for (row, slot), rule in self.slots.items():
            if self.family == FAMILY_IPV4:
                lane, shift = slot // 2, 256 * (slot % 2)
            else:
                lane, shift = slot, 0
            words[(row, lane)] = words.get((row, lane), 0) | (rule.encode() << shift)
        return words

    def commands(self):
        """ACL_RULE and ACL_NODE commands of the tree, then its ACL_ROOT."""
        out = [acl_rule(lane, row, self.family, word) for (row, lane), word in sorted(self.lane_words().items())]
        out += [acl_node(level, addr, word) for (level, addr), word in sorted(self.nodes.items())]
        out.append(acl_root(self.table, self.version, self.root_word(), rules=self.rules))
        return out

    # Walk as the block would, for the pure-Python check of the builder
    def classify(self, key, port_class):
        node = self.root_node
        level = 1
        while True:
            kind = node & 3
            if kind == 0:
                return None
            if kind == 2:
                row = (node >> 2) & 0x7FF
                mask = (node >> 13) & 0xFFFF
                rules = [self.slots[(row, slot)] for slot in range(16) if (mask >> slot) & 1]
                return acl_search(rules, key, port_class)
            index = 0
            for number in range(3):
                cut = (node >> (2 + 14 * number)) & 0x3FFF
                width, offset, field_id = cut & 0xF, (cut >> 4) & 0x7F, cut >> 11
                if width:
                    value = (key_field(key, field_id, port_class) >> offset) & ((1 << width) - 1)
                    index = (index << width) | value
            level += 1
            node = self.nodes[(level, ((node >> 44) & 0xFFF) + index)]


# REGIONS
class Region:
    """What the cuts above a node fixed, per field: the top bits of a port as (count,
    value), and for the other fields (mask of consumed bits, their value)."""

    def __init__(self, family, fixed=None):
        self.family = family
        self.fixed = dict(fixed or {})

    def consumed(self, field_id):
        return self.fixed.get(field_id, (0, 0))

    def child(self, cuts, values):
        fixed = dict(self.fixed)
        for (field_id, offset, width), value in zip(cuts, values):
            used, known = fixed.get(field_id, (0, 0))
            if field_id not in PORT_FIELDS:
                fixed[field_id] = (used | (((1 << width) - 1) << offset), known | (value << offset))
            else:
                fixed[field_id] = (used + width, (known << width) | value)
        return Region(self.family, fixed)


def cut_values(rule, region, cut):
    """Child values of one cut that rule can reach, as a list."""
    field_id, offset, width = cut
    values = 1 << width
    if field_id in ADDRESS_FIELDS:
        full = ADDR_BITS[rule.family]
        length, prefix = (rule.src_len, rule.src_prefix) if field_id == F_SRC_ADDR else (rule.dst_len, rule.dst_prefix)
        used = full - offset - width
        fixed = min(max(length - used, 0), width)
        if not fixed:
            return list(range(values))
        top = (prefix >> (full - used - fixed)) & ((1 << fixed) - 1)
        low = width - fixed
        return list(range(top << low, (top + 1) << low))
    if field_id in PORT_FIELDS:
        lo, hi = (rule.src_port_lo, rule.src_port_hi) if field_id == F_SRC_PORT else (rule.dst_port_lo, rule.dst_port_hi)
        used, known = region.consumed(field_id)
        base = known << (16 - used)
        span = 1 << (16 - used - width)
        first = max(lo, base)
        last = min(hi, base + (values * span) - 1)
        if first > last:
            return []
        return list(range((first - base) // span, (last - base) // span + 1))
    value, mask = {
        4: (rule.proto, rule.proto_mask),
        5: (rule.dscp, rule.dscp_mask),
        6: (rule.tcp_flags, rule.tcp_flags_mask),
        7: (rule.port_class, rule.port_class_mask),
    }[field_id]
    care = (mask >> offset) & (values - 1)
    want = (value >> offset) & care
    return [candidate for candidate in range(values) if (candidate & care) == want]


def first_split_bit(rules, field_id, used):
    """Top position of the first unconsumed address bit on which two rules' prefixes
    differ, or None. Cuts start there, so bits that every rule shares are skipped."""
    if not rules:
        return None
    full = ADDR_BITS[rules[0].family]
    for position in range(full):
        if (used >> (full - 1 - position)) & 1:
            continue
        seen = set()
        for rule in rules:
            length, prefix = (rule.src_len, rule.src_prefix) if field_id == F_SRC_ADDR else (rule.dst_len, rule.dst_prefix)
            seen.add((prefix >> (full - 1 - position)) & 1 if length > position else 2)
            if len(seen) > 1:
                return position
    return None


def candidate_cuts(region, rules=()):
    """Single-field cuts that can follow the region: address bits from the first bit on
    which the rules differ, the next top bits of a port, or unused bits of a masked field."""
    out = []
    family = region.family
    for field_id in ADDRESS_FIELDS:
        full = field_bits(family, field_id)
        used, _ = region.consumed(field_id)
        start = first_split_bit(rules, field_id, used)
        if start is None:
            continue
        for width in range(1, min(ACL_CUT_BITS, full - start) + 1):
            offset = full - start - width
            if not (used >> offset) & ((1 << width) - 1):
                out.append((field_id, offset, width))
    for field_id in PORT_FIELDS:
        full = field_bits(family, field_id)
        used, _ = region.consumed(field_id)
        for width in range(1, min(ACL_CUT_BITS, full - used) + 1):
            out.append((field_id, full - used - width, width))
    for field_id, full in MASKED_FIELD_BITS.items():
        used, _ = region.consumed(field_id)
        for width in (1, 2, 3, 4):
            for offset in range(0, full - width + 1):
                if not (used >> offset) & ((1 << width) - 1):
                    out.append((field_id, offset, width))
    return out


def split(rules, region, cuts):
    """Children of a cut combination: {child index: [rules]}."""
    children = {}
    for rule in rules:
        for index in child_indexes(rule, region, cuts):
            children.setdefault(index, []).append(rule)
    return children


def child_indexes(rule, region, cuts, cache=None):
    indexes = [0]
    for cut in cuts:
        values = cut_values(rule, region, cut) if cache is None else cache[(rule.rule_id, cut)]
        if len(values) == 1 << cut[2] and len(indexes) == 1 and not indexes[0]:
            indexes = values
            continue
        indexes = [(index << cut[2]) | value for index in indexes for value in values]
    return indexes


def score(rules, region, cuts, cache):
    """(cost, largest child), with the cost from the squares of the child sizes, which
    favour even children and count every copy, plus a price per word of the block."""
    width = sum(cut[2] for cut in cuts)
    counts = [0] * (1 << width)
    for rule in rules:
        for index in child_indexes(rule, region, cuts, cache):
            counts[index] += 1
    spread = sum(count * count for count in counts)
    return (spread + BLOCK_WORD_COST * (1 << width), max(counts)), sum(counts)


# BUILDER
class AclTreeBuilder:
    """Builds trees of one family into an AclSpace."""

    def __init__(self, space, rng=None):
        self.space = space
        self.rng = rng or random.Random(1)

    def build(self, table, version, family, rules, default_action=AclAction()):
        rules = tuple(sorted(rules, key=lambda rule: (rule.rank, rule.rule_id)))
        if any(rule.family != family for rule in rules):
            raise AclBuildError("a rule of the other family")
        tree = AclTree(table, version, family, rules, default_action)
        self._leaf_cache = {}
        self._open_rows = []
        try:
            tree.root_node = self._node(tree, list(rules), Region(family), 1)
        except AclBuildError:
            self.space.release(tree)
            raise
        return tree

    def _node(self, tree, rules, region, level):
        tree.depth = max(tree.depth, level)
        if not rules:
            return 0
        if len(rules) <= ACL_MAX_LEAF_RULES:
            return self._leaf(tree, rules)
        if level > ACL_CUT_LEVELS:
            raise AclBuildError(f"{len(rules)} rules still overlap below the last cut level")
        cuts, children = self._choose(rules, region)
        width = sum(cut[2] for cut in cuts)
        base = self.space.take_block(level + 1, 1 << width)
        tree.blocks.append((level + 1, base, 1 << width))
        for index in range(1 << width):
            values = []
            rest = index
            for cut in reversed(cuts):
                values.insert(0, rest & ((1 << cut[2]) - 1))
                rest >>= cut[2]
            word = self._node(tree, children.get(index, []), region.child(cuts, values), level + 1)
            tree.nodes[(level + 1, base + index)] = word
        return acl_internal(base, cuts)

    def _choose(self, rules, region):
        # Cuts that split nothing are left out before any combination is tried.
        cache = {}
        candidates = []
        for cut in candidate_cuts(region, rules):
            full = 1 << cut[2]
            splits = False
            for rule in rules:
                values = cut_values(rule, region, cut)
                cache[(rule.rule_id, cut)] = values
                splits = splits or len(values) < full
            if splits:
                candidates.append(cut)

        best = None
        for size in (1, 2, 3):
            step = None
            for cut in candidates:
                if best is None:
                    cuts = [cut]
                else:
                    if cut[0] in {chosen[0] for chosen in best[1]}:
                        continue
                    if sum(chosen[2] for chosen in best[1]) + cut[2] > ACL_CUT_BITS:
                        continue
                    cuts = best[1] + [cut]
                value, copies = score(rules, region, cuts, cache)
                if value[1] >= len(rules) or copies > MAX_COPIES * len(rules):
                    continue
                if best is not None and not value < best[0]:
                    continue
                if step is None or value < step[0]:
                    step = (value, cuts)
            if step is None:
                break
            best = step
        if best is None:
            raise AclBuildError(f"no cut separates {len(rules)} rules")
        return best[1], split(rules, region, best[1])

    def _leaf(self, tree, rules):
        ident = tuple(rule.rule_id for rule in rules)
        if ident in self._leaf_cache:
            return self._leaf_cache[ident]
        slots_per_row = ACL_SLOTS_PER_ROW if tree.family == FAMILY_IPV4 else ACL_SLOTS_PER_ROW // 2
        for entry in self._open_rows:
            if slots_per_row - entry[1] >= len(rules):
                break
        else:
            row = self.space.take_row()
            tree.rows.append(row)
            entry = [row, 0]
            self._open_rows.append(entry)
        row, first = entry
        mask = 0
        for offset, rule in enumerate(rules):
            tree.slots[(row, first + offset)] = rule
            mask |= 1 << (first + offset)
        entry[1] += len(rules)
        tree.leaves += 1
        tree.copies += len(rules)
        word = acl_leaf(row, mask)
        self._leaf_cache[ident] = word
        return word


# RANDOM RULES AND KEYS
V4_SPACES = [(10 << 24, 8), ((172 << 24) | (16 << 16), 12), ((192 << 24) | (168 << 16), 16)]
V6_SPACES = [(0x2001_0DB8 << 96, 32), (0xFD00 << 112, 8)]
WELL_KNOWN_PORTS = [22, 25, 53, 80, 123, 443, 8080]


def _prefix(rng, family, shortest, longest):
    width = ADDR_BITS[family]
    spaces = V4_SPACES if family == FAMILY_IPV4 else V6_SPACES
    base, base_len = rng.choice(spaces)
    length = rng.randint(max(shortest, base_len), longest)
    value = base | (rng.getrandbits(width - base_len) if width > base_len else 0)
    return (value >> (width - length)) << (width - length), length


def random_action(rng, next_hops=(), groups=(), count=True):
    draw = rng.random()
    deny = int(draw < 0.3)
    redirect = int(0.3 <= draw < 0.4 and bool(next_hops or groups))
    target = 0
    if redirect:
        if groups and rng.random() < 0.4:
            target = route_result(KIND_ECMP, rng.choice(list(groups)))
        else:
            target = route_result(KIND_NEXT_HOP, rng.choice(list(next_hops)))
    return AclAction(deny=deny, redirect=redirect, count=int(count and rng.random() < 0.6), qos=rng.getrandbits(4), target=target)


def random_rule(rng, family, rule_id, next_hops=(), groups=(), counters=None):
    """A rule with a specific destination, as an enterprise ACL holds them. A rule whose id
    is at or above counters never counts, because it has no counter."""
    width = ADDR_BITS[family]
    dst, dst_len = _prefix(rng, family, 20 if family == FAMILY_IPV4 else 40, width)
    src, src_len = (0, 0)
    if rng.random() < 0.5:
        src, src_len = _prefix(rng, family, 8 if family == FAMILY_IPV4 else 24, width)
    fields = dict(dst_prefix=dst, dst_len=dst_len, src_prefix=src, src_len=src_len)
    draw = rng.random()
    if draw < 0.45:
        port = rng.choice(WELL_KNOWN_PORTS)
        fields.update(dst_port_lo=port, dst_port_hi=port)
    elif draw < 0.65:
        low = rng.randint(0, 60000)
        fields.update(dst_port_lo=low, dst_port_hi=min(0xFFFF, low + rng.randint(0, 4000)))
    if rng.random() < 0.1:
        low = rng.choice([1024, 32768])
        fields.update(src_port_lo=low, src_port_hi=0xFFFF)
    if rng.random() < 0.7:
        fields.update(proto=rng.choice([6, 17, 1]), proto_mask=0xFF)
    if rng.random() < 0.1:
        fields.update(dscp=rng.getrandbits(6), dscp_mask=0x3F)
    if rng.random() < 0.05:
        fields.update(tcp_flags=0x02, tcp_flags_mask=0x12)
    if rng.random() < 0.15:
        fields.update(port_class=rng.getrandbits(8), port_class_mask=rng.choice([0xFF, 0xF0, 0x0F]))
    return AclRule(
        family=family,
        rule_id=rule_id,
        rank=rng.randint(0, 500),
        action=random_action(rng, next_hops, groups, counters is None or rule_id < counters),
        **fields,
    )


def random_rules(rng, family, count, first_id=1, next_hops=(), groups=(), counters=None):
    return [random_rule(rng, family, first_id + number, next_hops, groups, counters) for number in range(count)]


def rebuilt_rules(
    rng, rules, keep_share=0.8, change_share=0.5, added=30, first_id=None, next_hops=(), groups=(), counters=None
):
    """A rebuilt rule set: most rules kept under their id, half of those with a changed
    action, the rest dropped, and some new rules."""
    kept = []
    for rule in rules:
        if rng.random() >= keep_share:
            continue
        if rng.random() < change_share:
            counts = counters is None or rule.rule_id < counters
            action = random_action(rng, next_hops, groups, counts)
            while action == rule.action:
                action = random_action(rng, next_hops, groups, counts)
            rule = AclRule(**{**rule.__dict__, "action": action})
        kept.append(rule)
    start = first_id if first_id is not None else max(rule.rule_id for rule in rules) + 1
    family = rules[0].family
    return kept + random_rules(rng, family, added, start, next_hops, groups, counters)


def key_for_rule(rng, rule, tag=0, vrf=0, ingress_class=0):
    """A key inside rule's match space, most fields random within it."""
    family = rule.family
    width = ADDR_BITS[family]

    def inside(prefix, length):
        low = width - length
        return ((prefix >> low) << low if length else 0) | (rng.getrandbits(low) if low else 0)

    def masked(value, mask, bits_wide):
        return (value & mask) | (rng.getrandbits(bits_wide) & ~mask & ((1 << bits_wide) - 1))

    key = Key(
        tag=tag & 0xFFFF,
        ingress_class=ingress_class,
        family=family,
        vrf=vrf,
        pkt_len=rng.randint(64, 9000),
        src_addr=inside(rule.src_prefix, rule.src_len),
        dst_addr=inside(rule.dst_prefix, rule.dst_len),
        proto=masked(rule.proto, rule.proto_mask, 8),
        src_port=rng.randint(rule.src_port_lo, rule.src_port_hi),
        dst_port=rng.randint(rule.dst_port_lo, rule.dst_port_hi),
        dscp=masked(rule.dscp, rule.dscp_mask, 6),
        tcp_flags=masked(rule.tcp_flags, rule.tcp_flags_mask, 8),
    )
    if family == FAMILY_IPV4 and rng.random() < 0.1:
        key.src_addr |= rng.getrandbits(96) << 32
        key.dst_addr |= rng.getrandbits(96) << 32
    return key
