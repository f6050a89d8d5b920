"""Bit layouts of keys, results, commands and completions.

Everything here follows the field tables of the interface specification. Integers are
little-endian on the AXI4-Stream byte lanes, so bit 0 of a beat is bit 0 of its first byte.
"""

import zlib
from dataclasses import dataclass, field, replace

from .consts import (
    FAMILY_IPV4,
    KIND_NEXT_HOP,
    OP_ACL_NODE,
    OP_ACL_ROOT,
    OP_ACL_RULE,
    OP_ACL_SWITCH,
    OP_COUNTER_READ,
    OP_ECMP_GROUP,
    OP_ECMP_MEMBER,
    OP_MEM_INJECT,
    OP_MEM_READ,
    OP_MEM_WRITE,
    OP_NH_WRITE,
    OP_ROUTE_ADD,
    OP_ROUTE_DEL,
    OP_ROUTE_MOD,
    OP_SYNC,
    OPCODE_BEATS,
    OPCODE_NAMES,
    STATUS_NAMES,
)

KEY_BYTES = 64
RESULT_BYTES = 16
BEAT_BYTES = 16
MASK32 = (1 << 32) - 1
MASK128 = (1 << 128) - 1


def bits(value, high, low):
    """value[high:low] as an integer."""
    return (value >> low) & ((1 << (high - low + 1)) - 1)


# KEYS
@dataclass
class Key:
    """One lookup key. Addresses are 128-bit fields, IPv4 in bits 31:0."""

    tag: int = 0
    ingress_class: int = 0
    family: int = FAMILY_IPV4
    vrf: int = 0
    pkt_len: int = 64
    src_addr: int = 0
    dst_addr: int = 0
    proto: int = 6
    src_port: int = 0
    dst_port: int = 0
    dscp: int = 0
    tcp_flags: int = 0

    def encode(self):
        """The 512-bit key beat as an integer."""
        value = self.tag & 0xFFFF
        value |= (self.ingress_class & 0x3F) << 16
        value |= (self.family & 1) << 22
        value |= (self.vrf & 0xFF) << 24
        value |= (self.pkt_len & 0xFFFF) << 32
        value |= (self.src_addr & MASK128) << 48
        value |= (self.dst_addr & MASK128) << 176
        value |= (self.proto & 0xFF) << 304
        value |= (self.src_port & 0xFFFF) << 312
        value |= (self.dst_port & 0xFFFF) << 328
        value |= (self.dscp & 0x3F) << 344
        value |= (self.tcp_flags & 0xFF) << 350
        return value

    def to_bytes(self):
        return self.encode().to_bytes(KEY_BYTES, "little")

    @classmethod
    def decode(cls, value):
        return cls(
            tag=bits(value, 15, 0),
            ingress_class=bits(value, 21, 16),
            family=bits(value, 22, 22),
            vrf=bits(value, 31, 24),
            pkt_len=bits(value, 47, 32),
            src_addr=bits(value, 175, 48),
            dst_addr=bits(value, 303, 176),
            proto=bits(value, 311, 304),
            src_port=bits(value, 327, 312),
            dst_port=bits(value, 343, 328),
            dscp=bits(value, 349, 344),
            tcp_flags=bits(value, 357, 350),
        )

    def lookup_addr(self):
        """Destination address as the lookup sees it (upper bits dropped for IPv4)."""
        if self.family == FAMILY_IPV4:
            return self.dst_addr & MASK32
        return self.dst_addr & MASK128


def flow_hash(key):
    """zlib CRC-32 over the 5-tuple bytes, most significant byte first."""
    if key.family == FAMILY_IPV4:
        data = (key.src_addr & MASK32).to_bytes(4, "big") + (key.dst_addr & MASK32).to_bytes(4, "big")
    else:
        data = (key.src_addr & MASK128).to_bytes(16, "big") + (key.dst_addr & MASK128).to_bytes(16, "big")
    data += bytes([key.proto & 0xFF])
    data += (key.src_port & 0xFFFF).to_bytes(2, "big") + (key.dst_port & 0xFFFF).to_bytes(2, "big")
    return zlib.crc32(data) & MASK32


# RESULTS
@dataclass
class Result:
    """One result beat, decoded."""

    tag: int = 0
    status: int = 0
    source: int = 0
    next_hop: int = 0
    egress_port: int = 0
    rewrite_idx: int = 0
    drop: int = 0
    punt: int = 0
    acl_hit: int = 0
    acl_count: int = 0
    qos: int = 0
    rule_id: int = 0
    flow_hash: int = 0
    match_len: int = 0
    reserved: int = 0  # bits 23 and 87:86 packed as {87:86, 23}

    def encode(self):
        value = self.tag & 0xFFFF
        value |= (self.status & 0xF) << 16
        value |= (self.source & 0x7) << 20
        value |= (self.reserved & 1) << 23
        value |= (self.next_hop & 0xFFFF) << 24
        value |= (self.egress_port & 0xFF) << 40
        value |= (self.rewrite_idx & 0xFFFF) << 48
        value |= (self.drop & 1) << 64
        value |= (self.punt & 1) << 65
        value |= (self.acl_hit & 1) << 66
        value |= (self.acl_count & 1) << 67
        value |= (self.qos & 0xF) << 68
        value |= (self.rule_id & 0x3FFF) << 72
        value |= ((self.reserved >> 1) & 3) << 86
        value |= (self.flow_hash & MASK32) << 88
        value |= (self.match_len & 0xFF) << 120
        return value

    @classmethod
    def decode(cls, value):
        """Decode a 128-bit result beat given as an integer or 16 bytes."""
        if isinstance(value, (bytes, bytearray)):
            value = int.from_bytes(value, "little")
        return cls(
            tag=bits(value, 15, 0),
            status=bits(value, 19, 16),
            source=bits(value, 22, 20),
            next_hop=bits(value, 39, 24),
            egress_port=bits(value, 47, 40),
            rewrite_idx=bits(value, 63, 48),
            drop=bits(value, 64, 64),
            punt=bits(value, 65, 65),
            acl_hit=bits(value, 66, 66),
            acl_count=bits(value, 67, 67),
            qos=bits(value, 71, 68),
            rule_id=bits(value, 85, 72),
            flow_hash=bits(value, 119, 88),
            match_len=bits(value, 127, 120),
            reserved=bits(value, 23, 23) | (bits(value, 87, 86) << 1),
        )

    def differences(self, other, ignore=()):
        """Names of the fields that differ from other, leaving out those in ignore."""
        names = []
        for name in self.__dataclass_fields__:
            if name in ignore:
                continue
            if getattr(self, name) != getattr(other, name):
                names.append(name)
        return names


# TABLE ENTRIES
def next_hop_entry(egress_port=0, rewrite_idx=0, drop=0, punt=0):
    """32-bit next-hop entry."""
    return (egress_port & 0xFF) | ((rewrite_idx & 0xFFFF) << 8) | ((drop & 1) << 24) | ((punt & 1) << 25)


def ecmp_group_entry(slot_base, slot_count):
    """32-bit ECMP group entry."""
    return (slot_base & 0xFFFF) | ((slot_count & 0x1FFF) << 16)


def route_result(kind, index):
    """18-bit route result: kind in 17:16, index in 15:0."""
    return ((kind & 3) << 16) | (index & 0xFFFF)


# COMMANDS
@dataclass
class Command:
    """A command as sent on s_cmd_axis.

    payload is the payload P (header bits 127:32 followed by the later beats). beats is
    the header's beats field, and frame_beats the number of beats actually sent, the last
    one with tlast. Both default to the opcode's fixed count. info holds what the builder
    was asked for, for messages and for the model.
    """

    opcode: int
    tag: int = 0
    payload: int = 0
    beats: int = None
    frame_beats: int = None
    reserved_header: int = 0  # header bits 15:12
    info: dict = field(default_factory=dict)

    def __post_init__(self):
        fixed = OPCODE_BEATS.get(self.opcode, 1)
        if self.beats is None:
            self.beats = fixed
        if self.frame_beats is None:
            self.frame_beats = fixed

    def beat_values(self):
        """The 128-bit beats as integers, header first."""
        whole = (self.opcode & 0xFF) | ((self.beats & 0xF) << 8) | ((self.reserved_header & 0xF) << 12)
        whole |= (self.tag & 0xFFFF) << 16
        whole |= self.payload << 32
        return [(whole >> (128 * n)) & MASK128 for n in range(self.frame_beats)]

    def to_bytes(self):
        """Frame bytes for an AxiStreamSource (tlast falls on the last beat)."""
        return b"".join(beat.to_bytes(BEAT_BYTES, "little") for beat in self.beat_values())

    @property
    def name(self):
        return OPCODE_NAMES.get(self.opcode, f"0x{self.opcode:02x}")

    def __str__(self):
        details = " ".join(f"{k}={v}" for k, v in self.info.items())
        return f"{self.name} tag={self.tag} beats={self.beats}/{self.frame_beats} {details}".strip()


def _route_payload(family, vrf, length, prefix, result):
    return (
        (length & 0xFF)
        | ((family & 1) << 8)
        | ((vrf & 0xFF) << 16)
        | ((result & 0x3FFFF) << 24)
        | ((prefix & MASK128) << 96)
    )


def route_add(vrf, family, length, prefix, kind=KIND_NEXT_HOP, index=0, tag=0):
    """ROUTE_ADD of prefix/length in (vrf, family) to a next hop (kind 0) or group (kind 1)."""
    result = route_result(kind, index)
    return Command(
        OP_ROUTE_ADD,
        tag,
        _route_payload(family, vrf, length, prefix, result),
        info=dict(vrf=vrf, family=family, length=length, prefix=prefix, result=result),
    )


def route_del(vrf, family, length, prefix, tag=0, result=0):
    """ROUTE_DEL of prefix/length in (vrf, family). result lands in the ignored field."""
    return Command(
        OP_ROUTE_DEL,
        tag,
        _route_payload(family, vrf, length, prefix, result),
        info=dict(vrf=vrf, family=family, length=length, prefix=prefix, result=result),
    )


def route_mod(vrf, family, length, prefix, kind=KIND_NEXT_HOP, index=0, tag=0):
    """ROUTE_MOD giving prefix/length a new route result."""
    result = route_result(kind, index)
    return Command(
        OP_ROUTE_MOD,
        tag,
        _route_payload(family, vrf, length, prefix, result),
        info=dict(vrf=vrf, family=family, length=length, prefix=prefix, result=result),
    )


def route_raw(opcode, vrf, family, length, prefix, result, tag=0):
    """A ROUTE_* command with a raw 18-bit route result, for invalid kinds."""
    return Command(
        opcode,
        tag,
        _route_payload(family, vrf, length, prefix, result),
        info=dict(vrf=vrf, family=family, length=length, prefix=prefix, result=result),
    )


def nh_write(index, entry, tag=0):
    """NH_WRITE of a 32-bit next-hop entry (see next_hop_entry)."""
    return Command(OP_NH_WRITE, tag, (index & 0xFFFF) | ((entry & MASK32) << 16), info=dict(index=index, entry=entry))


def ecmp_group(index, slot_base, slot_count, tag=0):
    """ECMP_GROUP writing group index."""
    entry = ecmp_group_entry(slot_base, slot_count)
    return Command(
        OP_ECMP_GROUP,
        tag,
        (index & 0xFFFF) | (entry << 16),
        info=dict(index=index, slot_base=slot_base, slot_count=slot_count),
    )


def ecmp_group_raw(index, entry, tag=0):
    """ECMP_GROUP with a raw 32-bit entry."""
    return Command(OP_ECMP_GROUP, tag, (index & 0xFFFF) | ((entry & MASK32) << 16), info=dict(index=index, entry=entry))


def ecmp_member(slot, next_hop, tag=0):
    """ECMP_MEMBER writing the next-hop index of one member slot."""
    return Command(
        OP_ECMP_MEMBER,
        tag,
        (slot & 0xFFFF) | ((next_hop & 0xFFFF) << 16),
        info=dict(slot=slot, next_hop=next_hop),
    )


def mem_read(mem, addr, tag=0):
    """MEM_READ of one word."""
    return Command(OP_MEM_READ, tag, (mem & 0x3F) | ((addr & 0xFFFFFF) << 8), info=dict(mem=mem, addr=addr))


def mem_write(mem, addr, data, check=0, encode=True, tag=0):
    """MEM_WRITE of one word, with the check bits computed by the block when encode is set."""
    payload = (mem & 0x3F) | ((addr & 0xFFFFFF) << 8) | ((check & 0xFFFF) << 32) | ((1 if encode else 0) << 48)
    payload |= (data & ((1 << 512) - 1)) << 96
    return Command(
        OP_MEM_WRITE,
        tag,
        payload,
        info=dict(mem=mem, addr=addr, data=data, check=check, encode=int(bool(encode))),
    )


def mem_inject(mem, addr, bit_a, bit_b=None, tag=0):
    """MEM_INJECT of one bit, or of two when bit_b is given."""
    two = bit_b is not None
    payload = (mem & 0x3F) | ((addr & 0xFFFFFF) << 8) | ((bit_a & 0x3FF) << 32)
    payload |= (int(two) << 47) | (((bit_b or 0) & 0x3FF) << 48)
    return Command(OP_MEM_INJECT, tag, payload, info=dict(mem=mem, addr=addr, bit_a=bit_a, bit_b=bit_b))


def sync(tag=0):
    """SYNC barrier."""
    return Command(OP_SYNC, tag)


def unbuilt(opcode, tag=0, payload=0):
    """One of the opcodes that are not built yet, with its fixed beat count."""
    assert opcode in (OP_ACL_NODE, OP_ACL_RULE, OP_ACL_ROOT, OP_ACL_SWITCH, OP_COUNTER_READ, OP_MEM_INJECT)
    return Command(opcode, tag, payload)


def malformed(command, beats=None, frame_beats=None, opcode=None):
    """A copy of command with a wrong beats field, frame length or opcode."""
    copy = replace(command, info=dict(command.info))
    if beats is not None:
        copy.beats = beats
    if frame_beats is not None:
        copy.frame_beats = frame_beats
    if opcode is not None:
        copy.opcode = opcode
    copy.info["malformed"] = True
    return copy


# COMPLETIONS
@dataclass
class Completion:
    """One completion, decoded. extra holds the data of beats 1 to 4 of a MEM_READ."""

    opcode: int
    beats: int
    tag: int
    status: int
    commit_point: int
    data: int
    reserved: int
    frame_beats: int
    extra: int = 0

    @classmethod
    def decode(cls, frame):
        """Decode a completion frame given as bytes or as a list of 128-bit integers."""
        if isinstance(frame, (bytes, bytearray)):
            count = len(frame) // BEAT_BYTES
            beats = [int.from_bytes(frame[BEAT_BYTES * n : BEAT_BYTES * (n + 1)], "little") for n in range(count)]
        else:
            beats = list(frame)
        header = beats[0]
        extra = 0
        for n, beat in enumerate(beats[1:]):
            extra |= beat << (128 * n)
        return cls(
            opcode=bits(header, 7, 0),
            beats=bits(header, 11, 8),
            tag=bits(header, 31, 16),
            status=bits(header, 39, 32),
            commit_point=bits(header, 95, 64),
            data=bits(header, 127, 96),
            reserved=bits(header, 15, 12) | (bits(header, 63, 40) << 4),
            frame_beats=len(beats),
            extra=extra,
        )

    @property
    def status_name(self):
        return STATUS_NAMES.get(self.status, str(self.status))

    def mem_read_fields(self):
        """MEM_READ data word: (check bits, syndrome, corrected, uncorrectable)."""
        return (bits(self.data, 15, 0), bits(self.data, 27, 16), bits(self.data, 28, 28), bits(self.data, 29, 29))


# PROFILES
def profile_word(vrf=0, vrf_override=0, route_enable=1, port_class=0):
    """32-bit PROFILE register value (ACL fields left at 0)."""
    return (vrf & 0xFF) | ((vrf_override & 1) << 8) | ((route_enable & 1) << 9) | ((port_class & 0xFF) << 24)

