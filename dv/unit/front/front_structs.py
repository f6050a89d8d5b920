"""Packed struct layouts of the package, most significant field first."""

SLOT = [("valid", 1), ("key", 1), ("seq", 16), ("key_num", 32)]

KEY = [
    ("reserved", 154), ("tcp_flags", 8), ("dscp", 6), ("dst_port", 16), ("src_port", 16),
    ("proto", 8), ("dst_addr", 128), ("src_addr", 128), ("pkt_len", 16), ("vrf", 8),
    ("reserved_23", 1), ("family", 1), ("ingress_class", 6), ("tag", 16),
]

PROFILE = [
    ("port_class", 8), ("acl6_table", 6), ("acl6_enable", 1), ("acl4_table", 6),
    ("acl4_enable", 1), ("route_enable", 1), ("vrf_override", 1), ("vrf", 8),
]

RESULT = [
    ("match_len", 8), ("flow_hash", 32), ("reserved_86", 2), ("rule_id", 14), ("qos", 4),
    ("acl_count", 1), ("acl_hit", 1), ("punt", 1), ("drop", 1), ("rewrite_idx", 16),
    ("egress_port", 8), ("next_hop", 16), ("reserved_23", 1), ("source", 3), ("status", 4),
    ("tag", 16),
]

ROUTE_OUT = [
    ("slot_valid", 1), ("slot_key", 1), ("slot_seq", 16), ("slot_key_num", 32),
    ("tag", 16), ("family", 1), ("flow_hash", 32), ("pkt_len", 16), ("route_enable", 1),
    ("lookup_error", 1), ("hit", 1), ("source", 3), ("kind", 2), ("index", 16),
    ("match_len", 8),
]

ACL_OUT = [
    ("apply", 1), ("error", 1), ("hit", 1), ("deny", 1), ("redirect", 1), ("count", 1),
    ("qos", 4), ("target_kind", 2), ("target_index", 16), ("rule_id", 14),
]

MAINT_REQ = [
    ("requester", 3), ("mem", 6), ("addr", 24), ("write", 1), ("raw", 1), ("commit", 1),
    ("clear", 1), ("flip", 1), ("wcheck", 16), ("wdata", 512),
]

MAINT_HEAD = [("valid", 1), ("min_seq", 16)] + MAINT_REQ

MAINT_DONE = [("valid", 1), ("seq", 16), ("key_num", 32)]

MAINT_RSP = [
    ("valid", 1), ("requester", 3), ("mem", 6), ("addr", 24), ("err_corr", 1),
    ("err_uncorr", 1), ("syndrome", 16), ("rcheck", 16), ("rdata", 512),
]

ECC_EVENT = [
    ("valid", 1), ("uncorr", 1), ("source", 2), ("mem", 6), ("addr", 24), ("syndrome", 16),
]

INIT_BUS = [("active", 1), ("addr", 24)]

# result_status_e, route_source_e, route_kind_e, mem_id_e
RES_FORWARD, RES_NO_ROUTE, RES_DENY, RES_LOOKUP_ERROR, RES_BYPASS = 0, 1, 2, 3, 4
SRC_NONE, SRC_DEFAULT, SRC_TRIE, SRC_REDIRECT = 0, 1, 2, 5
KIND_NEXT_HOP, KIND_ECMP = 0, 1
MEM_NEXT_HOP, MEM_ECMP_GROUP, MEM_ECMP_MEMBER = 12, 13, 14
REQ_HOST = 0


def width(layout):
    return sum(w for _, w in layout)


def pack(layout, **fields):
    value = 0
    for name, w in layout:
        field = fields.pop(name, 0)
        assert 0 <= field < (1 << w), f"{name}={field:#x} does not fit {w} bits"
        value = (value << w) | field
    assert not fields, f"unknown fields {sorted(fields)}"
    return value


def unpack(layout, value):
    fields = {}
    for name, w in reversed(layout):
        fields[name] = value & ((1 << w) - 1)
        value >>= w
    return fields


def ecc_check_bits(data_w):
    r = 1
    while (1 << r) < data_w + r + 1:
        r += 1
    return r + 1


def secded_check(data, data_w):
    """Check field of the extended Hamming code, bit r is the overall parity."""
    r = ecc_check_bits(data_w) - 1
    positions = []
    pos = 1
    while len(positions) < data_w:
        if pos & (pos - 1):
            positions.append(pos)
        pos += 1
    check = 0
    for i in range(r):
        bit = 0
        for d, p in enumerate(positions):
            if p >> i & 1:
                bit ^= data >> d & 1
        check |= bit << i
    overall = bin(data).count("1") + bin(check).count("1")
    check |= (overall & 1) << r
    return check
