"""ACL words and the linear rule search of the model.

The word layouts follow acl_action_t, acl_root_t, acl_internal_t, acl_leaf_t, acl_cut_t,
acl_rule4_t and acl_rule6_t of the package. The model decides a key's ACL outcome from the
rule list of the table version alone, with a linear search, and never from tree words.
"""

from dataclasses import dataclass, field

from .codec import bits
from .consts import ADDR_BITS, FAMILY_IPV4, FAMILY_IPV6

# FIELDS
F_SRC_ADDR = 0
F_DST_ADDR = 1
F_SRC_PORT = 2
F_DST_PORT = 3
F_PROTO = 4
F_DSCP = 5
F_TCP_FLAGS = 6
F_PORT_CLASS = 7

FIELD_NAMES = ("src_addr", "dst_addr", "src_port", "dst_port", "proto", "dscp", "tcp_flags", "port_class")
MASKED_FIELD_BITS = {F_PROTO: 8, F_DSCP: 6, F_TCP_FLAGS: 8, F_PORT_CLASS: 8}

NODE_EMPTY = 0
NODE_INTERNAL = 1
NODE_LEAF = 2

RULE4_BITS = 256
RULE6_BITS = 452


def field_bits(family, field_id):
    """Width of a key field as the cuts see it (IPv4 addresses are 32 bits wide)."""
    if field_id in (F_SRC_ADDR, F_DST_ADDR):
        return ADDR_BITS[family]
    if field_id in (F_SRC_PORT, F_DST_PORT):
        return 16
    return MASKED_FIELD_BITS[field_id]


def key_field(key, field_id, port_class):
    """Value of a field of key, LSB aligned, IPv4 addresses in bits 31:0."""
    family = key.family & 1
    mask = (1 << ADDR_BITS[family]) - 1
    if field_id == F_SRC_ADDR:
        return key.src_addr & mask
    if field_id == F_DST_ADDR:
        return key.dst_addr & mask
    if field_id == F_SRC_PORT:
        return key.src_port & 0xFFFF
    if field_id == F_DST_PORT:
        return key.dst_port & 0xFFFF
    if field_id == F_PROTO:
        return key.proto & 0xFF
    if field_id == F_DSCP:
        return key.dscp & 0x3F
    if field_id == F_TCP_FLAGS:
        return key.tcp_flags & 0xFF
    return port_class & 0xFF


# ACTION
@dataclass(frozen=True)
class AclAction:
    deny: int = 0
    redirect: int = 0
    count: int = 0
    qos: int = 0
    target: int = 0  # 18-bit route result

    def encode(self):
        return (
            (self.target & 0x3FFFF)
            | ((self.qos & 0xF) << 18)
            | ((self.count & 1) << 22)
            | ((self.redirect & 1) << 23)
            | ((self.deny & 1) << 24)
        )

    @classmethod
    def decode(cls, value):
        return cls(
            deny=bits(value, 24, 24),
            redirect=bits(value, 23, 23),
            count=bits(value, 22, 22),
            qos=bits(value, 21, 18),
            target=bits(value, 17, 0),
        )


# RULES
@dataclass(frozen=True)
class AclRule:
    """One rule. Prefixes are full-width values of the family (IPv4 32 bits)."""

    family: int
    rule_id: int
    rank: int
    action: AclAction = AclAction()
    src_prefix: int = 0
    src_len: int = 0
    dst_prefix: int = 0
    dst_len: int = 0
    src_port_lo: int = 0
    src_port_hi: int = 0xFFFF
    dst_port_lo: int = 0
    dst_port_hi: int = 0xFFFF
    proto: int = 0
    proto_mask: int = 0
    dscp: int = 0
    dscp_mask: int = 0
    tcp_flags: int = 0
    tcp_flags_mask: int = 0
    port_class: int = 0
    port_class_mask: int = 0
    valid: int = 1
    slot: int = 0  # slot in the row of its leaf, not part of the word

    def matches(self, key, port_class):
        if not self.valid:
            return False
        width = ADDR_BITS[self.family]
        for length, prefix, field_id in (
            (self.src_len, self.src_prefix, F_SRC_ADDR),
            (self.dst_len, self.dst_prefix, F_DST_ADDR),
        ):
            if length:
                # A length above the address width compares every bit
                shift = width - min(length, width)
                if (key_field(key, field_id, port_class) >> shift) != ((prefix & ((1 << width) - 1)) >> shift):
                    return False
        if not self.src_port_lo <= (key.src_port & 0xFFFF) <= self.src_port_hi:
            return False
        if not self.dst_port_lo <= (key.dst_port & 0xFFFF) <= self.dst_port_hi:
            return False
        for value, mask, field_id in (
            (self.proto, self.proto_mask, F_PROTO),
            (self.dscp, self.dscp_mask, F_DSCP),
            (self.tcp_flags, self.tcp_flags_mask, F_TCP_FLAGS),
            (self.port_class, self.port_class_mask, F_PORT_CLASS),
        ):
            if (key_field(key, field_id, port_class) & mask) != (value & mask):
                return False
        return True

    def _common(self):
        # Fields from the source port up, in the order of both formats
        value = 0
        value |= (self.src_port_lo & 0xFFFF) << 0
        value |= (self.src_port_hi & 0xFFFF) << 16
        value |= (self.dst_port_lo & 0xFFFF) << 32
        value |= (self.dst_port_hi & 0xFFFF) << 48
        value |= (self.proto & 0xFF) << 64
        value |= (self.proto_mask & 0xFF) << 72
        value |= (self.dscp & 0x3F) << 80
        value |= (self.dscp_mask & 0x3F) << 86
        value |= (self.tcp_flags & 0xFF) << 92
        value |= (self.tcp_flags_mask & 0xFF) << 100
        value |= (self.port_class & 0xFF) << 108
        value |= (self.port_class_mask & 0xFF) << 116
        value |= (self.rank & 0xFFFF) << 124
        value |= (self.rule_id & 0x3FFF) << 140
        value |= self.action.encode() << 154
        value |= (self.valid & 1) << 179
        return value

    def encode(self):
        """acl_rule4_t (256 bits) or acl_rule6_t (452 bits)."""
        if self.family == FAMILY_IPV4:
            value = (self.src_prefix & 0xFFFFFFFF) | ((self.dst_prefix & 0xFFFFFFFF) << 32)
            value |= (self.src_len & 0x3F) << 64
            value |= (self.dst_len & 0x3F) << 70
            return value | (self._common() << 76)
        mask = (1 << 128) - 1
        value = (self.src_prefix & mask) | ((self.dst_prefix & mask) << 128)
        value |= (self.src_len & 0xFF) << 256
        value |= (self.dst_len & 0xFF) << 264
        return value | (self._common() << 272)

    @classmethod
    def decode(cls, family, value):
        if family == FAMILY_IPV4:
            head = dict(
                src_prefix=bits(value, 31, 0),
                dst_prefix=bits(value, 63, 32),
                src_len=bits(value, 69, 64),
                dst_len=bits(value, 75, 70),
            )
            common = value >> 76
        else:
            head = dict(
                src_prefix=bits(value, 127, 0),
                dst_prefix=bits(value, 255, 128),
                src_len=bits(value, 263, 256),
                dst_len=bits(value, 271, 264),
            )
            common = value >> 272
        return cls(
            family=family,
            src_port_lo=bits(common, 15, 0),
            src_port_hi=bits(common, 31, 16),
            dst_port_lo=bits(common, 47, 32),
            dst_port_hi=bits(common, 63, 48),
            proto=bits(common, 71, 64),
            proto_mask=bits(common, 79, 72),
            dscp=bits(common, 85, 80),
            dscp_mask=bits(common, 91, 86),
            tcp_flags=bits(common, 99, 92),
            tcp_flags_mask=bits(common, 107, 100),
            port_class=bits(common, 115, 108),
            port_class_mask=bits(common, 123, 116),
            rank=bits(common, 139, 124),
            rule_id=bits(common, 153, 140),
            action=AclAction.decode(bits(common, 178, 154)),
            valid=bits(common, 179, 179),
            **head,
        )


def acl_search(rules, key, port_class):
    """The winning rule of a linear search, or None: lowest rank, then lowest rule id, then
    lowest slot. Rules that tie on all three go to the first in the list."""
    best = None
    for rule in rules:
        if rule.matches(key, port_class):
            if best is None or (rule.rank, rule.rule_id, rule.slot) < (best.rank, best.rule_id, best.slot):
                best = rule
    return best


# ROOT AND NODES
@dataclass
class AclRoot:
    valid: int = 1
    family: int = FAMILY_IPV4
    default_action: AclAction = field(default_factory=AclAction)
    node: int = 0

    def encode(self):
        return (
            (self.node & ((1 << 64) - 1))
            | (self.default_action.encode() << 64)
            | ((self.family & 1) << 89)
            | ((self.valid & 1) << 90)
        )

    @classmethod
    def decode(cls, value):
        return cls(
            valid=bits(value, 90, 90),
            family=bits(value, 89, 89),
            default_action=AclAction.decode(bits(value, 88, 64)),
            node=bits(value, 63, 0),
        )


def acl_cut(field_id, offset, width):
    """acl_cut_t: field in 13:11, offset in 10:4, width in 3:0."""
    return (width & 0xF) | ((offset & 0x7F) << 4) | ((field_id & 7) << 11)


def acl_internal(child_base, cuts):
    """acl_internal_t with up to three (field, offset, width) cuts, cut0 first."""
    cuts = list(cuts) + [(0, 0, 0)] * (3 - len(cuts))
    value = NODE_INTERNAL
    for number, (field_id, offset, width) in enumerate(cuts):
        value |= acl_cut(field_id, offset, width) << (2 + 14 * number)
    return value | ((child_base & 0xFFF) << 44)


def acl_leaf(row, slot_mask):
    """acl_leaf_t: row in 12:2, slot mask in 28:13."""
    return NODE_LEAF | ((row & 0x7FF) << 2) | ((slot_mask & 0xFFFF) << 13)


def slot_lane(family, slot):
    """(lane, half) that holds slot s of a row."""
    if family == FAMILY_IPV6:
        return slot, 0
    return slot // 2, slot % 2
