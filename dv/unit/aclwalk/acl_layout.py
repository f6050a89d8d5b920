"""ACL word and command layouts of the interface specification, most significant field first."""

from packing import Layout

SLOT = Layout(("valid", 1), ("key", 1), ("seq", 16), ("key_num", 32))

KEY = Layout(
    ("reserved", 154), ("tcp_flags", 8), ("dscp", 6), ("dst_port", 16), ("src_port", 16),
    ("proto", 8), ("dst_addr", 128), ("src_addr", 128), ("pkt_len", 16), ("vrf", 8),
    ("reserved_23", 1), ("family", 1), ("ingress_class", 6), ("tag", 16),
)

PROFILE = Layout(
    ("port_class", 8), ("acl6_table", 6), ("acl6_enable", 1), ("acl4_table", 6),
    ("acl4_enable", 1), ("route_enable", 1), ("vrf_override", 1), ("vrf", 8),
)

ACL_KEY = Layout(
    ("slot", SLOT.width), ("family", 1), ("enable", 1), ("table_id", 6), ("version", 1),
    ("src_addr", 128), ("dst_addr", 128), ("src_port", 16), ("dst_port", 16), ("proto", 8),
    ("dscp", 6), ("tcp_flags", 8), ("port_class", 8),
)

ACTION = Layout(("deny", 1), ("redirect", 1), ("count", 1), ("qos", 4), ("kind", 2),
                ("index", 16))

WALK_OUT = Layout(
    ("key", ACL_KEY.width), ("apply", 1), ("error", 1), ("leaf", 1), ("row", 11),
    ("slot_mask", 16), ("default_action", ACTION.width),
)

CUT = Layout(("field", 3), ("offset", 7), ("width", 4))
INTERNAL = Layout(("reserved", 8), ("child_base", 12), ("cut2", 14), ("cut1", 14), ("cut0", 14),
                  ("kind", 2))
LEAF = Layout(("reserved", 35), ("slot_mask", 16), ("row", 11), ("kind", 2))
ROOT = Layout(("valid", 1), ("family", 1), ("default_action", ACTION.width), ("node", 64))

RULE4 = Layout(
    ("valid", 1), ("action", 25), ("rule_id", 14), ("rank", 16), ("port_class_mask", 8),
    ("port_class", 8), ("tcp_flags_mask", 8), ("tcp_flags", 8), ("dscp_mask", 6), ("dscp", 6),
    ("proto_mask", 8), ("proto", 8), ("dst_port_hi", 16), ("dst_port_lo", 16),
    ("src_port_hi", 16), ("src_port_lo", 16), ("dst_len", 6), ("src_len", 6),
    ("dst_prefix", 32), ("src_prefix", 32),
)
RULE6 = Layout(
    ("reserved", 60), ("valid", 1), ("action", 25), ("rule_id", 14), ("rank", 16),
    ("port_class_mask", 8), ("port_class", 8), ("tcp_flags_mask", 8), ("tcp_flags", 8),
    ("dscp_mask", 6), ("dscp", 6), ("proto_mask", 8), ("proto", 8), ("dst_port_hi", 16),
    ("dst_port_lo", 16), ("src_port_hi", 16), ("src_port_lo", 16), ("dst_len", 8),
    ("src_len", 8), ("dst_prefix", 128), ("src_prefix", 128),
)

CMD = Layout(("opcode", 8), ("tag", 16), ("beats", 4), ("payload", 608))
NODE_CMD = Layout(("unused", 480), ("node", 64), ("reserved_20", 44), ("addr", 12),
                  ("reserved_4", 4), ("level", 4))
ROOT_CMD = Layout(("unused", 421), ("root", 91), ("reserved_9", 87), ("version", 1),
                  ("reserved_6", 2), ("table_id", 6))
RULE_CMD = Layout(("word", 512), ("reserved_25", 71), ("family", 1), ("reserved_19", 5),
                  ("row", 11), ("reserved_3", 5), ("lane", 3))
SWITCH_CMD = Layout(("unused", 602), ("table_id", 6))
MEM_CMD = Layout(("data", 512), ("reserved_49", 47), ("encode", 1), ("check", 16), ("addr", 24),
                 ("reserved_6", 2), ("mem", 6))

MAINT_REQ = Layout(("requester", 3), ("mem", 6), ("addr", 24), ("write", 1), ("raw", 1),
                   ("commit", 1), ("clear", 1), ("flip", 1), ("wcheck", 16), ("wdata", 512))
MAINT_PERF = Layout(("valid", 1), ("requester", 3), ("write", 1), ("commit", 1), ("seq", 16),
                    ("key_num", 32))

OP_ACL_NODE, OP_ACL_RULE, OP_ACL_ROOT, OP_ACL_SWITCH = 0x20, 0x21, 0x22, 0x23
OP_MEM_READ, OP_MEM_WRITE = 0x40, 0x41
ST_OK, ST_BAD_COMMAND = 0, 5
REQ_HOST, REQ_ACL = 0, 2

NODE_EMPTY, NODE_INTERNAL, NODE_LEAF = 0, 1, 2
(F_SRC_ADDR, F_DST_ADDR, F_SRC_PORT, F_DST_PORT, F_PROTO, F_DSCP, F_TCP_FLAGS,
 F_PORT_CLASS) = range(8)
FIELD_WIDTH = [128, 128, 16, 16, 8, 6, 8, 8]
FIELD_NAME = ["src_addr", "dst_addr", "src_port", "dst_port", "proto", "dscp", "tcp_flags",
              "port_class"]

MEM_ACL_ROOT = 25
MEM_ACL_L2 = 26
MEM_ACL_LANE0 = 34
MEM_ACL_VERSION = 44
ACL_LEVELS = 9
ROOT_WIDTH = 91
NODE_WIDTH = 64

# Small build sizes
NODE_DEPTH = 256
ACL_ROWS = 128
NEXT_HOP_DEPTH = 1024
GROUP_DEPTH = 128
RULE_COUNTER_DEPTH = 256


def level_mem(level):
    return MEM_ACL_ROOT if level == 1 else MEM_ACL_L2 + level - 2


def command(opcode, payload, tag=0, beats=1):
    return CMD.pack(opcode=opcode, tag=tag, beats=beats, payload=payload)
