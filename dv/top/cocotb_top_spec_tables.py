import cocotb

from builder import Route, TableLoader, random_next_hop
from env import UaruEnv
from review_support import PlantedModel, double_error, errlog_head, ipv4, key_to, read_word
from uaru_model import ecmp_group, ecmp_group_entry, ecmp_member, mem_write, profile_word
from uaru_model.acl import F_DST_ADDR, AclAction, AclRoot, AclRule, acl_internal, acl_leaf, slot_lane
from uaru_model.codec import acl_node, acl_root, acl_rule
from uaru_model.consts import (
    CSR_CONTROL,
    CSR_ECC_UNCORRECTABLE,
    FAMILY_IPV4,
    FAMILY_IPV6,
    KIND_ECMP,
    KIND_NEXT_HOP,
    MEM_ECMP_GROUP,
    MEM_ECMP_MEMBER,
    MEM_NEXT_HOP,
    MEM_TRIE_ROOT,
    RES_FORWARD,
    RES_LOOKUP_ERROR,
    RES_NO_ROUTE,
    SIZES,
    SRC_HOST,
    SRC_LONG_PREFIX,
    SRC_TRIE,
    ST_BAD_COMMAND,
    ST_OK,
)
from uaru_model.hostlp import MEM_LP_ARRAY, host_buckets, host_slot, host_slot_mem, lp_entry

KEYS_PER_CASE = 40


# SETUP
async def setup(dut, seed, next_hops=16, planted=False):
    env = UaruEnv(dut, size="small", seed=seed)
    await env.start()
    if planted:
        model = PlantedModel(env.size, **env.model_options)
        env.model = model
        env.sb.model = model
    loader = TableLoader(env)
    await loader.next_hops({index: random_next_hop(env.rng) for index in range(1, next_hops + 1)})
    return env, loader


def next_hop_result(index):
    return (KIND_NEXT_HOP << 16) | index


def key_in(rng, family, vrf, prefix, length, ingress_class=0):
    """A key with a random address inside prefix/length."""
    width = 32 if family == FAMILY_IPV4 else 128
    address = prefix | (rng.getrandbits(width - length) if length < width else 0)
    return key_to(rng.getrandbits(16), vrf, family, address, rng, ingress_class)


async def send_and_check(env, keys):
    """Send keys, wait for every result, and return their checked records."""
    first = env.sb.keys_accepted + env.keys_queued()
    env.send_keys(keys)
    await env.drain()
    records = [record for record in env.sb.records if record.number is not None and record.number >= first]
    assert len(records) == len(keys) and all(record.checked for record in records), "results left unchecked"
    if env.sb.errors:
        raise AssertionError(f"{len(env.sb.errors)} scoreboard errors, first: {env.sb.errors[0]}")
    return records


def outcomes(records):
    """(status, source, next hop, match length) of each record."""
    return [(r.result.status, r.result.source, r.result.next_hop, r.result.match_len) for r in records]


async def finish(env):
    await env.drain()
    await env.check_counters()
    env.finish()


# HOST TABLE TIES
HOST_VRF = 4

# Planted slots per address as (way, slot, next hop, what the slot holds), in write order.
# "route" is the address's own route, "vrf" the address in the next VRF, "invalid" the
# route with valid clear.
HOST_CASES = [
    (FAMILY_IPV4, [(0, 2, 3, "route"), (1, 1, 4, "route")], 3),
    (FAMILY_IPV4, [(0, 3, 5, "route"), (0, 1, 6, "route")], 6),
    (FAMILY_IPV4, [(1, 3, 7, "route"), (1, 0, 8, "route")], 8),
    (FAMILY_IPV4, [(1, 0, 9, "route"), (0, 3, 10, "route"), (1, 2, 11, "route")], 10),
    (FAMILY_IPV6, [(1, 3, 13, "route"), (0, 0, 12, "route")], 12),
    (FAMILY_IPV6, [(0, 0, 14, "vrf"), (0, 1, 15, "invalid"), (1, 0, 16, "route"), (0, 2, 13, "route")], 13),
    (FAMILY_IPV4, [(0, 0, 14, "invalid"), (1, 1, 15, "route"), (1, 2, 16, "route")], 15),
]


def host_addresses(rng, buckets):
    """One address per case whose planted slots are not used by another case."""
    used = set()
    chosen = []
    for family, slots, _ in HOST_CASES:
        while True:
            if family == FAMILY_IPV4:
                address = ipv4(10, 40, rng.getrandbits(8), rng.getrandbits(8))
            else:
                address = 0x2001_0DB8_0040 << 80 | rng.getrandbits(80)
            own = host_buckets(family, HOST_VRF, address, buckets)
            words = {(host_slot_mem(way, slot), own[way]) for way, slot, _, _ in slots}
            if not words & used:
                used |= words
                chosen.append(address)
                break
    return chosen


@cocotb.test()
async def tables_host_slot_tie(dut):
    """The same host route planted in several slots of its two buckets, with different next
    hops. The lowest memory id must win, whatever the order of the writes, and a slot of
    another VRF or with valid clear must be passed over."""
    env, loader = await setup(dut, seed=4101)
    rng = env.rng
    buckets = SIZES[env.size]["host_buckets"]
    await loader.routes([Route(HOST_VRF, FAMILY_IPV4, 0, 0, KIND_NEXT_HOP, 1), Route(HOST_VRF, FAMILY_IPV6, 0, 0, KIND_NEXT_HOP, 2)])
    addresses = host_addresses(rng, buckets)

    # Plant the slots
    commands = []
    for (family, slots, _), address in zip(HOST_CASES, addresses):
        own = host_buckets(family, HOST_VRF, address, buckets)
        for way, slot, hop, held in slots:
            vrf = HOST_VRF + 1 if held == "vrf" else HOST_VRF
            word = host_slot(family, vrf, address, next_hop_result(hop), valid=0 if held == "invalid" else 1)
            commands.append(mem_write(host_slot_mem(way, slot), own[way], word))
    await loader.run(commands)

    # Keys to every address
    keys = []
    for (family, _, _), address in zip(HOST_CASES, addresses):
        keys += [key_to(rng.getrandbits(16), HOST_VRF, family, address, rng) for _ in range(KEYS_PER_CASE)]
    rng.shuffle(keys)
    records = await send_and_check(env, keys)
    for number, ((family, slots, want), address) in enumerate(zip(HOST_CASES, addresses)):
        got = [r for r in records if r.key.family == family and r.key.dst_addr == address]
        width = 32 if family == FAMILY_IPV4 else 128
        wrong = [o for o in outcomes(got) if o != (RES_FORWARD, SRC_HOST, want, width)]
        assert not wrong, f"host case {number} ({slots}): expected next hop {want} from the host table, saw {wrong[:3]}"
    await finish(env)


# LONG-PREFIX SELECTION
LP_VRF = 3
LP_REGION = 0x2001_0DB8_00AA << 80  # /48 trie route to next hop 1


def lp_raw(vrf, length, prefix, hop):
    """lp_entry_t with any 8-bit length and the prefix stored as given."""
    return (1 << 162) | ((vrf & 0xFF) << 154) | ((length & 0xFF) << 146) | (next_hop_result(hop) << 128) | prefix


def lp_top(rng, length):
    """A prefix of length bits inside the /48 region."""
    value = LP_REGION | rng.getrandbits(80)
    return value >> (128 - length) << (128 - length)


@cocotb.test()
async def tables_long_prefix_select(dut):
    """Compare entries planted with MEM_WRITE. Lengths 0, 64, 128, 193, 200 and 255 must never
    match, even where their low seven bits or the prefix would. Among entries of equal length
    the lowest index wins, and a longer entry at a higher index still beats a shorter one."""
    env, loader = await setup(dut, seed=4102)
    rng = env.rng
    await loader.routes(
        [Route(LP_VRF, FAMILY_IPV6, 0, 0, KIND_NEXT_HOP, 2), Route(LP_VRF, FAMILY_IPV6, 48, LP_REGION, KIND_NEXT_HOP, 1)]
    )

    # Entries that never match: (index, length, prefix, next hop, key regions as (prefix, length))
    exact = lp_top(rng, 128)
    p64, p72, p65 = lp_top(rng, 64), lp_top(rng, 72), lp_top(rng, 65)
    never = [
        (0, 64, p64, 3, [(p64, 64), (p64, 128)]),
        (1, 128, exact, 4, [(exact, 128)]),
        (8, 0, 0, 5, [(LP_REGION, 48)]),
        (3, 200, p72, 6, [(p72, 72), (p72, 128)]),
        (4, 193, p65, 7, [(p65, 65), (p65, 128)]),
        (13, 255, exact ^ 1, 8, [(exact ^ 1, 128)]),
    ]

    # Ties and longer matches: (index, length, prefix, next hop)
    p80, p100 = lp_top(rng, 80), lp_top(rng, 100)
    p96 = p80 | (rng.getrandbits(15) << 32)  # under p80, with bit 47 clear
    q65, q127 = lp_top(rng, 65), lp_top(rng, 127)
    matching = [
        (9, 80, p80, 9),
        (5, 80, p80, 10),
        (12, 100, p100, 11),
        (7, 100, p100, 12),
        (14, 96, p96, 13),
        (2, 80, p80, 14),  # in the next VRF
        (10, 65, q65, 15),
        (11, 127, q127, 16),
        (6, 127, q127, 3),
    ]
    commands = [mem_write(MEM_LP_ARRAY, index, lp_raw(LP_VRF, length, prefix, hop)) for index, length, prefix, hop, _ in never]
    for index, length, prefix, hop in matching:
        vrf = LP_VRF + 1 if index == 2 else LP_VRF
        commands.append(mem_write(MEM_LP_ARRAY, index, lp_entry(vrf, length, prefix, next_hop_result(hop))))
    await loader.run(commands)

    # Expected from the specification: (region, its outcome)
    checks = []
    for _, _, _, _, regions in never:
        for prefix, length in regions:
            checks.append(((prefix, length), (RES_FORWARD, SRC_TRIE, 1, 48)))
    checks += [
        ((p80 | (1 << 47), 81), (RES_FORWARD, SRC_LONG_PREFIX, 10, 80)),
        ((p96, 96), (RES_FORWARD, SRC_LONG_PREFIX, 13, 96)),
        ((p100, 100), (RES_FORWARD, SRC_LONG_PREFIX, 12, 100)),
        ((q65, 65), (RES_FORWARD, SRC_LONG_PREFIX, 15, 65)),
        ((q127, 127), (RES_FORWARD, SRC_LONG_PREFIX, 3, 127)),
    ]
    keys = []
    aimed = {}
    for number, ((prefix, length), _) in enumerate(checks):
        for _ in range(KEYS_PER_CASE // 2):
            keys.append(key_in(rng, FAMILY_IPV6, LP_VRF, prefix, length))
            aimed[id(keys[-1])] = number
    rng.shuffle(keys)
    records = await send_and_check(env, keys)
    for number, ((prefix, length), want) in enumerate(checks):
        got = [r for r in records if aimed.get(id(r.key)) == number]
        wrong = [o for o in outcomes(got) if o != want]
        assert got and not wrong, f"keys in {prefix:#x}/{length}: expected {want}, saw {wrong[:3]}"
    await finish(env)


# ACL LEAF
ACL6_TABLE = 7
ACL4_TIE_TABLE = 8
ACL6_TIE_TABLE = 9
ALIAS_ROW, TIE4_ROW, TIE6_ROW = 5, 6, 7
CLASS_TIES, CLASS_ALIAS = 0, 1
TOP6 = 126  # cut of the top two bits of an IPv6 address


def region_rule(family, rule_id, rank, action, region, slot=0):
    """A rule that matches every key whose destination starts with the two bits region."""
    width = 32 if family == FAMILY_IPV4 else 128
    return AclRule(family=family, rule_id=rule_id, rank=rank, action=action, dst_prefix=region << (width - 2), dst_len=2, slot=slot)


def lane_commands(family, row, placed):
    """ACL_RULE commands for {slot: rule} of one row."""
    words = {}
    for slot, rule in placed.items():
        lane, half = slot_lane(family, slot)
        words[lane] = words.get(lane, 0) | (rule.encode() << (256 * half))
    return [acl_rule(lane, row, family, word) for lane, word in sorted(words.items())]


def two_bit_tree(table, family, child_base, leaves, rules, default=AclAction(qos=9)):
    """A root that cuts the top two destination bits into four level-2 words."""
    offset = 30 if family == FAMILY_IPV4 else TOP6
    root = AclRoot(valid=1, family=family, default_action=default, node=acl_internal(child_base, [(F_DST_ADDR, offset, 2)]))
    commands = [acl_node(2, child_base + child, word) for child, word in enumerate(leaves)]
    commands.append(acl_root(table, 0, root.encode(), rules=tuple(rules)))
    return commands


def mask_of(slots):
    return sum(1 << slot for slot in slots)


# IPv6 alias tree: lanes 0 to 2 hold the reachable rules, lanes 4 to 7 catch-all rules that
# only a leaf reading mask bits 15:8 as lanes would reach
ALIAS_REACHABLE = {
    0: region_rule(FAMILY_IPV6, 60, 3, AclAction(qos=6, count=1), 3, slot=0),
    1: region_rule(FAMILY_IPV6, 61, 5, AclAction(qos=1), 0, slot=1),
    2: region_rule(FAMILY_IPV6, 62, 5, AclAction(qos=2), 1, slot=2),
}
ALIAS_TRAPS = {
    lane: AclRule(family=FAMILY_IPV6, rule_id=40 + lane, rank=0, action=AclAction(deny=1, qos=10 + lane), slot=lane)
    for lane in (4, 5, 6, 7)
}
ALIAS_LEAVES = [
    mask_of([1, 12, 9]),  # region 0: rule 61, bit 12 would be lane 4
    mask_of([2, 13, 8]),  # region 1: rule 62, bit 13 would be lane 5
    mask_of(range(8, 16)),  # region 2: no slot, the default action
    mask_of([0, 15, 14]),  # region 3: rule 60, bits 15 and 14 would be lanes 7 and 6
]

# IPv4 and IPv6 ties on rank and rule id, with qos equal to the slot. Per region: the tied
# slots, then (slot, rank, rule id) of rules that lose on rank or rule id.
TIES4 = [([3, 2], []), ([9, 4], []), ([14, 7], []), ([15, 11, 5], [(1, 1, 31), (0, 2, 20)])]
TIES6 = [([6, 2], []), ([7, 3, 1], [(0, 2, 30)])]


def tie_rules(family, ties, rank=1, rule_id=30):
    placed = {}
    leaves = []
    for region, (tied, losers) in enumerate(ties):
        for slot in tied:
            placed[slot] = region_rule(family, rule_id, rank, AclAction(qos=slot, count=1), region, slot=slot)
        for slot, loser_rank, loser_id in losers:
            placed[slot] = region_rule(family, loser_id, loser_rank, AclAction(qos=slot), region, slot=slot)
        leaves.append(acl_leaf(TIE4_ROW if family == FAMILY_IPV4 else TIE6_ROW, mask_of(tied + [s for s, _, _ in losers])))
    return placed, leaves


@cocotb.test()
async def tables_acl_leaf(dut):
    """IPv6 leaves whose slot masks set bits 15:8 must read them as no slot, and rules tied on
    rank and rule id must go to the lowest slot, in IPv4 rows (two rules per lane) and IPv6
    rows."""
    env, loader = await setup(dut, seed=4103)
    rng = env.rng
    await loader.routes([Route(0, FAMILY_IPV4, 0, 0, KIND_NEXT_HOP, 1), Route(0, FAMILY_IPV6, 0, 0, KIND_NEXT_HOP, 2)])

    # IPv6 alias tree in table 7
    commands = lane_commands(FAMILY_IPV6, ALIAS_ROW, {**ALIAS_REACHABLE, **ALIAS_TRAPS})
    leaves = [acl_leaf(ALIAS_ROW, mask) for mask in ALIAS_LEAVES]
    commands += two_bit_tree(ACL6_TABLE, FAMILY_IPV6, 16, leaves, ALIAS_REACHABLE.values())

    # Tie trees in tables 8 and 9
    placed4, leaves4 = tie_rules(FAMILY_IPV4, TIES4)
    placed6, leaves6 = tie_rules(FAMILY_IPV6, TIES6)
    leaves6 += [0, 0]
    commands += lane_commands(FAMILY_IPV4, TIE4_ROW, placed4) + two_bit_tree(ACL4_TIE_TABLE, FAMILY_IPV4, 32, leaves4, placed4.values())
    commands += lane_commands(FAMILY_IPV6, TIE6_ROW, placed6) + two_bit_tree(ACL6_TIE_TABLE, FAMILY_IPV6, 48, leaves6, placed6.values())
    await loader.run(commands)
    await env.set_profile(CLASS_TIES, profile_word(acl4_enable=1, acl4_table=ACL4_TIE_TABLE, acl6_enable=1, acl6_table=ACL6_TIE_TABLE))
    await env.set_profile(CLASS_ALIAS, profile_word(acl6_enable=1, acl6_table=ACL6_TABLE))

    # Keys in every region of every tree
    keys = []
    for region in range(4):
        keys += [key_in(rng, FAMILY_IPV6, 0, region << 126, 2, CLASS_ALIAS) for _ in range(KEYS_PER_CASE)]
        keys += [key_in(rng, FAMILY_IPV4, 0, region << 30, 2, CLASS_TIES) for _ in range(KEYS_PER_CASE)]
        if region < 2:
            keys += [key_in(rng, FAMILY_IPV6, 0, region << 126, 2, CLASS_TIES) for _ in range(KEYS_PER_CASE)]
    rng.shuffle(keys)
    records = await send_and_check(env, keys)

    # Outcomes by the specification: (class, family, region) -> (acl_hit, rule id, qos)
    want = {
        (CLASS_ALIAS, FAMILY_IPV6, 0): (1, 61, 1),
        (CLASS_ALIAS, FAMILY_IPV6, 1): (1, 62, 2),
        (CLASS_ALIAS, FAMILY_IPV6, 2): (0, 0, 9),
        (CLASS_ALIAS, FAMILY_IPV6, 3): (1, 60, 6),
        (CLASS_TIES, FAMILY_IPV4, 0): (1, 30, 2),
        (CLASS_TIES, FAMILY_IPV4, 1): (1, 30, 4),
        (CLASS_TIES, FAMILY_IPV4, 2): (1, 30, 7),
        (CLASS_TIES, FAMILY_IPV4, 3): (1, 30, 5),
        (CLASS_TIES, FAMILY_IPV6, 0): (1, 30, 2),
        (CLASS_TIES, FAMILY_IPV6, 1): (1, 30, 1),
    }
    for (ingress_class, family, region), (hit, rule_id, qos) in want.items():
        width = 32 if family == FAMILY_IPV4 else 128
        got = [
            r
            for r in records
            if r.key.ingress_class == ingress_class and r.key.family == family and r.key.dst_addr >> (width - 2) == region
        ]
        seen = {(r.result.status, r.result.acl_hit, r.result.rule_id, r.result.qos) for r in got}
        assert got and seen == {(RES_FORWARD, hit, rule_id, qos)}, (
            f"class {ingress_class} family {family} region {region}: expected hit {hit}, rule {rule_id}, qos {qos}, saw {seen}"
        )
    await finish(env)


# ECMP GROUP BOUNDS
MEMBER_DEPTH = SIZES["small"]["ecmp_member"]

# (group, slot_base, slot_count, status by the specification)
GROUP_WRITES = [
    (5, MEMBER_DEPTH - 8, 8, ST_OK),
    (6, MEMBER_DEPTH - 7, 8, ST_BAD_COMMAND),
    (7, 0, MEMBER_DEPTH, ST_OK),
    (8, 0, MEMBER_DEPTH + 1, ST_BAD_COMMAND),
    (9, MEMBER_DEPTH - 1, 1, ST_OK),
    (10, MEMBER_DEPTH, 0, ST_OK),
    (11, MEMBER_DEPTH, 1, ST_BAD_COMMAND),
    (12, 0xFFFF, 0, ST_BAD_COMMAND),
    (13, 0xFFFF, 1, ST_BAD_COMMAND),
    (14, 0x10000 - 4096 + MEMBER_DEPTH, 4096, ST_BAD_COMMAND),
]


@cocotb.test()
async def tables_ecmp_group_bounds(dut):
    """ECMP_GROUP whose slot_base + slot_count equals the member slot depth is taken, and one
    more is refused with the old group kept, also where a 16-bit sum would wrap."""
    env, loader = await setup(dut, seed=4104)
    rng = env.rng
    top = list(range(MEMBER_DEPTH - 8, MEMBER_DEPTH))
    await loader.run([ecmp_member(slot, 3 + n) for n, slot in enumerate(top)] + [ecmp_member(n, 11 + n) for n in range(4)])

    # Every group starts as slots 0 to 3
    groups = [group for group, _, _, _ in GROUP_WRITES]
    await loader.run([ecmp_group(group, 0, 4) for group in groups])
    routes = [Route(0, FAMILY_IPV4, 16, ipv4(10, group, 0, 0), KIND_ECMP, group) for group in groups]
    await loader.routes(routes)

    # The boundary writes
    records = await loader.run([ecmp_group(group, base, count) for group, base, count, _ in GROUP_WRITES], require_ok=False)
    for record, (group, base, count, status) in zip(records, GROUP_WRITES):
        assert record.completion.status == status, (
            f"ECMP_GROUP {group} base {base} count {count} completed {record.completion.status_name}, expected {status}"
        )
    for group, base, count, status in GROUP_WRITES:
        word = await read_word(env, MEM_ECMP_GROUP, group)
        stored = ecmp_group_entry(base, count) if status == ST_OK else ecmp_group_entry(0, 4)
        assert word.data == stored, f"group {group} holds {word.data:#x}, expected {stored:#x}"

    keys = [key_in(rng, FAMILY_IPV4, 0, ipv4(10, group, 0, 0), 16) for group in groups for _ in range(2 * KEYS_PER_CASE)]
    records = await send_and_check(env, keys)
    by_group = {group: [r for r in records if (r.key.dst_addr >> 16) & 0xFF == group] for group in groups}
    top_hops = {r.result.next_hop for r in by_group[5]}
    assert top_hops <= set(range(3, 11)) and 10 in top_hops, f"group 5 forwarded to {sorted(top_hops)}"
    assert {r.result.next_hop for r in by_group[9]} == {10}, "group 9 missed the last member slot"
    assert {(r.result.status, r.result.source, r.result.match_len) for r in by_group[10]} == {(RES_NO_ROUTE, SRC_TRIE, 16)}
    for group, _, _, status in GROUP_WRITES:
        if status == ST_BAD_COMMAND:
            hops = {r.result.next_hop for r in by_group[group]}
            assert hops <= set(range(11, 15)), f"refused group {group} forwarded to {sorted(hops)}"
    await finish(env)


# ERROR LOG ORDER
BAD_GROUP, BAD_SLOT, BAD_HOP = 2, 16, 7
ROOT_VRF = 9
CLASS_FILLER = 1
MAX_SPACING = 60


class ErrorKeys:
    """Key makers, each of whose keys raises exactly one uncorrectable event on a known word."""

    def __init__(self, rng, host_address, host_word):
        self.rng = rng
        self.makers = {
            "root": (lambda: key_to(0, ROOT_VRF, FAMILY_IPV4, ipv4(10, 1, 0, 5), rng), (MEM_TRIE_ROOT, ROOT_VRF)),
            "group": (lambda: key_to(0, 0, FAMILY_IPV4, ipv4(10, 2, 0, 5), rng), (MEM_ECMP_GROUP, BAD_GROUP)),
            "member": (lambda: key_to(0, 0, FAMILY_IPV4, ipv4(10, 3, 0, 5), rng), (MEM_ECMP_MEMBER, BAD_SLOT)),
            "next hop": (lambda: key_to(0, 0, FAMILY_IPV4, ipv4(10, 4, 0, 5), rng), (MEM_NEXT_HOP, BAD_HOP)),
            "host": (lambda: key_to(0, 0, FAMILY_IPV4, host_address, rng), host_word),
        }

    def make(self, kind):
        key = self.makers[kind][0]()
        key.tag = self.rng.getrandbits(16)
        return key

    def filler(self):
        return key_to(self.rng.getrandbits(16), 0, FAMILY_IPV4, ipv4(10, 1, 0, 5), self.rng, CLASS_FILLER)


async def read_log(env):
    """(ERRLOG_STATUS, shown entry) and then ERRLOG_CLEAR."""
    status, entry = await errlog_head(env)
    assert await env.csr_write(CSR_CONTROL, 1) == 0
    return status, entry


async def train(env, keys):
    """Send keys back to back and return their records, the log after them and the rise of
    ECC_UNCORRECTABLE."""
    before = await env.csr_read(CSR_ECC_UNCORRECTABLE)
    records = await send_and_check(env, keys)
    status, entry = await read_log(env)
    return records, status, entry, await env.csr_read(CSR_ECC_UNCORRECTABLE) - before


def host_words(rng, buckets, avoid):
    """An address whose way-0 bucket is free of the buckets in avoid, and its buckets."""
    while True:
        address = ipv4(10, 9, rng.getrandbits(8), rng.getrandbits(8))
        own = host_buckets(FAMILY_IPV4, 0, address, buckets)
        if own[0] not in avoid[0] and own[1] not in avoid[1]:
            return address, own


@cocotb.test()
async def tables_errlog_order(dut):
    """Pairs of keys spaced 1 to 60 clocks apart, each key meeting one uncorrectable word,
    so that at some spacing both errors reach the uncorrectable log in one cycle. There the log
    must take the error of the first memory in the order 0 to 11, 13, 14, 12, 15 to 43, count
    both and set its overflow flag. Two host slots of one key must log the lower id."""
    env, loader = await setup(dut, seed=4105, planted=True)
    rng = env.rng
    buckets = SIZES[env.size]["host_buckets"]
    await loader.groups({3: [5], 4: [BAD_HOP]}, {3: BAD_SLOT, 4: 20})
    await loader.run([ecmp_group(BAD_GROUP, 8, 2)])
    routes = [
        Route(0, FAMILY_IPV4, 16, ipv4(10, 1, 0, 0), KIND_NEXT_HOP, 1),
        Route(0, FAMILY_IPV4, 16, ipv4(10, 2, 0, 0), KIND_ECMP, BAD_GROUP),
        Route(0, FAMILY_IPV4, 16, ipv4(10, 3, 0, 0), KIND_ECMP, 3),
        Route(0, FAMILY_IPV4, 16, ipv4(10, 4, 0, 0), KIND_ECMP, 4),
        Route(0, FAMILY_IPV4, 8, ipv4(10, 0, 0, 0), KIND_NEXT_HOP, 2),
    ]
    await loader.routes(routes)
    await env.set_profile(CLASS_FILLER, profile_word(route_enable=0))

    # Broken words: a root of an unused VRF, a group, a member slot, a next hop, and host slots
    fixed = [key_to(0, vrf, FAMILY_IPV4, ipv4(10, n, 0, 5), rng) for vrf, n in ((ROOT_VRF, 1), (0, 1), (0, 2), (0, 3), (0, 4))]
    avoid = [set(), set()]
    for key in fixed:
        way0, way1 = host_buckets(FAMILY_IPV4, key.vrf, key.dst_addr, buckets)
        avoid[0].add(way0)
        avoid[1].add(way1)
    single, single_buckets = host_words(rng, buckets, avoid)
    avoid[0].add(single_buckets[0])
    avoid[1].add(single_buckets[1])
    pair, pair_buckets = host_words(rng, buckets, avoid)
    planted = [
        double_error(MEM_TRIE_ROOT, ROOT_VRF, 0),
        double_error(MEM_ECMP_GROUP, BAD_GROUP, ecmp_group_entry(8, 2)),
        double_error(MEM_ECMP_MEMBER, BAD_SLOT, 5),
        double_error(MEM_NEXT_HOP, BAD_HOP, 0x1234),
        double_error(host_slot_mem(1, 2), single_buckets[1], 0),
        double_error(host_slot_mem(0, 1), pair_buckets[0], 0),
        double_error(host_slot_mem(1, 2), pair_buckets[1], 0),
    ]
    await loader.run(planted)
    env.model.watch_node(MEM_TRIE_ROOT, ROOT_VRF, ROOT_VRF, FAMILY_IPV4, 0, 0)
    makers = ErrorKeys(rng, single, (host_slot_mem(1, 2), single_buckets[1]))
    await env.clocks(300)
    await read_log(env)

    # Two host slots of one key
    records, status, entry, counted = await train(env, [key_to(rng.getrandbits(16), 0, FAMILY_IPV4, pair, rng)])
    assert records[0].result.status == RES_LOOKUP_ERROR
    assert counted == 2 and status & 0xFF == 1 and status >> 16 & 1, (
        f"two broken host slots of one key: ECC_UNCORRECTABLE +{counted}, ERRLOG_STATUS {status:#x}"
    )
    assert (entry["mem"], entry["addr"]) == (host_slot_mem(0, 1), pair_buckets[0]), f"logged {entry}"

    # Pairs of keys: (earlier in the order, later in the order)
    pairs = [("root", "group"), ("group", "next hop"), ("member", "next hop"), ("group", "member"), ("next hop", "host")]
    for winner, loser in pairs:
        met = []
        for first, second in ((winner, loser), (loser, winner)):
            for spacing in range(1, MAX_SPACING + 1):
                keys = [makers.make(first)] + [makers.filler() for _ in range(spacing - 1)] + [makers.make(second)]
                records, status, entry, counted = await train(env, keys)
                gap = records[-1].accept_cycle - records[0].accept_cycle
                assert counted == 2, f"{first} then {second} {gap} clocks later: ECC_UNCORRECTABLE +{counted}"
                entries, overflow = status & 0xFF, status >> 16 & 1
                if (entries, overflow) == (2, 0):
                    continue
                assert (entries, overflow) == (1, 1), (
                    f"{first} then {second} {gap} clocks later: ERRLOG_STATUS {status:#x}, expected two entries, "
                    f"or one with the overflow flag"
                )
                met.append((first, gap))
                want = makers.makers[winner][1]
                assert (entry["mem"], entry["addr"]) == want, (
                    f"{first} then {second} {gap} clocks later met in one cycle: logged memory {entry['mem']} "
                    f"word {entry['addr']}, expected the {winner} word {want}"
                )
        env.log.info("error log: %s against %s met in one cycle at %s", winner, loser, met)
        assert met, f"no spacing brought the {winner} and {loser} errors into one cycle"
    await finish(env)
