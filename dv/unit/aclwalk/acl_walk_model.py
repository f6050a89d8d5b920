"""ACL walk and command-check model written from the interface specification."""

import acl_layout as A

IPV4_MASK = (1 << 32) - 1


class AclTables:
    """Stored words of the walker memories, with the error kind of planted words."""

    def __init__(self):
        self.words = {}  # (mem, addr) -> (value, kind) with kind None, "single" or "double"
        self.versions = [0] * 64

    def read(self, mem, addr):
        return self.words.get((mem, addr), (0, None))

    def apply(self, action):
        if action[0] == "word":
            _, mem, addr, value, kind = action
            self.words[(mem, addr)] = (value, kind)
        elif action[0] == "version":
            self.versions[action[1]] ^= 1
        else:
            raise AssertionError(f"unknown action {action}")


def acl_key(key, profile, versions):
    """ACL fields of a key: the profile's table for its family and the active version."""
    family = key["family"]
    if family:
        enable, table = profile["acl6_enable"], profile["acl6_table"]
        src, dst = key["src_addr"], key["dst_addr"]
    else:
        enable, table = profile["acl4_enable"], profile["acl4_table"]
        src, dst = key["src_addr"] & IPV4_MASK, key["dst_addr"] & IPV4_MASK
    return {
        "family": family, "enable": enable, "table_id": table, "version": versions[table],
        "src_addr": src, "dst_addr": dst, "src_port": key["src_port"],
        "dst_port": key["dst_port"], "proto": key["proto"], "dscp": key["dscp"],
        "tcp_flags": key["tcp_flags"], "port_class": profile["port_class"],
    }


def cut_bits(fields, cut_word):
    cut = A.CUT.unpack(cut_word)
    value = fields[A.FIELD_NAME[cut["field"]]]
    return (value >> cut["offset"]) & ((1 << cut["width"]) - 1), cut["width"]


def child_index(fields, node):
    index = 0
    for name in ("cut0", "cut1", "cut2"):
        bits, width = cut_bits(fields, node[name])
        index = (index << width) | bits
    return index


def walk(fields, tables):
    """Walker request for one key and the (level, address) words it reads."""
    out = {"apply": 0, "error": 0, "leaf": 0, "row": 0, "slot_mask": 0, "default_action": 0}
    reads = []
    if not fields["enable"]:
        return out, reads
    addr = fields["table_id"] * 2 + fields["version"]
    reads.append((1, addr))
    value, kind = tables.read(A.MEM_ACL_ROOT, addr)
    if kind == "double":
        out["error"] = 1
        return out, reads
    root = A.ROOT.unpack(value)
    if not root["valid"]:
        return out, reads
    out["apply"] = 1
    out["default_action"] = root["default_action"]
    if root["family"] != fields["family"]:
        out["error"] = 1
        return out, reads
    node_word = root["node"]
    level = 1
    while True:
        kind_bits = node_word & 3
        if kind_bits == A.NODE_LEAF:
            leaf = A.LEAF.unpack(node_word)
            out.update(leaf=1, row=leaf["row"], slot_mask=leaf["slot_mask"])
            out["error"] = int(leaf["row"] >= A.ACL_ROWS)
            break
        if kind_bits != A.NODE_INTERNAL or level == A.ACL_LEVELS:
            break
        node = A.INTERNAL.unpack(node_word)
        if block_beyond(node):
            out["error"] = 1
            break
        level += 1
        addr = node["child_base"] + child_index(fields, node)
        reads.append((level, addr))
        node_word, kind = tables.read(A.level_mem(level), addr)
        if kind == "double":
            out["error"] = 1
            break
    return out, reads


def block_beyond(node):
    """Cut widths above 8 in total, or a child block that ends past the next bank."""
    widths = sum(A.CUT.unpack(node[name])["width"] for name in ("cut0", "cut1", "cut2"))
    return widths > 8 or node["child_base"] + (1 << widths) > A.NODE_DEPTH


# COMMAND CHECKS
def cut_bad(cut_word):
    cut = A.CUT.unpack(cut_word)
    return cut["width"] != 0 and cut["offset"] + cut["width"] > A.FIELD_WIDTH[cut["field"]]


def node_bad(word, level, ipv6_root=False):
    kind = word & 3
    if kind == A.NODE_EMPTY:
        return False
    if kind == A.NODE_LEAF:
        leaf = A.LEAF.unpack(word)
        return (leaf["row"] >= A.ACL_ROWS or bin(leaf["slot_mask"]).count("1") > 8
                or (ipv6_root and leaf["slot_mask"] >> 8 != 0))
    if kind == A.NODE_INTERNAL:
        node = A.INTERNAL.unpack(word)
        return (level == A.ACL_LEVELS or any(cut_bad(node[n]) for n in ("cut0", "cut1", "cut2"))
                or block_beyond(node))
    return True


def target_valid(kind, index):
    """A next hop or a group inside its table."""
    return (kind == 0 and index < A.NEXT_HOP_DEPTH) or (kind == 1 and index < A.GROUP_DEPTH)


def action_bad(action_word):
    action = A.ACTION.unpack(action_word)
    return bool(action["redirect"]) and not target_valid(action["kind"], action["index"])


def rule_bad(layout, word, max_len):
    rule = layout.unpack(word)
    if not rule["valid"]:
        return False
    counted = A.ACTION.unpack(rule["action"])["count"]
    return (rule["src_len"] > max_len or rule["dst_len"] > max_len or action_bad(rule["action"])
            or (counted and rule["rule_id"] >= A.RULE_COUNTER_DEPTH))


def check_command(cmd_word):
    """(bad, write) of an ACL command; write is (mem, addr, data) or ("version", table)."""
    cmd = A.CMD.unpack(cmd_word)
    payload = cmd["payload"]
    opcode = cmd["opcode"]
    if opcode == A.OP_ACL_NODE:
        node = A.NODE_CMD.unpack(payload)
        level = node["level"]
        bad = (not 2 <= level <= 9 or node["addr"] >= A.NODE_DEPTH
               or node_bad(node["node"], level))
        return bad, (A.level_mem(level) if 2 <= level <= 9 else None, node["addr"], node["node"])
    if opcode == A.OP_ACL_ROOT:
        root_cmd = A.ROOT_CMD.unpack(payload)
        root = A.ROOT.unpack(root_cmd["root"])
        bad = bool(root["valid"]) and (action_bad(root["default_action"])
                                       or node_bad(root["node"], 1, root["family"] == 1))
        return bad, (A.MEM_ACL_ROOT, root_cmd["table_id"] * 2 + root_cmd["version"],
                     root_cmd["root"])
    if opcode == A.OP_ACL_RULE:
        rule = A.RULE_CMD.unpack(payload)
        word = rule["word"]
        if rule["family"]:
            bad = rule_bad(A.RULE6, word, 128)
        else:
            bad = rule_bad(A.RULE4, word & ((1 << 256) - 1), 32) or rule_bad(
                A.RULE4, word >> 256, 32)
        bad = bad or rule["row"] >= A.ACL_ROWS
        return bad, (A.MEM_ACL_LANE0 + rule["lane"], rule["row"], word)
    if opcode == A.OP_ACL_SWITCH:
        return False, ("version", A.SWITCH_CMD.unpack(payload)["table_id"])
    raise AssertionError(f"not an ACL opcode {opcode:#x}")
