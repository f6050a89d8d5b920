"""ACL rule formats and a reference leaf match written from the specification (ACL section and
the rule word formats of the package)."""

from packing import Layout

IPV4, IPV6 = 0, 1
RULE_COUNTER_DEPTH = 256  # small build
LANES = 8
SLOTS = 16
LANE_WORD_W = 512
RULE4_W = 256

ACTION_FIELDS = (("deny", 1), ("redirect", 1), ("count", 1), ("qos", 4), ("target_kind", 2),
                 ("target_index", 16))
ACTION = Layout(*ACTION_FIELDS)

MATCH_FIELDS = (("rule_id", 14), ("rank", 16), ("port_class_mask", 8), ("port_class", 8),
                ("tcp_flags_mask", 8), ("tcp_flags", 8), ("dscp_mask", 6), ("dscp", 6),
                ("proto_mask", 8), ("proto", 8), ("dst_port_hi", 16), ("dst_port_lo", 16),
                ("src_port_hi", 16), ("src_port_lo", 16))

RULE4 = Layout(("valid", 1), *ACTION_FIELDS, *MATCH_FIELDS, ("dst_len", 6), ("src_len", 6),
               ("dst_prefix", 32), ("src_prefix", 32))
RULE6 = Layout(("reserved", 60), ("valid", 1), *ACTION_FIELDS, *MATCH_FIELDS, ("dst_len", 8),
               ("src_len", 8), ("dst_prefix", 128), ("src_prefix", 128))

SLOT = Layout(("valid", 1), ("key", 1), ("seq", 16), ("key_num", 32))
WALK_OUT = Layout(
    ("slot", SLOT.width), ("family", 1), ("enable", 1), ("table_id", 6), ("version", 1),
    ("src_addr", 128), ("dst_addr", 128), ("src_port", 16), ("dst_port", 16), ("proto", 8),
    ("dscp", 6), ("tcp_flags", 8), ("port_class", 8),
    ("apply", 1), ("error", 1), ("leaf", 1), ("row", 11), ("slot_mask", 16),
    ("default_action", ACTION.width))
ACL_OUT = Layout(("apply", 1), ("error", 1), ("hit", 1), ("action", ACTION.width), ("rule_id", 14))

KEY_FIELDS = ("family", "src_addr", "dst_addr", "src_port", "dst_port", "proto", "dscp",
              "tcp_flags", "port_class")

assert RULE4.width == RULE4_W and RULE6.width == LANE_WORD_W
assert WALK_OUT.width == 432


def lane_word4(rule_low, rule_high):
    """Lane word of two IPv4 rules, slot 2l in bits 255:0."""
    return RULE4.pack(**rule_high) << RULE4_W | RULE4.pack(**rule_low)


def lane_word6(rule):
    return RULE6.pack(**rule)


def decode_rule(word, family, half):
    if family == IPV6:
        return RULE6.unpack(word)
    return RULE4.unpack((word >> (RULE4_W * half)) & ((1 << RULE4_W) - 1))


def action_of(rule):
    return {name: rule[name] for name, _ in ACTION_FIELDS}


def prefix_matches(addr, prefix, length, width):
    """Top length bits of the address, all of them past the width, none for length 0."""
    bits = min(length, width)
    mask = ((1 << bits) - 1) << (width - bits)
    addr &= (1 << width) - 1
    return (addr ^ prefix) & mask == 0


def rule_matches(rule, key):
    width = 128 if key["family"] == IPV6 else 32
    if not rule["valid"]:
        return False
    if not prefix_matches(key["src_addr"], rule["src_prefix"], rule["src_len"], width):
        return False
    if not prefix_matches(key["dst_addr"], rule["dst_prefix"], rule["dst_len"], width):
        return False
    if not rule["src_port_lo"] <= key["src_port"] <= rule["src_port_hi"]:
        return False
    if not rule["dst_port_lo"] <= key["dst_port"] <= rule["dst_port_hi"]:
        return False
    for field in ("proto", "dscp", "tcp_flags", "port_class"):
        if (key[field] ^ rule[field]) & rule[field + "_mask"]:
            return False
    return True


def slot_location(family, slot):
    """(lane, half) of a slot, None for a slot the family does not have."""
    if family == IPV6:
        return (slot, 0) if slot < LANES else None
    return slot // 2, slot % 2


def lanes_read(walk):
    """Lanes a key reads: those holding a slot of its leaf, none without apply, with an error
    or away from a leaf."""
    if not (walk["apply"] and not walk["error"] and walk["leaf"]):
        return set()
    lanes = set()
    for slot in range(SLOTS):
        if walk["slot_mask"] >> slot & 1:
            place = slot_location(walk["family"], slot)
            if place is not None:
                lanes.add(place[0])
    return lanes


def leaf_match(walk, words, bad_lanes=()):
    """Leaf result for one key. words maps a lane to its word at the key's row, and bad_lanes
    holds the lanes whose word there is uncorrectable."""
    out = dict(apply=walk["apply"], error=walk["error"], hit=0, action=0, rule_id=0)
    read = lanes_read(walk)
    if read & set(bad_lanes):
        out["error"] = 1
    if not walk["apply"]:
        return out
    out["action"] = walk["default_action"]
    if out["error"] or not walk["leaf"]:
        return out
    best = None
    for slot in range(SLOTS):
        if not walk["slot_mask"] >> slot & 1:
            continue
        place = slot_location(walk["family"], slot)
        if place is None:
            continue
        rule = decode_rule(words[place[0]], walk["family"], place[1])
        if not rule_matches(rule, walk):
            continue
        order = (rule["rank"], rule["rule_id"], slot)
        if best is None or order < best[0]:
            best = (order, rule)
    if best is not None:
        rule = best[1]
        if rule["count"] and rule["rule_id"] >= RULE_COUNTER_DEPTH:
            out["error"] = 1
            return out
        out.update(hit=1, action=ACTION.pack(**action_of(rule)), rule_id=rule["rule_id"])
    return out
