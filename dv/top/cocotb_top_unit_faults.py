"""Use case 5 on the units added for host and long-prefix routes, the ACL and the counters:
planted memory errors, cuckoo-move abort, exhaustion and reset, on the small build."""

import os

import cocotb
from cocotb.triggers import RisingEdge

from acl_tree import AclSpace, AclTreeBuilder, key_for_rule, random_rules
from builder import KeyMaker, MixedKeyMaker, Route, TableLoader, colliding_host_addresses, random_next_hop
from cocotb_top_exhaust import Filler
from cocotb_top_reset import assert_reset
from env import UaruEnv, ready_random
from review_support import AimedKeys, Traffic, check_counters, errlog_entry, ipv4, read_word, write_word
from uaru_model import (
    Key,
    counter_read,
    host_buckets,
    mem_inject,
    profile_word,
    route_add,
    route_del,
    secded,
)
from uaru_model.acl import AclAction, AclRule, key_field, slot_lane
from uaru_model.consts import (
    ALL_UNITS,
    CSR_CONTROL,
    CSR_ERRLOG_ENTRY0,
    CSR_ERRLOG_ENTRY1,
    CSR_ERRLOG_POP,
    CSR_ERRLOG_STATUS,
    CSR_ID,
    CSR_STATUS,
    FAMILY_IPV4,
    FAMILY_IPV6,
    ID_VALUE,
    KIND_NEXT_HOP,
    MEM_ACL_L2,
    MEM_ACL_LANE0,
    MEM_ACL_ROOT,
    MEM_HOST_SLOT0,
    MEM_LP_ARRAY,
    MEM_LP_GOLDEN,
    MEM_NH_COUNTER,
    MEM_RULE_COUNTER,
    RES_FORWARD,
    RES_LOOKUP_ERROR,
    RES_NO_ROUTE,
    SIZES,
    SRC_HOST,
    SRC_LONG_PREFIX,
    ST_ECC_ERROR,
    ST_OK,
    ST_OUT_OF_MEMORY,
    ST_TABLE_FULL,
    STATUS_INIT_DONE,
)

NEXT_HOPS = 32
PORT_CLASS = 0x3C
V4 = FAMILY_IPV4
V6 = FAMILY_IPV6
DOC6 = 0x2001_0DB8 << 96
REPAIR_BOUND = 500  # clocks from a compare-entry inject's completion to a clean MEM_READ


def new_env(dut, seed, **options):
    return UaruEnv(dut, seed=seed, max_errors=int(os.environ.get("UARU_MAX_ERRORS", "25")), units=ALL_UNITS, **options)


async def start(env, next_hops=NEXT_HOPS):
    await env.start()
    loader = TableLoader(env)
    await loader.next_hops({index: random_next_hop(env.rng) for index in range(1, next_hops + 1)})
    return loader


async def finish(env, traffic=None):
    if traffic is not None:
        await traffic.stop()
    await check_counters(env)
    env.finish()


# ERROR LOG
async def clear_logs(env):
    assert await env.csr_write(CSR_CONTROL, 1) == 0
    status = await env.csr_read(CSR_ERRLOG_STATUS)
    assert status == 0, f"ERRLOG_STATUS {status:#x} after ERRLOG_CLEAR"


async def drain_logs(env):
    """Pop every entry: (uncorrectable entries, corrected entries, ERRLOG_STATUS before).
    The head is the uncorrectable log's while it holds an entry."""
    status = await env.csr_read(CSR_ERRLOG_STATUS)
    uncorrectable, corrected = [], []
    for number in range((status & 0xFF) + ((status >> 8) & 0xFF)):
        low = await env.csr_read(CSR_ERRLOG_ENTRY0)
        high = await env.csr_read(CSR_ERRLOG_ENTRY1)
        entry = errlog_entry(low, high)
        (uncorrectable if number < (status & 0xFF) else corrected).append(entry)
        assert await env.csr_write(CSR_ERRLOG_POP, 1) == 0
    return uncorrectable, corrected, status


def places(entries):
    return [(entry["mem"], entry["addr"]) for entry in entries]


# WORDS OF THE NEW TABLES
def host_slot_fields(data):
    return {
        "valid": (data >> 155) & 1,
        "family": (data >> 154) & 1,
        "vrf": (data >> 146) & 0xFF,
        "result": (data >> 128) & 0x3FFFF,
        "addr": data & ((1 << 128) - 1),
    }


def lp_fields(data):
    return {
        "valid": (data >> 162) & 1,
        "vrf": (data >> 154) & 0xFF,
        "length": (data >> 146) & 0xFF,
        "result": (data >> 128) & 0x3FFFF,
        "prefix": data & ((1 << 128) - 1),
    }


async def read_buckets(env, buckets, tag=0x6400):
    """MEM_READ of every slot of the given (way, bucket) pairs: {(way, bucket, slot): MemWord}."""
    words = {}
    for way, bucket in sorted(set(buckets)):
        for slot in range(4):
            words[(way, bucket, slot)] = await read_word(env, MEM_HOST_SLOT0 + 4 * way + slot, bucket, tag=tag)
    return words


def holders(words):
    """{(vrf, family, address): [(way, bucket, slot)]} of the valid clean slots."""
    found = {}
    for where, word in words.items():
        if word.uncorrectable:
            continue
        data = secded.decode(word.data, word.check, word.width)[0]
        fields = host_slot_fields(data)
        if fields["valid"]:
            found.setdefault((fields["vrf"], fields["family"], fields["addr"]), []).append(where)
    return found


async def find_host_slot(env, route):
    """(memory id, bucket, MemWord) of the slot that holds a host route."""
    buckets = host_buckets(route.vrf, route.family, route.prefix, SIZES[env.size]["host_buckets"])
    words = await read_buckets(env, [(0, buckets[0]), (1, buckets[1])])
    found = holders(words).get((route.vrf, route.family, route.prefix), [])
    assert len(found) == 1, f"host route {route.prefix:#x} found in slots {found}, expected exactly one"
    way, bucket, slot = found[0]
    return MEM_HOST_SLOT0 + 4 * way + slot, bucket, words[found[0]]


def keys_after(env, first_key, status=None, where=None):
    """Checked records from key number first_key on, optionally of one status and for which
    where(record) holds."""
    out = []
    for record in env.sb.records:
        if record.number < first_key or not record.checked or record.key is None:
            continue
        if status is not None and record.result.status != status:
            continue
        if where is not None and not where(record):
            continue
        out.append(record)
    return out


# CASE 1: HOST TABLE
@cocotb.test()
async def host_slot_errors(dut):
    """One bit in the slot of an IPv4 host route changes nothing and logs one merged entry.
    Two bits in the slot of an IPv6 host route give LOOKUP_ERROR to every key that reads
    that bucket and to no other key, and log one uncorrectable entry."""
    env = new_env(dut, seed=501)
    loader = await start(env)
    rng = env.rng
    trie = [
        Route(0, V4, 0, 0, KIND_NEXT_HOP, 1),
        Route(0, V4, 16, ipv4(10, 1, 0, 0), KIND_NEXT_HOP, 2),
        Route(0, V6, 32, DOC6, KIND_NEXT_HOP, 3),
    ]
    hosts4 = [Route(0, V4, 32, ipv4(10, 1, low >> 8, low & 0xFF), KIND_NEXT_HOP, 4 + n % 28) for n, low in enumerate(rng.sample(range(1, 65536), 24))]
    hosts6 = [Route(0, V6, 128, DOC6 | rng.getrandbits(64), KIND_NEXT_HOP, 4 + n) for n in range(8)]
    await loader.routes(trie + hosts4 + hosts6)
    regions = [(route.vrf, route.family, route.prefix, route.length) for route in hosts4 + hosts6]
    regions += [(0, V4, ipv4(10, 1, 0, 0), 16)] * 16 + [(0, V6, DOC6, 32)] * 16
    traffic = Traffic(env, AimedKeys(rng, regions, vrfs=[0]), depth=64).start()
    await env.clocks(500)

    # One bit
    target4 = hosts4[3]
    mem, bucket, clean = await find_host_slot(env, target4)
    await clear_logs(env)
    inject = await env.command(mem_inject(mem, bucket, 7, tag=0x5101))
    assert inject.status == ST_OK, f"MEM_INJECT completed {inject.status_name}"
    await env.clocks(2_000)
    hits = keys_after(env, inject.commit_point, RES_FORWARD, lambda r: r.key.lookup_addr() == target4.prefix and r.result.source == SRC_HOST)
    uncorrectable, corrected, status = await drain_logs(env)
    env.log.info("host one bit: memory %d bucket %d, %d keys hit the route, logs %s %s", mem, bucket, len(hits), uncorrectable, corrected)
    assert hits, "no key hit the host route after the single-bit inject"
    assert not uncorrectable, f"uncorrectable log entries after a single-bit inject: {uncorrectable}"
    assert places(corrected) == [(mem, bucket)], f"corrected log {places(corrected)}, expected one entry for ({mem}, {bucket})"
    assert corrected[0]["uncorrectable"] == 0 and corrected[0]["repeat"] >= 1
    word = await read_word(env, mem, bucket, tag=0x5102)
    assert secded.decode(word.data, word.check, word.width)[0] == clean.data, "the slot no longer decodes to its route"
    await write_word(env, mem, bucket, clean.data, clean.check, encode=False, tag=0x5103)

    # Two bits
    target6 = hosts6[2]
    mem6, bucket6, clean6 = await find_host_slot(env, target6)
    await clear_logs(env)
    inject = await env.command(mem_inject(mem6, bucket6, 3, 150, tag=0x5104))
    assert inject.status == ST_OK
    await env.clocks(3_000)
    way = (mem6 - MEM_HOST_SLOT0) // 4
    buckets = SIZES[env.size]["host_buckets"]

    def reads_bucket(record):
        vrf = record.key.vrf
        return host_buckets(vrf, record.key.family, record.key.lookup_addr(), buckets)[way] == bucket6

    errors = keys_after(env, inject.commit_point, RES_LOOKUP_ERROR)
    readers = keys_after(env, inject.commit_point, where=reads_bucket)
    others = keys_after(env, inject.commit_point, RES_FORWARD)
    uncorrectable, corrected, status = await drain_logs(env)
    env.log.info(
        "host two bits: memory %d bucket %d, %d keys read the bucket, %d LOOKUP_ERROR, %d forwarded, logs %s %s",
        mem6, bucket6, len(readers), len(errors), len(others), uncorrectable, corrected,
    )
    assert readers and len(errors) == len(readers), f"{len(readers)} keys read the bucket, {len(errors)} got LOOKUP_ERROR"
    assert len(others) > 10 * len(errors), "keys of other buckets did not keep forwarding"
    assert places(uncorrectable) == [(mem6, bucket6)], f"uncorrectable log {places(uncorrectable)}"
    assert uncorrectable[0]["uncorrectable"] == 1
    assert not corrected, f"corrected log entries after a double-bit inject: {corrected}"

    # Repair, then every key forwards again
    repaired = await write_word(env, mem6, bucket6, clean6.data, clean6.check, encode=False, tag=0x5105)
    await env.clocks(1_500)
    after = keys_after(env, repaired.commit_point, where=reads_bucket)
    assert after and all(record.result.status != RES_LOOKUP_ERROR for record in after)
    await finish(env, traffic)


# CASE 2: LONG-PREFIX COMPARE ARRAY
async def read_until_clean(env, mem, addr, clean, since_cycle, tag):
    """Poll MEM_READ until the word reads back as the clean codeword. Returns the clocks
    from since_cycle to the completion of the first clean read."""
    while True:
        word = await read_word(env, mem, addr, tag=tag)
        if (word.data, word.check) == (clean.data, clean.check):
            return env.cycle - since_cycle
        assert env.cycle - since_cycle <= REPAIR_BOUND, (
            f"memory {mem} word {addr} still reads data {word.data:#x} check {word.check:#x} "
            f"{env.cycle - since_cycle} clocks after the inject"
        )


@cocotb.test()
async def long_prefix_errors(dut):
    """DR-14: one and two bits in a compare entry under full traffic. One bit changes no
    result. Two bits may give LOOKUP_ERROR only to IPv6 keys without a host route, and
    only until the entry is reloaded. The reload shows in MEM_READ within REPAIR_BOUND."""
    env = new_env(dut, seed=502)
    loader = await start(env)
    rng = env.rng
    base = DOC6 | (0x0001 << 80)
    trie = [Route(0, V6, 0, 0, KIND_NEXT_HOP, 1), Route(0, V6, 48, base, KIND_NEXT_HOP, 2), Route(0, V4, 0, 0, KIND_NEXT_HOP, 3)]
    longs = []
    for number in range(12):
        length = rng.randint(65, 127)
        prefix = (base | rng.getrandbits(80)) >> (128 - length) << (128 - length)
        longs.append(Route(0, V6, length, prefix, KIND_NEXT_HOP, 4 + number))
    hosts = [Route(0, V6, 128, route.prefix | 1, KIND_NEXT_HOP, 20 + n) for n, route in enumerate(longs[:4])]
    await loader.routes(trie + longs + hosts)
    regions = [(0, V6, route.prefix, route.length) for route in longs] * 3
    regions += [(0, V6, route.prefix, 128) for route in hosts] + [(0, V6, base, 48)] * 4
    traffic = Traffic(env, AimedKeys(rng, regions, vrfs=[0], miss_share=0.02), depth=64).start()
    await env.clocks(500)

    # The entry of one long prefix and its golden copy
    entries = {}
    for addr in range(SIZES[env.size]["long_prefix"]):
        word = await read_word(env, MEM_LP_ARRAY, addr, tag=0x5200)
        assert not word.syndrome, f"compare entry {addr} reads syndrome {word.syndrome:#x} before any inject"
        fields = lp_fields(word.data)
        if fields["valid"]:
            entries[(fields["vrf"], fields["length"], fields["prefix"])] = (addr, word)
    assert len(entries) == len(longs), f"{len(entries)} valid compare entries for {len(longs)} long prefixes"
    target = longs[5]
    addr, clean = entries[(0, target.length, target.prefix)]
    golden = await read_word(env, MEM_LP_GOLDEN, addr, tag=0x5201)
    assert (golden.data, golden.check) == (clean.data, clean.check), "golden copy differs from the compare entry"
    high_bit = 127 - rng.randrange(target.length - 64)  # a bit the compare uses

    # One bit
    await clear_logs(env)
    inject = await env.command(mem_inject(MEM_LP_ARRAY, addr, high_bit, tag=0x5202))
    assert inject.status == ST_OK
    one_bit_clocks = await read_until_clean(env, MEM_LP_ARRAY, addr, clean, env.cycle, 0x5203)
    await env.clocks(1_000)
    hits = keys_after(env, inject.commit_point, RES_FORWARD, lambda r: r.result.source == SRC_LONG_PREFIX)
    uncorrectable, corrected, status = await drain_logs(env)
    env.log.info("long prefix one bit: entry %d bit %d, clean after %d clocks, %d long-prefix hits, logs %s %s",
                 addr, high_bit, one_bit_clocks, len(hits), uncorrectable, corrected)
    assert hits, "no key matched a long prefix after the inject"
    assert not uncorrectable, f"uncorrectable log entries after a single-bit inject: {uncorrectable}"
    assert places(corrected) == [(MEM_LP_ARRAY, addr)], f"corrected log {places(corrected)}"

    # Two bits
    await clear_logs(env)
    inject = await env.command(mem_inject(MEM_LP_ARRAY, addr, high_bit, 130, tag=0x5204))
    assert inject.status == ST_OK
    two_bit_clocks = await read_until_clean(env, MEM_LP_ARRAY, addr, clean, env.cycle, 0x5205)
    await env.clocks(1_000)

    def exposed(record):
        key = record.key
        return key.family == V6 and env.model.head.route_get(key.vrf, V6, 128, key.lookup_addr()) is None

    window = keys_after(env, inject.commit_point, where=exposed)
    errors = [record for record in window if record.result.status == RES_LOOKUP_ERROR]
    first_clean = next((record.number for record in window if record.result.status != RES_LOOKUP_ERROR), None)
    uncorrectable, corrected, status = await drain_logs(env)
    env.log.info(
        "long prefix two bits: clean after %d clocks, %d IPv6 keys without a host route after the inject, "
        "%d LOOKUP_ERROR, first clean key %s, logs %s %s",
        two_bit_clocks, len(window), len(errors), first_clean, uncorrectable, corrected,
    )
    assert first_clean is not None, "no IPv6 key without a host route forwarded after the inject"
    # Only a key compare starts the reload, so the first IPv6 key at or after the inject's
    # commit point meets the broken entry.
    first_ipv6 = keys_after(env, inject.commit_point, where=lambda record: record.key.family == V6)[0]
    if exposed(first_ipv6):
        assert first_ipv6.result.status == RES_LOOKUP_ERROR, f"key {first_ipv6.number}, the first IPv6 key after the inject, forwarded"
    assert all(record.number < first_clean for record in errors), "LOOKUP_ERROR after a key that saw the reloaded entry"
    assert places(uncorrectable) == [(MEM_LP_ARRAY, addr)], f"uncorrectable log {places(uncorrectable)}"
    assert uncorrectable[0]["uncorrectable"] == 1
    await finish(env, traffic)


# CASE 3: ACL NODE BANK AND RULE LANE
def acl_path(tree, key, port_class):
    """Node words (level, address) that a key's walk reads below the root, and the leaf's
    (row, slot mask) or None, by the walk of the specification."""
    node = tree.root_node
    level = 1
    path = []
    while node & 3 == 1:
        index = 0
        for number in range(3):
            cut = (node >> (2 + 14 * number)) & 0x3FFF
            width, offset, field_id = cut & 0xF, (cut >> 4) & 0x7F, cut >> 11
            if width:
                index = (index << width) | ((key_field(key, field_id, port_class) >> offset) & ((1 << width) - 1))
        level += 1
        addr = ((node >> 44) & 0xFFF) + index
        path.append((level, addr))
        node = tree.nodes.get((level, addr), 0)
    if node & 3 == 2:
        return path, ((node >> 2) & 0x7FF, (node >> 13) & 0xFFFF)
    return path, None


@cocotb.test()
async def acl_errors(dut):
    """Two bits in a level-2 node of the IPv4 tree and in a rule lane of the IPv6 tree give
    LOOKUP_ERROR to the keys whose walk reads that word and to no other key. One bit in
    either changes nothing and logs one corrected entry."""
    env = new_env(dut, seed=503)
    loader = await start(env)
    rng = env.rng
    await loader.routes([Route(0, V4, 0, 0, KIND_NEXT_HOP, 1), Route(0, V6, 0, 0, KIND_NEXT_HOP, 2)])
    hops = range(1, NEXT_HOPS + 1)
    rules4 = random_rules(rng, V4, 48, 1, hops)
    rules6 = random_rules(rng, V6, 24, 201, hops)
    builder = AclTreeBuilder(AclSpace(env.size), rng)
    tree4 = builder.build(1, 0, V4, rules4, AclAction(qos=1))
    tree6 = builder.build(2, 0, V6, rules6, AclAction(qos=2))
    await loader.run(tree4.commands() + tree6.commands())
    await env.set_profile(0, profile_word(acl4_enable=1, acl4_table=1, acl6_enable=1, acl6_table=2, port_class=PORT_CLASS))
    env.log.info("trees: IPv4 depth %d %d leaves, IPv6 depth %d %d leaves", tree4.depth, tree4.leaves, tree6.depth, tree6.leaves)

    # Targets: a level-2 node on the path of an IPv4 rule, a lane of an IPv6 leaf
    node_rule = lane_rule = None
    for rule in rules4:
        path, _ = acl_path(tree4, key_for_rule(rng, rule), PORT_CLASS)
        if path:
            node_rule, node_at = rule, path[0]
            break
    for rule in rules6:
        _, leaf = acl_path(tree6, key_for_rule(rng, rule), PORT_CLASS)
        if leaf is not None:
            row, mask = leaf
            slot = next(slot for slot in range(16) if (mask >> slot) & 1)
            lane_rule, lane_at = rule, (slot_lane(V6, slot)[0], row)
            break
    assert node_rule is not None and lane_rule is not None, "the trees have no level-2 node or no IPv6 leaf"
    level, node_addr = node_at
    node_mem = MEM_ACL_L2 + level - 2
    lane, row = lane_at
    lane_mem = MEM_ACL_LANE0 + lane
    node_word = tree4.nodes.get(node_at, 0)  # a child never written is an empty word
    lane_word = tree6.lane_words()[(row, lane)]

    routes = KeyMaker(rng, [Route(0, V4, 0, 0), Route(0, V6, 0, 0)], [0])
    mixed = MixedKeyMaker(rng, routes, {V4: (rules4, [0]), V6: (rules6, [0])}, acl_share=0.6, vrfs=[0])

    def through(rule, tree, check):
        # A key of the rule whose walk passes the planted word, when one is found quickly
        for _ in range(20):
            key = key_for_rule(rng, rule)
            if check(*acl_path(tree, key, PORT_CLASS)):
                break
        return key

    def maker():
        key = mixed()
        draw = rng.random()
        if draw < 0.15:
            aimed = through(node_rule, tree4, lambda path, leaf: node_at in path)
        elif draw < 0.3:
            aimed = through(lane_rule, tree6, lambda path, leaf: leaf is not None and leaf[0] == row and any(
                (leaf[1] >> slot) & 1 and slot_lane(V6, slot)[0] == lane for slot in range(16)))
        else:
            return key
        aimed.tag = key.tag
        return aimed

    traffic = Traffic(env, maker, depth=64).start()
    await env.clocks(500)

    async def planted(mem, addr, bits, tag):
        await clear_logs(env)
        inject = await env.command(mem_inject(mem, addr, *bits, tag=tag))
        assert inject.status == ST_OK, f"MEM_INJECT of memory {mem} word {addr} completed {inject.status_name}"
        await env.clocks(2_000)
        errors = keys_after(env, inject.commit_point, RES_LOOKUP_ERROR)
        applied = keys_after(env, inject.commit_point, where=lambda record: record.result.status != RES_LOOKUP_ERROR)
        uncorrectable, corrected, status = await drain_logs(env)
        env.log.info("ACL memory %d word %d bits %s: %d LOOKUP_ERROR, %d other keys, logs %s %s",
                     mem, addr, bits, len(errors), len(applied), uncorrectable, corrected)
        return errors, applied, uncorrectable, corrected

    async def restore(mem, addr, data, tag):
        completion = await write_word(env, mem, addr, data, tag=tag)
        assert completion.status == ST_OK

    # Two bits in the node, then in the lane
    errors, applied, uncorrectable, corrected = await planted(node_mem, node_addr, (5, 40), 0x5301)
    assert errors and len(applied) > len(errors), f"{len(errors)} LOOKUP_ERROR, {len(applied)} other keys"
    assert places(uncorrectable) == [(node_mem, node_addr)], f"uncorrectable log {places(uncorrectable)}"
    await restore(node_mem, node_addr, node_word, 0x5302)
    errors, applied, uncorrectable, corrected = await planted(lane_mem, row, (12, 301), 0x5303)
    assert errors and len(applied) > len(errors), f"{len(errors)} LOOKUP_ERROR, {len(applied)} other keys"
    assert places(uncorrectable) == [(lane_mem, row)], f"uncorrectable log {places(uncorrectable)}"
    await restore(lane_mem, row, lane_word, 0x5304)

    # One bit in each
    for mem, addr, data, bit, tag in ((node_mem, node_addr, node_word, 6, 0x5305), (lane_mem, row, lane_word, 200, 0x5307)):
        errors, applied, uncorrectable, corrected = await planted(mem, addr, (bit,), tag)
        assert not errors, f"{len(errors)} LOOKUP_ERROR after one bit in memory {mem} word {addr}"
        assert not uncorrectable, f"uncorrectable log {uncorrectable}"
        assert places(corrected) == [(mem, addr)], f"corrected log {places(corrected)}, expected ({mem}, {addr})"
        await restore(mem, addr, data, tag + 1)
    hits = keys_after(env, 0, where=lambda record: record.result.acl_hit)
    assert len(hits) > 1_000, f"only {len(hits)} keys matched a rule"
    await finish(env, traffic)


# CASE 4: COUNTERS
@cocotb.test()
async def counter_errors(dut):
    """DR-10 and DR-12 on the counters: one bit in a rule and a next-hop counter hit every
    clock keeps the totals exact; two bits make reads return ECC_ERROR until a clearing
    read, after which the counts are exact again."""
    env = new_env(dut, seed=504)
    loader = await start(env)
    rng = env.rng
    hop = 5
    await loader.routes([Route(0, V4, 16, ipv4(10, 1, 0, 0), KIND_NEXT_HOP, hop), Route(0, V4, 0, 0, KIND_NEXT_HOP, 2)])
    hot = AclRule(
        family=V4, rule_id=77, rank=0, action=AclAction(count=1, qos=6), dst_prefix=ipv4(10, 1, 0, 0), dst_len=16, proto=17, proto_mask=0xFF
    )
    rules = [hot] + random_rules(rng, V4, 20, 100, range(1, NEXT_HOPS + 1))
    tree = AclTreeBuilder(AclSpace(env.size), rng).build(9, 0, V4, rules, AclAction())
    await loader.run(tree.commands())
    await env.set_profile(0, profile_word(acl4_enable=1, acl4_table=9))

    def hot_key():
        return Key(
            dst_addr=ipv4(10, 1, 0, 0) | rng.getrandbits(16),
            src_addr=rng.getrandbits(32),
            proto=17,
            src_port=rng.getrandbits(16),
            dst_port=rng.getrandbits(16),
            pkt_len=rng.randint(64, 9000),
        )

    traffic = Traffic(env, hot_key, depth=64).start()
    await env.wait_until(lambda: env.sb.keys_accepted > 500, 5_000, "key flow")
    counters = [(MEM_RULE_COUNTER, 77), (MEM_NH_COUNTER, hop)]
    reads = []

    async def read_all(clear, tag):
        records = await env.run_commands([counter_read(mem, index, clear=clear, tag=tag + n) for n, (mem, index) in enumerate(counters)])
        reads.extend(records)
        return [record.completion.status for record in records]

    assert await read_all(False, 0x5400) == [ST_OK, ST_OK]

    # One bit in each
    await clear_logs(env)
    for n, (mem, index) in enumerate(counters):
        completion = await env.command(mem_inject(mem, index, 3 if n == 0 else 70, tag=0x5410 + n))
        assert completion.status == ST_OK
    for round_number in range(3):
        await env.clocks(rng.randint(200, 600))
        assert await read_all(round_number == 2, 0x5420 + 4 * round_number) == [ST_OK, ST_OK]
    uncorrectable, corrected, status = await drain_logs(env)
    env.log.info("counters one bit: logs %s %s", uncorrectable, corrected)
    assert not uncorrectable, f"uncorrectable log entries after single-bit injects: {uncorrectable}"
    assert set(counters) <= set(places(corrected)), f"corrected log {places(corrected)} lacks {counters}"

    # Two bits in each
    await clear_logs(env)
    for n, (mem, index) in enumerate(counters):
        completion = await env.command(mem_inject(mem, index, 1, 65 + n, tag=0x5430 + n))
        assert completion.status == ST_OK
    await env.clocks(300)
    assert await read_all(False, 0x5440) == [ST_ECC_ERROR, ST_ECC_ERROR]
    await env.clocks(300)
    assert await read_all(True, 0x5444) == [ST_ECC_ERROR, ST_ECC_ERROR]
    for round_number in range(3):
        await env.clocks(rng.randint(200, 600))
        assert await read_all(round_number == 1, 0x5450 + 4 * round_number) == [ST_OK, ST_OK]
    uncorrectable, corrected, status = await drain_logs(env)
    env.log.info("counters two bits: logs %s %s", uncorrectable, corrected)
    assert set(counters) <= set(places(uncorrectable)), f"uncorrectable log {places(uncorrectable)} lacks {counters}"
    await traffic.stop()
    final = await env.run_commands([counter_read(mem, index, clear=True, tag=0x5460 + n) for n, (mem, index) in enumerate(counters)])
    reads.extend(final)
    await check_counters(env)
    env.finish()
    checked = env.model.counter_reads_checked
    counted = [record.completion.counter_value()[0] for record in final]
    env.log.info("counters: %d reads, %d checked, final packets %s; %s", len(reads), checked, counted, env.sb.summary())
    assert checked == len(reads), f"{len(reads)} counter reads, {checked} checked against the model"
    assert min(counted) > 100, f"final packet counts {counted}: the counters were not hit often enough"


# CASE 5: DR-17
COLLIDE_VRF = 9
WAY0_BUCKETS = (3, 40)
WAY1_BUCKETS = (7, 51)


def shared_slots():
    return [(0, bucket) for bucket in WAY0_BUCKETS] + [(1, bucket) for bucket in WAY1_BUCKETS]


async def fill_shared(env, addresses, count):
    """Add colliding /32 routes one at a time until count are held. Returns the held
    routes and the addresses left over."""
    held = []
    spare = list(addresses)
    while len(held) < count and spare:
        route = Route(COLLIDE_VRF, V4, 32, spare.pop(0), KIND_NEXT_HOP, 1 + len(held) % NEXT_HOPS)
        completion = await env.command(route.add(tag=0x5500 + len(held)))
        if completion.status == ST_OK:
            held.append(route)
        else:
            assert completion.status == ST_TABLE_FULL, f"{route.prefix:#x} completed {completion.status_name}"
    return held, spare


def check_single_slots(env, words, routes, absent=(), skip=()):
    """Every present route of the list sits in exactly one slot of its own buckets, every
    absent one in none, and every valid slot holds a present route with its result."""
    found = holders(words)
    buckets = SIZES[env.size]["host_buckets"]
    for (vrf, family, address), where in found.items():
        result = env.model.head.route_get(vrf, family, 32, address)
        assert result is not None, f"slots {where} hold {address:#x}, which is not a present route"
        assert len(where) == 1, f"route {address:#x} sits in {len(where)} slots: {where}"
        way, bucket, slot = where[0]
        assert host_buckets(vrf, family, address, buckets)[way] == bucket, f"{address:#x} sits in a bucket of another address"
        data = secded.decode(words[where[0]].data, words[where[0]].check, words[where[0]].width)[0]
        assert host_slot_fields(data)["result"] == result, f"{address:#x} holds result {host_slot_fields(data)['result']:#x}"
    for route in routes:
        if route.prefix in skip:
            continue
        count = len(found.get((route.vrf, route.family, route.prefix), []))
        assert count == (0 if route.prefix in absent else 1), f"route {route.prefix:#x} found in {count} slots"
    return found


@cocotb.test()
async def dr17_cuckoo_abort(dut):
    """DR-17: fill two way-0 and two way-1 buckets to 15 routes, plant two bits in a slot of
    the bucket with the free slot, and add a route whose buckets are both full. The add
    must complete ECC_ERROR with no route in two slots, and after the slot is repaired a
    delete of every moved route leaves no match."""
    env = new_env(dut, seed=505, allow_table_full=True, allow_ecc_error=True)
    loader = await start(env)
    rng = env.rng
    buckets = SIZES[env.size]["host_buckets"]
    assert buckets == 64, "this test needs the small build"
    await loader.routes([Route(COLLIDE_VRF, V4, 0, 0, KIND_NEXT_HOP, 31)])
    addresses = colliding_host_addresses(rng, COLLIDE_VRF, buckets, set(WAY0_BUCKETS), set(WAY1_BUCKETS), 40)
    held, spare = await fill_shared(env, addresses, 15)
    assert len(held) == 15, f"only {len(held)} colliding routes held"
    regions = [(COLLIDE_VRF, V4, address, 32) for address in addresses] + [(COLLIDE_VRF, V4, ipv4(10, 0, 0, 0), 8)] * 8
    traffic = Traffic(env, AimedKeys(rng, regions, vrfs=[COLLIDE_VRF]), depth=64).start()
    await env.clocks(300)

    before = await read_buckets(env, shared_slots())
    placement = check_single_slots(env, before, held)
    free = [where for where, word in before.items() if not host_slot_fields(word.data)["valid"]]
    assert len(free) == 1, f"free slots {free} with 15 routes in 16 slots"
    free_way, free_bucket, _ = free[0]
    other_bucket = [bucket for way, bucket in shared_slots() if way == free_way and bucket != free_bucket][0]
    newcomer = next(address for address in spare if host_buckets(COLLIDE_VRF, V4, address, buckets)[free_way] == other_bucket)
    bad_where = next(where for where in before if where[:2] == (free_way, free_bucket) and where != free[0])
    bad_mem = MEM_HOST_SLOT0 + 4 * free_way + bad_where[2]
    bad_clean = before[bad_where]
    bad_route = host_slot_fields(bad_clean.data)["addr"]

    # Plant, then the add that must pass through the bucket
    inject = await env.command(mem_inject(bad_mem, free_bucket, 0, 1, tag=0x5520))
    assert inject.status == ST_OK
    route = Route(COLLIDE_VRF, V4, 32, newcomer, KIND_NEXT_HOP, 30)
    completion = await env.command(route.add(tag=0x5521))
    env.log.info("DR-17: add of %#x with both buckets full and bucket %d of way %d planted: %s",
                 newcomer, free_bucket, free_way, completion.status_name)
    assert completion.status == ST_ECC_ERROR, f"add through a planted bucket completed {completion.status_name}"
    await env.clocks(300)
    after = await read_buckets(env, shared_slots(), tag=0x6410)
    assert after[bad_where].uncorrectable, "the planted slot no longer reads uncorrectable"
    check_single_slots(env, after, held + [route], absent={newcomer}, skip={bad_route})
    moved = [
        address
        for (vrf, family, address), where in holders(after).items()
        if placement.get((vrf, family, address)) != where
    ]
    env.log.info("DR-17: routes moved before the abort: %s", [hex(address) for address in moved])

    # Repair the slot, then delete every moved route and one that did not move
    repaired = await write_word(env, bad_mem, free_bucket, bad_clean.data, bad_clean.check, encode=False, tag=0x5522)
    assert repaired.status == ST_OK
    repaired_words = await read_buckets(env, shared_slots(), tag=0x6420)
    check_single_slots(env, repaired_words, held + [route], absent={newcomer})
    steady = next(route.prefix for route in held if route.prefix not in moved and route.prefix != bad_route)
    deleted = moved + [steady]
    records = await env.run_commands([route_del(COLLIDE_VRF, V4, 32, address, tag=0x5530 + n) for n, address in enumerate(deleted)])
    assert all(record.completion.status == ST_OK for record in records), [record.completion.status_name for record in records]
    first_after = max(record.completion.commit_point for record in records)
    await env.clocks(1_500)
    final = await read_buckets(env, shared_slots(), tag=0x6430)
    check_single_slots(env, final, held + [route], absent=set(deleted) | {newcomer})
    stale = keys_after(env, first_after, where=lambda record: record.key.lookup_addr() in deleted and record.result.source == SRC_HOST)
    aimed = keys_after(env, first_after, where=lambda record: record.key.lookup_addr() in deleted)
    env.log.info("DR-17: %d keys to deleted routes after the deletes, %d with a host source", len(aimed), len(stale))
    assert aimed and not stale, f"{len(aimed)} keys to the deleted routes, {len(stale)} still matched a host route"
    await finish(env, traffic)


# CASE 6: EXHAUSTION
@cocotb.test()
async def exhaustion(dut):
    """A host add that finds its buckets full, a long-prefix add beyond the table and a
    trie add out of memory complete with their status, and every lookup stays unchanged."""
    env = new_env(dut, seed=506, allow_table_full=True, allow_out_of_memory=True)
    loader = await start(env)
    rng = env.rng
    buckets = SIZES[env.size]["host_buckets"]
    room = SIZES[env.size]["long_prefix"]
    await loader.routes([Route(COLLIDE_VRF, V4, 0, 0, KIND_NEXT_HOP, 31), Route(0, V6, 0, 0, KIND_NEXT_HOP, 30)])
    addresses = colliding_host_addresses(rng, COLLIDE_VRF, buckets, set(WAY0_BUCKETS), set(WAY1_BUCKETS), 40)
    regions = [(COLLIDE_VRF, V4, address, 32) for address in addresses] + [(0, V6, DOC6, 32)] * 8
    maker = AimedKeys(rng, regions, vrfs=[COLLIDE_VRF])
    traffic = Traffic(env, maker, depth=64).start()

    # Host buckets
    held, _ = await fill_shared(env, addresses[:30], 17)
    refused = [address for address in addresses[:30] if address not in {route.prefix for route in held}]
    spare = addresses[30:]
    env.log.info("host: %d colliding routes held, %d refused with TABLE_FULL", len(held), len(refused))
    assert refused, "no colliding add found its buckets full"
    assert len(held) <= 16
    if len(held) == 16:
        records = await env.run_commands([route_add(COLLIDE_VRF, V4, 32, address, index=3, tag=0x5600 + n) for n, address in enumerate(spare[:4])])
        assert all(record.completion.status == ST_TABLE_FULL for record in records), "an add into 16 full shared slots did not find the table full"
        refused += spare[:4]
    words = await read_buckets(env, shared_slots())
    check_single_slots(env, words, held, absent=set(refused))

    # Long-prefix table
    longs = []
    for number in range(room + 3):
        length = 65 + (number * 7) % 63
        prefix = (DOC6 | rng.getrandbits(96)) >> (128 - length) << (128 - length)
        longs.append(Route(0, V6, length, prefix, KIND_NEXT_HOP, 1 + number % NEXT_HOPS))
        maker.regions.append((0, V6, prefix, length))
    records = await loader.run([route.add() for route in longs], require_ok=False)
    statuses = [record.completion.status for record in records]
    env.log.info("long prefix: statuses %s", statuses)
    assert statuses == [ST_OK] * room + [ST_TABLE_FULL] * 3, f"long-prefix adds completed {statuses}"

    # Trie out of memory
    filler = Filler(env, maker)
    level_two = [(vrf, family, 12, base, 1 + vrf % NEXT_HOPS) for family, base in ((V4, ipv4(10, 0, 0, 0)), (V6, DOC6)) for vrf in range(10, 256)]
    full = await filler.add(level_two)
    assert full, f"no OUT_OF_MEMORY after {len(filler.added)} trie routes"
    retries = await env.run_commands([route_add(*route[:4], index=route[4], tag=0x5610 + n) for n, route in enumerate(filler.refused[:3])])
    assert all(record.completion.status == ST_OUT_OF_MEMORY for record in retries), [record.completion.status_name for record in retries]
    await env.clocks(2_000)
    env.log.info("trie: %d routes added, %d refused; %s", len(filler.added), len(filler.refused), env.sb.summary())

    def in_refused(record):
        key = record.key
        for vrf, family, length, prefix, _ in filler.refused:
            shift = (32 if family == V4 else 128) - length
            if (key.vrf, key.family) == (vrf, family) and key.lookup_addr() >> shift == prefix >> shift:
                return True
        return False

    refused_keys = keys_after(env, 0, where=in_refused)
    assert refused_keys, "no key was aimed at a refused trie route"
    await finish(env, traffic)


# CASE 7: RESET
async def first_cycle_release(env, key, command):
    """Release rst_n with a CSR read of ID, a key and a one-beat command all presented in
    the first cycle. Returns (ID read, response, clocks to arready)."""
    dut = env.dut
    await RisingEdge(dut.clk)
    dut.s_csr_axil_araddr.value = CSR_ID
    dut.s_csr_axil_arprot.value = 0
    dut.s_csr_axil_arvalid.value = 1
    dut.s_key_axis_tdata.value = key.encode()
    dut.s_key_axis_tlast.value = 1
    dut.s_key_axis_tvalid.value = 1
    dut.s_cmd_axis_tdata.value = command.beat_values()[0]
    dut.s_cmd_axis_tlast.value = 1
    dut.s_cmd_axis_tvalid.value = 1
    env.sb.key_queued(key)
    record = env.sb.command_queued(command)
    dut.rst_n.value = 1
    env.in_reset = False
    edges = 0
    accepted_after = None
    while accepted_after is None:
        await RisingEdge(dut.clk)
        edges += 1
        if edges == 1:
            assert int(dut.s_key_axis_tvalid.value) and int(dut.s_cmd_axis_tvalid.value) and int(dut.s_csr_axil_arvalid.value)
        if int(dut.s_csr_axil_arready.value):
            accepted_after = edges
        assert edges <= 64, "the CSR port did not accept a read within 64 cycles of reset"
    beat = None
    for _ in range(64):
        channel = env.csr.read_if.r_channel
        if not channel.empty():
            beat = channel.recv_nowait()
            break
        await RisingEdge(dut.clk)
    assert beat is not None, "no read response within 64 cycles of the first CSR read after reset"
    return int(beat.rdata), int(beat.rresp), accepted_after, record


@cocotb.test()
async def reset_with_units(dut):
    """Reset in mid-traffic with host, long-prefix and ACL tables loaded and counters
    running. After init every table is empty and every counter zero, and a key, a command
    and a CSR read presented in the first cycle after reset behave as specified."""
    env = new_env(dut, seed=507)
    loader = await start(env)
    rng = env.rng
    base = DOC6 | (0x0002 << 80)
    hosts = [Route(0, V4, 32, ipv4(10, 3, 0, n), KIND_NEXT_HOP, 4 + n) for n in range(8)]
    hosts += [Route(0, V6, 128, base | n, KIND_NEXT_HOP, 12 + n) for n in range(4)]
    longs = [Route(0, V6, 80 + 8 * n, base | (0xABC << (40 - 8 * n)), KIND_NEXT_HOP, 20 + n) for n in range(4)]
    trie = [Route(0, V4, 16, ipv4(10, 3, 0, 0), KIND_NEXT_HOP, 1), Route(0, V6, 48, base, KIND_NEXT_HOP, 2)]
    await loader.routes(trie + hosts + longs)
    rules4 = random_rules(rng, V4, 30, 1, range(1, NEXT_HOPS + 1))
    rules6 = random_rules(rng, V6, 12, 201, range(1, NEXT_HOPS + 1))
    builder = AclTreeBuilder(AclSpace(env.size), rng)
    tree4 = builder.build(1, 0, V4, rules4, AclAction(qos=1, count=1))
    tree6 = builder.build(2, 0, V6, rules6, AclAction(qos=2))
    await loader.run(tree4.commands() + tree6.commands())
    acl_profile = profile_word(acl4_enable=1, acl4_table=1, acl6_enable=1, acl6_table=2, port_class=PORT_CLASS)
    await env.set_profile(0, acl_profile)
    host_mem, host_bucket, _ = await find_host_slot(env, hosts[2])
    node_at = sorted(tree4.nodes)[0] if tree4.nodes else (2, 0)

    routes = KeyMaker(rng, hosts + longs + trie, [0])
    maker = MixedKeyMaker(rng, routes, {V4: (rules4, [0]), V6: (rules6, [0])}, acl_share=0.5, vrfs=[0])
    traffic = Traffic(env, maker, depth=64).start()
    env.set_result_backpressure(ready_random(rng, 0.8))
    await env.clocks(1_500)
    counted = [rule.rule_id for rule in rules4 if rule.action.count][:4]
    busy = [route_add(0, V4, 32, ipv4(10, 3, 1, n), index=3, tag=0x5700 + n) for n in range(6)]
    busy += [counter_read(MEM_RULE_COUNTER, rule_id, tag=0x5710 + n) for n, rule_id in enumerate(counted)]
    for command in busy:
        env.send_command(command)
    await env.wait_until(lambda: env.sb.completed and env.sb.commands and len(env.sb.in_flight) > 10, 20_000, "commands and keys in flight")
    env.log.info("reset with %d keys and %d commands in flight", len(env.sb.in_flight), len(env.sb.commands))
    watch = await assert_reset(env, traffic)
    watch.stop()
    assert not watch.reset_errors, f"ports active during reset: {watch.reset_errors[:3]}"
    env.set_result_backpressure(None)

    # First cycle after reset: a key to a loaded host route, a counter read, and a CSR read
    first_key = Key(tag=0x7777, dst_addr=hosts[0].prefix, src_addr=rng.getrandbits(32), proto=17, pkt_len=100)
    first_command = counter_read(MEM_RULE_COUNTER, counted[0] if counted else 1, tag=0x5720)
    data, response, arready_after, record = await first_cycle_release(env, first_key, first_command)
    env.log.info("first-cycle read of ID gave %#x resp %d after %d clocks", data, response, arready_after)
    assert response == 0 and data == ID_VALUE, f"first-cycle ID read gave {data:#x} response {response}"
    assert arready_after <= 4, f"the first-cycle CSR read was accepted after {arready_after} cycles"
    status = await env.csr_read(CSR_STATUS)
    assert not status & STATUS_INIT_DONE, "INIT_DONE read 1 right after reset"
    await env.wait_init()
    await env.wait_until(lambda: record.done.is_set(), 5_000, "completion of the first-cycle command")
    await env.drain()
    assert record.completion.status == ST_OK and record.completion.counter_value() == (0, 0), (
        f"first-cycle COUNTER_READ gave {record.completion.status_name} {record.completion.counter_value()}"
    )
    first = env.sb.records[0]
    assert first.key.tag == 0x7777 and first.result.status == RES_NO_ROUTE, f"first key gave {first.result}"

    # Empty tables: raw words, then lookups with the ACL profile back on
    for mem, addr in ((host_mem, host_bucket), (MEM_ACL_L2 + node_at[0] - 2, node_at[1]), (MEM_ACL_ROOT, 2), (MEM_LP_ARRAY, 0)):
        word = await read_word(env, mem, addr, tag=0x5730)
        assert (word.data, word.check) == (0, 0), f"memory {mem} word {addr} reads {word.data:#x} {word.check:#x} after init"
    await env.set_profile(0, acl_profile)
    readd = await env.command(hosts[1].add(tag=0x5731))
    assert readd.status == ST_OK, f"re-add of a host route after reset completed {readd.status_name}"
    traffic = Traffic(env, maker, depth=64).start()
    await env.clocks(2_000)
    await traffic.stop()
    reads = await env.run_commands([counter_read(MEM_RULE_COUNTER, rule.rule_id, tag=0x5740 + n) for n, rule in enumerate(rules4[:8])])
    assert all(record.completion.counter_value() == (0, 0) for record in reads), "a rule counter counted with an empty ACL"
    after = keys_after(env, 0)
    sources = {(record.result.status, record.result.source) for record in after}
    acl_fields = [record for record in after if record.result.acl_hit or record.result.qos or record.result.rule_id]
    env.log.info("after reset: %d keys, (status, source) %s", len(after), sorted(sources))
    assert len(after) > 1_000
    assert not acl_fields, f"{len(acl_fields)} keys carry ACL fields with empty ACL tables"
    assert (RES_FORWARD, SRC_HOST) in sources, "the host route added after reset was not hit"
    assert all(source != SRC_LONG_PREFIX for _, source in sources), "a long-prefix route survived the reset"
    await check_counters(env)
    env.finish()
