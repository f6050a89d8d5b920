import zlib

import cocotb

from builder import Route, TableLoader, random_next_hop
from env import UaruEnv
from review_support import ipv4, key_to
from uaru_model import Key, ecmp_group, next_hop_entry, profile_word, route_del
from uaru_model.acl import F_DST_ADDR, AclAction, AclRoot, AclRule, acl_internal, acl_leaf, slot_lane
from uaru_model.codec import acl_node, acl_root, acl_rule, route_result
from uaru_model.consts import (
    FAMILY_IPV4,
    FAMILY_IPV6,
    KIND_ECMP,
    KIND_NEXT_HOP,
    RES_BYPASS,
    RES_DENY,
    RES_FORWARD,
    RES_LOOKUP_ERROR,
    RES_NO_ROUTE,
    SIZES,
    SRC_DEFAULT,
    SRC_HOST,
    SRC_LONG_PREFIX,
    SRC_NONE,
    SRC_REDIRECT,
    SRC_TRIE,
)

KEYS_PER_CASE = 12
NEXT_HOP_LAST = SIZES["small"]["next_hop"] - 1
MEMBER_DEPTH = SIZES["small"]["ecmp_member"]
GROUP_LAST = SIZES["small"]["ecmp_group"] - 1
ZERO_NEXT_HOP = dict(next_hop=0, egress_port=0, rewrite_idx=0, drop=0, punt=0)
NO_ACL = dict(acl_hit=0, acl_count=0, qos=0, rule_id=0)


# SETUP
async def setup(dut, seed, next_hops=16):
    """Reset, init and random next hops 1 to next_hops, with index 0 and the last index set to
    extreme entries."""
    env = UaruEnv(dut, size="small", seed=seed)
    await env.start()
    loader = TableLoader(env)
    entries = {index: random_next_hop(env.rng) for index in range(1, next_hops + 1)}
    entries[0] = next_hop_entry(egress_port=0xFF, rewrite_idx=0xFFFF, drop=1, punt=0)
    entries[NEXT_HOP_LAST] = next_hop_entry(egress_port=0, rewrite_idx=0, drop=0, punt=1)
    await loader.next_hops(entries)
    return env, loader, entries


async def send_and_check(env, keys):
    """Send keys, wait for every result and return their records, each checked by the model."""
    first = env.sb.keys_accepted + env.keys_queued()
    env.send_keys(keys)
    await env.drain()
    records = [record for record in env.sb.records if record.number is not None and record.number >= first]
    assert len(records) == len(keys) and all(record.checked for record in records), "results left unchecked"
    if env.sb.errors:
        raise AssertionError(f"{len(env.sb.errors)} scoreboard errors, first: {env.sb.errors[0]}")
    return records


async def check_shuffled(env, rng, keys, wants, label):
    """Send keys in a shuffled order, each checked by the model and against its expected fields
    in wants. Returns the records in the order sent."""
    order = list(range(len(keys)))
    rng.shuffle(order)
    records = await send_and_check(env, [keys[n] for n in order])
    check_all(records, [wants[n] for n in order], label)
    return records


async def finish(env):
    await env.drain()
    await env.check_counters()
    env.finish()


def spec_flow_hash(key):
    """CRC-32 of the 5-tuple, assembled here from the key fields."""
    width = 4 if key.family == FAMILY_IPV4 else 16
    mask = (1 << (8 * width)) - 1
    data = (key.src_addr & mask).to_bytes(width, "big") + (key.dst_addr & mask).to_bytes(width, "big")
    data += bytes([key.proto]) + key.src_port.to_bytes(2, "big") + key.dst_port.to_bytes(2, "big")
    return zlib.crc32(data)


def next_hop_fields(entries, index):
    entry = entries[index]
    return dict(
        next_hop=index,
        egress_port=entry & 0xFF,
        rewrite_idx=(entry >> 8) & 0xFFFF,
        drop=(entry >> 24) & 1,
        punt=(entry >> 25) & 1,
    )


def mismatches(record, want):
    """Fields of the result that differ from want, plus tag, flow hash and reserved bits."""
    result, key = record.result, record.key
    full = dict(want, tag=key.tag, flow_hash=spec_flow_hash(key), reserved=0)
    wrong = [f"{name} {getattr(result, name)} expected {value}" for name, value in full.items() if getattr(result, name) != value]
    if not wrong:
        return []
    return [f"key {record.number} (class {key.ingress_class}, vrf {key.vrf}, dst {key.dst_addr:#x}): " + ", ".join(wrong)]


def check_all(records, wants, label):
    errors = []
    for record, want in zip(records, wants):
        errors += mismatches(record, want)
    assert not errors, f"{label}: {len(errors)} results differ from the specification, first {errors[:3]}"


def key_in(rng, family, vrf, prefix, length, ingress_class=0):
    width = 32 if family == FAMILY_IPV4 else 128
    address = prefix | (rng.getrandbits(width - length) if length < width else 0)
    return key_to(rng.getrandbits(16), vrf, family, address, rng, ingress_class)


def forward(entries, index, source, length):
    return dict(status=RES_FORWARD, source=source, match_len=length, **next_hop_fields(entries, index), **NO_ACL)


def no_route(source=SRC_NONE, length=0):
    return dict(status=RES_NO_ROUTE, source=source, match_len=length, **ZERO_NEXT_HOP, **NO_ACL)


# ECMP SLOT BOUNDARIES
class HashAim:
    """IPv4 keys with a chosen flow_hash[15:0], found through the linearity of CRC-32 over
    messages of one length: changing the source port XORs a fixed pattern into the hash."""

    def __init__(self):
        zero = bytes(13)
        base = zlib.crc32(zero)
        self.ports = {}
        for port in range(1 << 16):
            message = bytes(9) + port.to_bytes(2, "big") + bytes(2)
            delta = zlib.crc32(message) ^ base
            self.ports.setdefault(delta & 0xFFFF, []).append(port)

    def key(self, rng, tag, vrf, dst, target, ingress_class=0):
        """A key to dst whose flow hash has target in bits 15:0, or None."""
        for _ in range(64):
            key = Key(
                tag=tag & 0xFFFF,
                ingress_class=ingress_class,
                family=FAMILY_IPV4,
                vrf=vrf,
                pkt_len=rng.randint(64, 1500),
                src_addr=rng.getrandbits(32),
                dst_addr=dst,
                proto=17,
                src_port=0,
                dst_port=rng.getrandbits(16),
            )
            start = spec_flow_hash(key) & 0xFFFF
            ports = self.ports.get(start ^ target)
            if ports:
                key.src_port = rng.choice(ports)
                assert spec_flow_hash(key) & 0xFFFF == target
                return key
        return None


def slot_targets(count, inner):
    """Hash values at the first and last slot and on both sides of the boundaries of the
    slots in inner."""
    targets = {0, 0xFFFF}
    for slot in inner:
        edge = -(-slot * 65536 // count)
        targets |= {edge - 1, edge}
    return sorted(targets)


# (group, slot_base, members) from the first slot on
ECMP_GROUPS = [
    (0, 0, [NEXT_HOP_LAST]),
    (1, 1, [3, 4]),
    (2, 3, [5, 6, 7]),
    (3, 6, [1, 2, 3, 4, 5, 6, 7]),
    (4, 13, [8] * 63 + [9]),
    (5, 77, [n % 16 for n in range(100)]),
    (GROUP_LAST, MEMBER_DEPTH - 1000, [(3 * n) % 17 for n in range(1000)]),
]


@cocotb.test()
async def results_ecmp_slot_boundaries(dut):
    """Keys whose flow_hash[15:0] sits at 0, 0xFFFF and both sides of slot boundaries, in groups
    of 1, 2, 3, 7, 64 (weights 63 and 1), 100 and 1,000 slots, the last one ending at the last
    member slot and named by the last group index. Each key must take the member slot
    slot_base + ((flow_hash[15:0] * slot_count) >> 16), and a key with the same bits 15:0 but
    other bits 31:16 the same slot."""
    env, loader, entries = await setup(dut, seed=5801)
    rng = env.rng
    await loader.groups({group: members for group, _, members in ECMP_GROUPS}, {group: base for group, base, _ in ECMP_GROUPS})
    await loader.routes([Route(0, FAMILY_IPV4, 16, ipv4(10, group & 0xFF, 0, 0), KIND_ECMP, group) for group, _, _ in ECMP_GROUPS])
    aim = HashAim()

    keys, wants = [], []
    for group, base, members in ECMP_GROUPS:
        count = len(members)
        inner = range(1, count) if count <= 7 else (1, count // 2, count - 1)
        for target in slot_targets(count, inner):
            for _ in range(2):
                dst = ipv4(10, group & 0xFF, rng.getrandbits(8), rng.getrandbits(8))
                key = aim.key(rng, len(keys), 0, dst, target)
                assert key is not None, f"no key found for flow hash bits {target:#06x}"
                member = members[(target * count) >> 16]
                keys.append(key)
                wants.append(forward(entries, member, SRC_TRIE, 16))
    highs = {}
    for key in keys:
        highs.setdefault(spec_flow_hash(key) & 0xFFFF, set()).add(spec_flow_hash(key) >> 16)
    assert sum(len(values) > 1 for values in highs.values()) > len(highs) // 2, "too few pairs differ in hash bits 31:16"

    await check_shuffled(env, rng, keys, wants, "ECMP slot boundaries")
    await finish(env)


# VRFS AND FAMILIES
CLASS_TO_255, CLASS_TO_0, CLASS_TO_254 = 62, 63, 1
V6_TEN = 0x0A << 120  # an IPv6 /8 with the top bits of IPv4 10/8
V6_DOC = 0x2001_0DB8 << 96


@cocotb.test()
async def results_vrf_family_isolation(dut):
    """Routes of one VRF and family serve only keys of that VRF and family, at VRFs 0, 1, 254
    and 255, with an IPv6 /8 whose top bits equal an IPv4 /8, and profiles of classes 1, 62
    and 63 that override the VRF. Next hops 0 and the last index carry extreme entries."""
    env, loader, entries = await setup(dut, seed=5802)
    rng = env.rng
    routes = [
        Route(0, FAMILY_IPV4, 8, ipv4(10, 0, 0, 0), KIND_NEXT_HOP, 0),
        Route(1, FAMILY_IPV6, 8, V6_TEN, KIND_NEXT_HOP, 2),
        Route(254, FAMILY_IPV4, 0, 0, KIND_NEXT_HOP, 3),
        Route(255, FAMILY_IPV4, 8, ipv4(10, 0, 0, 0), KIND_NEXT_HOP, NEXT_HOP_LAST),
        Route(255, FAMILY_IPV4, 16, ipv4(10, 1, 0, 0), KIND_NEXT_HOP, 1),
        Route(255, FAMILY_IPV6, 0, 0, KIND_NEXT_HOP, 4),
        Route(255, FAMILY_IPV6, 8, V6_TEN, KIND_NEXT_HOP, 5),
    ]
    await loader.routes(routes)
    await env.set_profile(CLASS_TO_255, profile_word(vrf=255, vrf_override=1))
    await env.set_profile(CLASS_TO_0, profile_word(vrf=0, vrf_override=1))
    await env.set_profile(CLASS_TO_254, profile_word(vrf=254, vrf_override=1))

    # (class, key VRF, family, prefix, length) and the outcome by the specification
    ten_two = ipv4(10, 2, 0, 0)
    cases = [
        ((0, 0, FAMILY_IPV4, ipv4(10, 0, 0, 0), 8), forward(entries, 0, SRC_TRIE, 8)),
        ((0, 0, FAMILY_IPV4, ipv4(11, 0, 0, 0), 8), no_route()),
        ((0, 0, FAMILY_IPV6, V6_TEN, 8), no_route()),
        ((0, 1, FAMILY_IPV4, ipv4(10, 0, 0, 0), 8), no_route()),
        ((0, 1, FAMILY_IPV6, V6_TEN, 8), forward(entries, 2, SRC_TRIE, 8)),
        ((0, 2, FAMILY_IPV4, ipv4(10, 1, 0, 0), 16), no_route()),
        ((0, 254, FAMILY_IPV4, ipv4(11, 0, 0, 0), 8), forward(entries, 3, SRC_DEFAULT, 0)),
        ((0, 254, FAMILY_IPV6, V6_DOC, 32), no_route()),
        ((0, 255, FAMILY_IPV4, ten_two, 16), forward(entries, NEXT_HOP_LAST, SRC_TRIE, 8)),
        ((0, 255, FAMILY_IPV4, ipv4(10, 1, 0, 0), 16), forward(entries, 1, SRC_TRIE, 16)),
        ((0, 255, FAMILY_IPV4, ipv4(11, 0, 0, 0), 8), no_route()),
        ((0, 255, FAMILY_IPV6, V6_TEN, 8), forward(entries, 5, SRC_TRIE, 8)),
        ((0, 255, FAMILY_IPV6, V6_DOC, 32), forward(entries, 4, SRC_DEFAULT, 0)),
        ((CLASS_TO_255, 0, FAMILY_IPV4, ipv4(10, 1, 0, 0), 16), forward(entries, 1, SRC_TRIE, 16)),
        ((CLASS_TO_255, 7, FAMILY_IPV6, V6_DOC, 32), forward(entries, 4, SRC_DEFAULT, 0)),
        ((CLASS_TO_0, 255, FAMILY_IPV4, ipv4(10, 1, 0, 0), 16), forward(entries, 0, SRC_TRIE, 8)),
        ((CLASS_TO_0, 255, FAMILY_IPV6, V6_TEN, 8), no_route()),
        ((CLASS_TO_254, 255, FAMILY_IPV4, ipv4(10, 1, 0, 0), 16), forward(entries, 3, SRC_DEFAULT, 0)),
        ((CLASS_TO_254, 0, FAMILY_IPV4, ipv4(10, 0, 0, 0), 8), forward(entries, 3, SRC_DEFAULT, 0)),
    ]
    keys, wants = [], []
    for (ingress_class, vrf, family, prefix, length), want in cases:
        for _ in range(KEYS_PER_CASE):
            key = key_in(rng, family, vrf, prefix, length, ingress_class)
            if family == FAMILY_IPV4 and rng.random() < 0.3:
                key.dst_addr |= rng.getrandbits(96) << 32
            keys.append(key)
            wants.append(want)
    await check_shuffled(env, rng, keys, wants, "VRF and family isolation")
    await finish(env)


# PREFIX LENGTHS AND PRECEDENCE
PRECEDENCE_VRF = 9
ANCHOR4 = ipv4(172, 20, 99, 77)
ANCHOR6 = 0x2A00_1450_4001_0809_0000_0000_0000_200E
NESTED = {
    FAMILY_IPV4: [(0, 1), (1, 2), (24, 3), (31, 4), (32, 5)],
    FAMILY_IPV6: [(0, 6), (1, 7), (64, 8), (65, 9), (127, 10), (128, 11)],
}


def spec_source(family, length):
    width = 32 if family == FAMILY_IPV4 else 128
    if length == 0:
        return SRC_DEFAULT
    if length == width:
        return SRC_HOST
    if family == FAMILY_IPV6 and length > 64:
        return SRC_LONG_PREFIX
    return SRC_TRIE


def spec_route(present, family, address):
    """(length, next hop) of the longest present route covering address, or None."""
    width = 32 if family == FAMILY_IPV4 else 128
    anchor = ANCHOR4 if family == FAMILY_IPV4 else ANCHOR6
    best = None
    for length, hop in present[family]:
        covers = length == 0 or address >> (width - length) == anchor >> (width - length)
        if covers and (best is None or length > best[0]):
            best = (length, hop)
    return best


@cocotb.test()
async def results_prefix_precedence(dut):
    """Nested routes on one address, IPv4 /0, /1, /24, /31 and /32 and IPv6 /0, /1, /64, /65,
    /127 and /128, deleted longest first. Keys at the address and just outside each length must
    get the longest present route, with the source of its table and its length as match_len, and
    NO_ROUTE once the /0 route is gone."""
    env, loader, entries = await setup(dut, seed=5803)
    rng = env.rng
    present = {family: list(routes) for family, routes in NESTED.items()}
    routes = []
    for family, nested in NESTED.items():
        width = 32 if family == FAMILY_IPV4 else 128
        anchor = ANCHOR4 if family == FAMILY_IPV4 else ANCHOR6
        for length, hop in nested:
            prefix = (anchor >> (width - length)) << (width - length) if length else 0
            routes.append(Route(PRECEDENCE_VRF, family, length, prefix, KIND_NEXT_HOP, hop))
    await loader.routes(routes)

    def probe_keys():
        keys, wants = [], []
        for family, nested in NESTED.items():
            width = 32 if family == FAMILY_IPV4 else 128
            anchor = ANCHOR4 if family == FAMILY_IPV4 else ANCHOR6
            # The address itself and the address with the bit just below each length flipped
            addresses = [anchor] + [anchor ^ (1 << (width - length)) for length, _ in nested if length]
            for address in addresses:
                for _ in range(3):
                    keys.append(key_to(rng.getrandbits(16), PRECEDENCE_VRF, family, address, rng))
                    match = spec_route(present, family, address)
                    if match is None:
                        wants.append(no_route())
                    else:
                        wants.append(forward(entries, match[1], spec_source(family, match[0]), match[0]))
        return keys, wants

    steps = 0
    while True:
        keys, wants = probe_keys()
        records = await send_and_check(env, keys)
        check_all(records, wants, f"precedence after {steps} deletes")
        if not present[FAMILY_IPV4] and not present[FAMILY_IPV6]:
            break
        commands = []
        for family in (FAMILY_IPV4, FAMILY_IPV6):
            if present[family]:
                length, _ = present[family].pop()
                route = next(r for r in routes if r.family == family and r.length == length)
                commands.append(route_del(route.vrf, family, length, route.prefix))
        await loader.run(commands)
        steps += 1
    await finish(env)


# EMPTY GROUPS, BYPASS AND THE FLOW HASH
EMPTY_GROUP = 3
EMPTY_VRF = 3
CLASS_BYPASS = 5
HOST4 = ipv4(10, 3, 3, 3)
HOST6 = V6_DOC | 0x3333


@cocotb.test()
async def results_status_fields(dut):
    """An empty group reached by a /0, a trie, an IPv4 host and an IPv6 host route gives
    NO_ROUTE with the route's source and length and zero next-hop fields. A bypassed class, a
    VRF without routes and keys with extreme 5-tuple fields must give their statuses with zero
    next-hop fields and match_len 0, and every result must carry the key's tag and the CRC-32 of
    its 5-tuple, IPv4 address bits 127:32 left out."""
    env, loader, entries = await setup(dut, seed=5804)
    rng = env.rng
    await loader.run([ecmp_group(EMPTY_GROUP, MEMBER_DEPTH - 1, 0)])
    routes = [
        Route(EMPTY_VRF, FAMILY_IPV4, 0, 0, KIND_ECMP, EMPTY_GROUP),
        Route(EMPTY_VRF, FAMILY_IPV4, 16, ipv4(10, 3, 0, 0), KIND_ECMP, EMPTY_GROUP),
        Route(EMPTY_VRF, FAMILY_IPV4, 32, HOST4, KIND_ECMP, EMPTY_GROUP),
        Route(EMPTY_VRF, FAMILY_IPV6, 128, HOST6, KIND_ECMP, EMPTY_GROUP),
        Route(EMPTY_VRF, FAMILY_IPV6, 32, V6_DOC, KIND_NEXT_HOP, 6),
    ]
    await loader.routes(routes)
    await env.set_profile(CLASS_BYPASS, profile_word(route_enable=0))

    cases = [
        ((0, EMPTY_VRF, FAMILY_IPV4, ipv4(11, 0, 0, 0), 8), no_route(SRC_DEFAULT, 0)),
        ((0, EMPTY_VRF, FAMILY_IPV4, ipv4(10, 3, 4, 0), 24), no_route(SRC_TRIE, 16)),
        ((0, EMPTY_VRF, FAMILY_IPV4, HOST4, 32), no_route(SRC_HOST, 32)),
        ((0, EMPTY_VRF, FAMILY_IPV6, HOST6, 128), no_route(SRC_HOST, 128)),
        ((0, EMPTY_VRF, FAMILY_IPV6, V6_DOC | (1 << 64), 64), forward(entries, 6, SRC_TRIE, 32)),
        ((0, 4, FAMILY_IPV4, HOST4, 32), no_route()),
        ((0, 4, FAMILY_IPV6, HOST6, 128), no_route()),
        ((CLASS_BYPASS, EMPTY_VRF, FAMILY_IPV4, HOST4, 32), dict(status=RES_BYPASS, source=SRC_NONE, match_len=0, **ZERO_NEXT_HOP)),
        ((CLASS_BYPASS, EMPTY_VRF, FAMILY_IPV6, V6_DOC, 32), dict(status=RES_BYPASS, source=SRC_NONE, match_len=0, **ZERO_NEXT_HOP)),
    ]
    keys, wants = [], []
    for (ingress_class, vrf, family, prefix, length), want in cases:
        for number in range(KEYS_PER_CASE):
            key = key_in(rng, family, vrf, prefix, length, ingress_class)
            width = 32 if family == FAMILY_IPV4 else 128
            # Extreme 5-tuple fields on some keys, junk above bit 31 of IPv4 addresses on others
            if number % 4 == 0:
                key.src_addr, key.proto, key.src_port, key.dst_port = (1 << width) - 1, 0xFF, 0xFFFF, 0xFFFF
            elif number % 4 == 1:
                key.src_addr, key.proto, key.src_port, key.dst_port = 0, 0, 0, 0
            elif family == FAMILY_IPV4:
                key.src_addr |= rng.getrandbits(96) << 32
                key.dst_addr |= rng.getrandbits(96) << 32
            keys.append(key)
            wants.append(dict(want, **NO_ACL))
    await check_shuffled(env, rng, keys, wants, "status fields")
    await finish(env)


# ACL PRIORITY ACROSS THE FULL FIELD WIDTHS
ACL4_TABLE, ACL6_TABLE = 10, 11
CLASS_PRIORITY = 2
PRIORITY_ROWS = {FAMILY_IPV4: 10, FAMILY_IPV6: 20}

# Per family and region: {slot: (rank, rule id, qos, count, valid)}, and the winning slot or None.
# Each region puts the winner in a higher slot than a rule that a narrower compare would pick.
PRIORITY_REGIONS = {
    FAMILY_IPV4: [
        ({0: (0x8000, 1, 1, 0, 1), 1: (0x7FFF, 2, 2, 0, 1), 2: (0xFFFF, 0, 3, 0, 1)}, 1),
        ({0: (0xFFFF, 3, 4, 1, 1), 5: (0xFFFE, 4, 5, 1, 1)}, 5),
        ({0: (0x1234, 0x2000, 6, 0, 1), 3: (0x1234, 0x1FFF, 7, 0, 1), 6: (0x1234, 0x3FFF, 8, 0, 1)}, 3),
        ({0: (0, 0, 9, 0, 0), 1: (0, 0x3FFF, 10, 0, 1), 4: (0, 0x3FFE, 11, 0, 1), 7: (1, 5, 12, 0, 1)}, 4),
    ],
    FAMILY_IPV6: [
        ({0: (0xFFFF, 9, 1, 0, 1), 7: (0, 0x3FFF, 2, 0, 1)}, 7),
        ({2: (0x8000, 0x2001, 3, 0, 1), 5: (0x8000, 0x2000, 4, 0, 1), 6: (0x8001, 1, 5, 1, 1)}, 5),
        ({}, None),
        ({4: (0x7FFF, 0x100, 6, 0, 0)}, None),
    ],
}
DEFAULT_QOS = 13


def priority_tree(family, table):
    """A root that cuts the top two destination bits into four leaves, each on a row of its
    own, whose rules match every key of their region."""
    width = 32 if family == FAMILY_IPV4 else 128
    base = 16 if family == FAMILY_IPV4 else 32
    lanes = {}
    rules = []
    leaves = []
    for region, (placed, _) in enumerate(PRIORITY_REGIONS[family]):
        row = PRIORITY_ROWS[family] + region
        mask = 0
        for slot, (rank, rule_id, qos, count, valid) in placed.items():
            rule = AclRule(
                family=family,
                rule_id=rule_id,
                rank=rank,
                action=AclAction(qos=qos, count=count),
                dst_prefix=region << (width - 2),
                dst_len=2,
                valid=valid,
                slot=slot,
            )
            lane, half = slot_lane(family, slot)
            lanes[(row, lane)] = lanes.get((row, lane), 0) | (rule.encode() << (256 * half))
            rules.append(rule)
            mask |= 1 << slot
        leaves.append(acl_leaf(row, mask) if placed else 0)
    commands = [acl_rule(lane, row, family, word) for (row, lane), word in sorted(lanes.items())]
    root = AclRoot(
        valid=1,
        family=family,
        default_action=AclAction(qos=DEFAULT_QOS),
        node=acl_internal(base, [(F_DST_ADDR, width - 2, 2)]),
    )
    commands += [acl_node(2, base + region, word) for region, word in enumerate(leaves)]
    commands.append(acl_root(table, 0, root.encode(), rules=tuple(rules)))
    return commands


@cocotb.test()
async def results_acl_priority_width(dut):
    """Leaves whose rules differ only in rank and rule id, at ranks 0, 1, 0x7FFF, 0x8000, 0xFFFE
    and 0xFFFF and rule ids 0x1FFF, 0x2000, 0x3FFE and 0x3FFF, with the winner always in a higher
    slot than a loser, and an invalid rule that would win. The lowest rank must win, then the
    lowest rule id, over the full width of both fields, and a leaf without a valid match or an
    empty node gives the default action with acl_hit clear."""
    env, loader, entries = await setup(dut, seed=5805)
    rng = env.rng
    await loader.routes([Route(0, FAMILY_IPV4, 0, 0, KIND_NEXT_HOP, 1), Route(0, FAMILY_IPV6, 0, 0, KIND_NEXT_HOP, 2)])
    await loader.run(priority_tree(FAMILY_IPV4, ACL4_TABLE) + priority_tree(FAMILY_IPV6, ACL6_TABLE))
    await env.set_profile(CLASS_PRIORITY, profile_word(acl4_enable=1, acl4_table=ACL4_TABLE, acl6_enable=1, acl6_table=ACL6_TABLE))

    keys, wants = [], []
    for family, regions in PRIORITY_REGIONS.items():
        width = 32 if family == FAMILY_IPV4 else 128
        hop = 1 if family == FAMILY_IPV4 else 2
        for region, (placed, winner) in enumerate(regions):
            if winner is None:
                acl = dict(acl_hit=0, acl_count=0, qos=DEFAULT_QOS, rule_id=0)
            else:
                rank, rule_id, qos, count, _ = placed[winner]
                acl = dict(acl_hit=1, acl_count=count, qos=qos, rule_id=rule_id)
            for _ in range(KEYS_PER_CASE):
                keys.append(key_in(rng, family, 0, region << (width - 2), 2, CLASS_PRIORITY))
                wants.append(dict(forward(entries, hop, SRC_DEFAULT, 0), **acl))
    await check_shuffled(env, rng, keys, wants, "ACL priority")
    await finish(env)


# ACL MERGE
REDIRECT_GROUP, EMPTY_REDIRECT_GROUP = 6, 7
REDIRECT_MEMBERS = [9, 10, 11, 12, 12]
T_DENY, T_GROUP, T_EMPTY, T_OTHER_FAMILY, T_UDP = 20, 21, 22, 23, 24
C_DENY, C_DENY_BYPASS, C_GROUP, C_EMPTY, C_OTHER_FAMILY, C_UDP = 10, 11, 12, 13, 14, 15
DENY_RULE = AclRule(family=FAMILY_IPV4, rule_id=5, rank=7, action=AclAction(deny=1, qos=3, count=1), dst_prefix=ipv4(10, 0, 0, 0), dst_len=8)
UDP_RULE = AclRule(
    family=FAMILY_IPV4,
    rule_id=6,
    rank=1,
    action=AclAction(redirect=1, qos=8, count=1, target=route_result(KIND_NEXT_HOP, NEXT_HOP_LAST)),
    proto=17,
    proto_mask=0xFF,
)
NO_ROUTE_VRF = 50


def root_leaf_table(table, rule, default):
    """An IPv4 table whose root is a leaf holding rule in slot 0 of a row of its own."""
    row = 30 + table
    root = AclRoot(valid=1, family=FAMILY_IPV4, default_action=default, node=acl_leaf(row, 1))
    return [acl_rule(0, row, FAMILY_IPV4, rule.encode()), acl_root(table, 0, root.encode(), rules=(rule,))]


def default_table(table, default, family=FAMILY_IPV4):
    root = AclRoot(valid=1, family=family, default_action=default)
    return [acl_root(table, 0, root.encode())]


@cocotb.test()
async def results_acl_merge(dut):
    """The merge rows of the ACL section. A deny gives DENY with the rule's fields and zero
    next-hop fields, also with route_enable clear. A default action without deny gives BYPASS
    or the route with its qos and acl_hit clear. A redirect to a group forwards by the member
    slot formula with source ACL redirect and match_len 0, with route_enable clear, a redirect
    to an empty group gives NO_ROUTE with source ACL redirect, and a redirect applies to a key
    without a route. A valid root of the other family gives LOOKUP_ERROR."""
    env, loader, entries = await setup(dut, seed=5806)
    rng = env.rng
    await loader.groups({REDIRECT_GROUP: REDIRECT_MEMBERS, EMPTY_REDIRECT_GROUP: []}, {REDIRECT_GROUP: 40, EMPTY_REDIRECT_GROUP: 50})
    await loader.routes([Route(0, FAMILY_IPV4, 0, 0, KIND_NEXT_HOP, 1), Route(0, FAMILY_IPV4, 8, ipv4(10, 0, 0, 0), KIND_NEXT_HOP, 4)])
    commands = root_leaf_table(T_DENY, DENY_RULE, AclAction(qos=12))
    commands += default_table(T_GROUP, AclAction(redirect=1, qos=5, target=route_result(KIND_ECMP, REDIRECT_GROUP)))
    commands += default_table(T_EMPTY, AclAction(redirect=1, qos=6, target=route_result(KIND_ECMP, EMPTY_REDIRECT_GROUP)))
    commands += default_table(T_OTHER_FAMILY, AclAction(qos=2), family=FAMILY_IPV6)
    commands += root_leaf_table(T_UDP, UDP_RULE, AclAction(qos=14))
    await loader.run(commands)
    profiles = {
        C_DENY: profile_word(acl4_enable=1, acl4_table=T_DENY),
        C_DENY_BYPASS: profile_word(route_enable=0, acl4_enable=1, acl4_table=T_DENY),
        C_GROUP: profile_word(route_enable=0, acl4_enable=1, acl4_table=T_GROUP),
        C_EMPTY: profile_word(acl4_enable=1, acl4_table=T_EMPTY),
        C_OTHER_FAMILY: profile_word(acl4_enable=1, acl4_table=T_OTHER_FAMILY),
        C_UDP: profile_word(acl4_enable=1, acl4_table=T_UDP),
    }
    for ingress_class, value in profiles.items():
        await env.set_profile(ingress_class, value)

    denied = dict(status=RES_DENY, source=SRC_NONE, match_len=0, acl_hit=1, acl_count=1, qos=3, rule_id=5, **ZERO_NEXT_HOP)
    defaulted = dict(acl_hit=0, acl_count=0, qos=12, rule_id=0)
    cases = [
        ((C_DENY, 0, ipv4(10, 0, 0, 0), 8, None), denied),
        ((C_DENY, 0, ipv4(11, 0, 0, 0), 8, None), dict(forward(entries, 1, SRC_DEFAULT, 0), **defaulted)),
        ((C_DENY_BYPASS, 0, ipv4(10, 0, 0, 0), 8, None), denied),
        ((C_DENY_BYPASS, 0, ipv4(11, 0, 0, 0), 8, None), dict(status=RES_BYPASS, source=SRC_NONE, match_len=0, **ZERO_NEXT_HOP, **defaulted)),
        ((C_EMPTY, 0, ipv4(10, 0, 0, 0), 8, None), dict(no_route(SRC_REDIRECT, 0), acl_hit=0, acl_count=0, qos=6, rule_id=0)),
        ((C_OTHER_FAMILY, 0, ipv4(10, 0, 0, 0), 8, None), dict(status=RES_LOOKUP_ERROR, source=SRC_NONE, match_len=0, **ZERO_NEXT_HOP, **NO_ACL)),
        ((C_UDP, NO_ROUTE_VRF, ipv4(10, 0, 0, 0), 8, 17), dict(forward(entries, NEXT_HOP_LAST, SRC_REDIRECT, 0), acl_hit=1, acl_count=1, qos=8, rule_id=6)),
        ((C_UDP, NO_ROUTE_VRF, ipv4(10, 0, 0, 0), 8, 6), dict(no_route(), acl_hit=0, acl_count=0, qos=14, rule_id=0)),
        ((C_UDP, 0, ipv4(10, 0, 0, 0), 8, 6), dict(forward(entries, 4, SRC_TRIE, 8), acl_hit=0, acl_count=0, qos=14, rule_id=0)),
    ]
    keys, wants = [], []
    for (ingress_class, vrf, prefix, length, proto), want in cases:
        for _ in range(KEYS_PER_CASE):
            key = key_in(rng, FAMILY_IPV4, vrf, prefix, length, ingress_class)
            if proto is not None:
                key.proto = proto
            keys.append(key)
            wants.append(want)
    for _ in range(4 * KEYS_PER_CASE):
        key = key_in(rng, FAMILY_IPV4, 0, ipv4(10, 0, 0, 0), 8, C_GROUP)
        member = REDIRECT_MEMBERS[((spec_flow_hash(key) & 0xFFFF) * len(REDIRECT_MEMBERS)) >> 16]
        keys.append(key)
        wants.append(dict(forward(entries, member, SRC_REDIRECT, 0), acl_hit=0, acl_count=0, qos=5, rule_id=0))
    await check_shuffled(env, rng, keys, wants, "ACL merge")
    await finish(env)


# A PROFILE PER INGRESS CLASS
CLASSES = 64


def class_vrf(ingress_class):
    return CLASSES - 1 - ingress_class


@cocotb.test()
async def results_profile_per_class(dut):
    """Every one of the 64 ingress classes has its own profile, which overrides the VRF with
    63 - class, or clears route_enable for every fifth class. Keys of every class, from VRFs
    without routes, must follow their own class's profile: the /0 route of the profile's VRF
    and family, or BYPASS."""
    env, loader, entries = await setup(dut, seed=5807, next_hops=CLASSES)
    rng = env.rng
    routes = []
    for vrf in range(CLASSES):
        routes.append(Route(vrf, FAMILY_IPV4, 0, 0, KIND_NEXT_HOP, vrf + 1))
        routes.append(Route(vrf, FAMILY_IPV6, 0, 0, KIND_NEXT_HOP, CLASSES - vrf))
    await loader.routes(routes)
    for ingress_class in range(CLASSES):
        bypass = ingress_class % 5 == 4
        await env.set_profile(ingress_class, profile_word(vrf=class_vrf(ingress_class), vrf_override=1, route_enable=int(not bypass)))

    keys, wants = [], []
    for ingress_class in range(CLASSES):
        vrf = class_vrf(ingress_class)
        for family in (FAMILY_IPV4, FAMILY_IPV6):
            for _ in range(3):
                width = 32 if family == FAMILY_IPV4 else 128
                keys.append(key_to(rng.getrandbits(16), rng.randint(CLASSES, 255), family, rng.getrandbits(width), rng, ingress_class))
                if ingress_class % 5 == 4:
                    wants.append(dict(status=RES_BYPASS, source=SRC_NONE, match_len=0, **ZERO_NEXT_HOP, **NO_ACL))
                elif family == FAMILY_IPV4:
                    wants.append(forward(entries, vrf + 1, SRC_DEFAULT, 0))
                else:
                    wants.append(forward(entries, CLASSES - vrf, SRC_DEFAULT, 0))
    await check_shuffled(env, rng, keys, wants, "profile per class")
    await finish(env)
