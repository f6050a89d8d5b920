from collections import Counter

import cocotb

from acl_tree import AclSpace, AclTreeBuilder, key_for_rule, random_rules
from builder import Route, TableLoader, colliding_host_addresses, random_next_hop
from env import UaruEnv, ready_random
from review_support import alloc_free, read_word, write_word
from uaru_model import (
    Key,
    Result,
    UaruModel,
    acl_root,
    acl_rule,
    counter_read,
    ecmp_group,
    ecmp_member,
    flow_hash,
    mem_inject,
    mem_read,
    mem_write,
    profile_word,
    route_add,
    route_del,
    route_mod,
    secded,
)
from uaru_model.acl import F_DST_ADDR, F_PROTO, F_SRC_ADDR, AclAction, AclRoot, AclRule, acl_internal, acl_leaf
from uaru_model.consts import (
    ALL_UNITS,
    CSR_ECC_UNCORRECTABLE,
    CSR_ERRLOG_STATUS,
    CSR_HOST_ROUTES,
    CSR_LONG_PREFIX_ROUTES,
    FAMILY_IPV4,
    FAMILY_IPV6,
    KIND_ECMP,
    KIND_NEXT_HOP,
    MEM_ACL_L2,
    MEM_ACL_LANE0,
    MEM_ACL_ROOT,
    MEM_ECMP_GROUP,
    MEM_ECMP_MEMBER,
    MEM_NEXT_HOP,
    MEM_NH_COUNTER,
    MEM_ROUTE_RESULT,
    MEM_RULE_COUNTER,
    NUM_MEMS,
    RES_FORWARD,
    RES_LOOKUP_ERROR,
    SIZES,
    SRC_DEFAULT,
    ST_BAD_COMMAND,
    ST_ECC_ERROR,
    ST_EXISTS,
    ST_NOT_FOUND,
    ST_OK,
    mem_data_bits,
    mem_depth,
)
from uaru_model.hostlp import MEM_LP_ARRAY, MEM_LP_GOLDEN, host_buckets, host_slot, host_slot_mem, lp_entry

SRC_LONG_PREFIX = 3
SRC_HOST = 4
NEXT_HOPS = 32
MEMORY_IDS = 64
ADDRESS_LIMIT = 1 << 24


# SETUP
async def setup(dut, seed, **model_options):
    env = UaruEnv(dut, seed=seed, **model_options)
    await env.start()
    loader = TableLoader(env)
    await loader.next_hops({index: random_next_hop(env.rng) for index in range(1, NEXT_HOPS + 1)})
    return env, loader


async def default_routes(loader, vrf=0):
    """/0 routes to next hop 1 (IPv4) and 2 (IPv6), so a key that misses still forwards."""
    await loader.routes([Route(vrf, FAMILY_IPV4, 0, 0, KIND_NEXT_HOP, 1), Route(vrf, FAMILY_IPV6, 0, 0, KIND_NEXT_HOP, 2)])


def result_word(index):
    return (KIND_NEXT_HOP << 16) | index


def key_at(rng, family, vrf, addr, length=None):
    """A key inside addr/length (the exact address without a length)."""
    width = 32 if family == FAMILY_IPV4 else 128
    if length is not None and length < width:
        addr = (addr >> (width - length) << (width - length)) | rng.getrandbits(width - length)
    return Key(
        tag=rng.getrandbits(16),
        family=family,
        vrf=vrf,
        dst_addr=addr,
        src_addr=rng.getrandbits(128),
        src_port=rng.getrandbits(16),
        dst_port=rng.getrandbits(16),
        pkt_len=rng.randint(64, 1500),
    )


def lp_prefix(rng, length):
    return (0x2001_0DB8 << 96 | rng.getrandbits(96)) >> (128 - length) << (128 - length)


async def send_and_check(env, keys):
    """Send keys, wait for every result, and return the checked records of these keys."""
    first = env.sb.keys_accepted + env.keys_queued()
    env.send_keys(keys)
    await env.drain()
    records = [record for record in env.sb.records if record.number is not None and record.number >= first]
    assert all(record.checked for record in records), "results left unchecked"
    if env.sb.errors:
        raise AssertionError(f"{len(env.sb.errors)} scoreboard errors, first: {env.sb.errors[0]}")
    return records


def seen(records, source, next_hop):
    """Results of records that forwarded by source to next_hop."""
    return sum(
        1
        for record in records
        if record.result.status == RES_FORWARD and record.result.source == source and record.result.next_hop == next_hop
    )


async def expect_status(env, command, status):
    completion = await env.command(command)
    assert completion.status == status, f"{command} completed {completion.status_name}, expected status {status}"
    return completion


async def expect_word(env, mem, addr, data, what):
    word = await read_word(env, mem, addr)
    assert (word.data, word.syndrome) == (data, 0), (
        f"{what}: memory {mem} word {addr} reads {word.data:#x} syndrome {word.syndrome:#x}, expected {data:#x}"
    )


# ADDRESS RANGE
def pattern(rng, mem):
    return rng.getrandbits(mem_data_bits(mem)) | 1


def alias_addresses(depth):
    """Addresses at or above depth that a decoder dropping high bits would fold onto a word."""
    top = 1 << (depth - 1).bit_length()
    out = {depth, depth + 1, 2 * depth - 1, top, top + depth - 1, ADDRESS_LIMIT - 1, ADDRESS_LIMIT >> 1}
    return sorted(address for address in out if depth <= address < ADDRESS_LIMIT)


def folded_addresses(depth, addresses):
    """Every in-range word that an out-of-range address could alias to."""
    top = (depth - 1).bit_length()
    out = {0, depth - 1}
    for address in addresses:
        out.add(address % depth)
        for width in range(max(1, top - 2), top + 1):
            if address % (1 << width) < depth:
                out.add(address % (1 << width))
    return sorted(out)


async def range_check(env, mems):
    """MEM_READ, MEM_WRITE and MEM_INJECT at or above the depth of each memory complete
    BAD_COMMAND, and every in-range word they could fold onto keeps its value."""
    rng = env.rng
    refused = 0
    for mem in mems:
        depth = mem_depth(env.size, mem, ALL_UNITS)
        if depth == 0:
            for address in (0, 1, ADDRESS_LIMIT - 1):
                await expect_status(env, mem_read(mem, address), ST_BAD_COMMAND)
                await expect_status(env, mem_write(mem, address, 1), ST_BAD_COMMAND)
                await expect_status(env, mem_inject(mem, address, 0), ST_BAD_COMMAND)
                refused += 3
            continue
        outside = alias_addresses(depth)
        inside = folded_addresses(depth, outside)
        planted = {}
        for address in inside:
            planted[address] = pattern(rng, mem)
            await expect_status(env, mem_write(mem, address, planted[address]), ST_OK)
        for address in outside:
            await expect_status(env, mem_write(mem, address, pattern(rng, mem)), ST_BAD_COMMAND)
            await expect_status(env, mem_read(mem, address), ST_BAD_COMMAND)
            await expect_status(env, mem_inject(mem, address, 0, 1), ST_BAD_COMMAND)
            refused += 3
            if mem in (MEM_RULE_COUNTER, MEM_NH_COUNTER):
                await expect_status(env, counter_read(mem, address, clear=True), ST_BAD_COMMAND)
        for address in inside:
            await expect_word(env, mem, address, planted[address], "after refused accesses out of range")
        env.log.info("memory %d depth %d: %d addresses refused, %d words kept", mem, depth, len(outside), len(inside))
    return refused


@cocotb.test()
async def raw_range_refused(dut):
    """Raw accesses at or above every memory's depth, and to ids with no words."""
    env = UaruEnv(dut, seed=5101)
    await env.start()
    refused = await range_check(env, range(MEMORY_IDS))
    assert refused > 3 * MEMORY_IDS
    await env.check_counters()
    env.finish()


@cocotb.test()
async def raw_range_host_full(dut):
    """The host slot banks, the one table whose full-size depth (12,288 buckets) is no power of two."""
    env = UaruEnv(dut, seed=5102)
    await env.start()
    refused = await range_check(env, [host_slot_mem(way, slot) for way in range(2) for slot in range(4)])
    assert refused > 0
    env.finish()


# LONG-PREFIX TABLE
@cocotb.test()
async def raw_lp_array_unused(dut):
    """A compare entry written by MEM_WRITE in an unused entry is matched by keys, but the
    route commands do not see it, and the next insert takes the entry and overwrites it. Over
    an entry in use, the commands act on the golden route and replace the planted word."""
    env, loader = await setup(dut, seed=5201)
    rng = env.rng
    await default_routes(loader)
    vrf = 0
    prefix_a, prefix_b, prefix_c = lp_prefix(rng, 80), lp_prefix(rng, 96), lp_prefix(rng, 100)
    await expect_status(env, route_add(vrf, FAMILY_IPV6, 80, prefix_a, index=3), ST_OK)

    # Route B planted in entry 1, which the bitmap shows unused
    await expect_status(env, mem_write(MEM_LP_ARRAY, 1, lp_entry(vrf, 96, prefix_b, result_word(4))), ST_OK)
    assert await env.csr_read(CSR_LONG_PREFIX_ROUTES) == 1, "LONG_PREFIX_ROUTES changed by MEM_WRITE"
    keys = [key_at(rng, FAMILY_IPV6, vrf, prefix, length) for prefix, length in ((prefix_a, 80), (prefix_b, 96)) for _ in range(40)]
    records = await send_and_check(env, keys)
    assert seen(records, SRC_LONG_PREFIX, 4) == 40, "keys did not see the planted entry"
    assert seen(records, SRC_LONG_PREFIX, 3) == 40

    # Commands read only the golden copy of entries in use
    await expect_status(env, route_del(vrf, FAMILY_IPV6, 96, prefix_b), ST_NOT_FOUND)
    await expect_status(env, route_add(vrf, FAMILY_IPV6, 100, prefix_c, index=5), ST_OK)
    expected = lp_entry(vrf, 100, prefix_c, result_word(5))
    await expect_word(env, MEM_LP_ARRAY, 1, expected, "insert into the planted entry")
    await expect_word(env, MEM_LP_GOLDEN, 1, expected, "insert into the planted entry")
    await expect_status(env, route_add(vrf, FAMILY_IPV6, 96, prefix_b, index=6), ST_OK)
    assert await env.csr_read(CSR_LONG_PREFIX_ROUTES) == 3

    keys = [key_at(rng, FAMILY_IPV6, vrf, prefix, length) for prefix, length in ((prefix_b, 96), (prefix_c, 100)) for _ in range(40)]
    records = await send_and_check(env, keys)
    assert seen(records, SRC_LONG_PREFIX, 4) == 0, "the overwritten planted entry still matched"
    assert seen(records, SRC_LONG_PREFIX, 6) == 40 and seen(records, SRC_LONG_PREFIX, 5) == 40

    # Over an entry in use, keys see the planted word until a command on the golden route writes it
    prefix_g = lp_prefix(rng, 88)
    await expect_status(env, mem_write(MEM_LP_ARRAY, 0, lp_entry(vrf, 88, prefix_g, result_word(10))), ST_OK)
    keys = [key_at(rng, FAMILY_IPV6, vrf, prefix, length) for prefix, length in ((prefix_a, 80), (prefix_g, 88)) for _ in range(40)]
    records = await send_and_check(env, keys)
    assert seen(records, SRC_LONG_PREFIX, 10) == 40 and seen(records, SRC_LONG_PREFIX, 3) == 0
    await expect_status(env, route_add(vrf, FAMILY_IPV6, 88, prefix_g, index=10), ST_OK)
    await expect_status(env, route_mod(vrf, FAMILY_IPV6, 80, prefix_a, index=11), ST_OK)
    await expect_word(env, MEM_LP_ARRAY, 0, lp_entry(vrf, 80, prefix_a, result_word(11)), "ROUTE_MOD over a planted entry")
    records = await send_and_check(env, keys)
    assert seen(records, SRC_LONG_PREFIX, 11) == 40 and seen(records, SRC_LONG_PREFIX, 10) == 40
    assert await env.csr_read(CSR_LONG_PREFIX_ROUTES) == 4
    await env.check_counters()
    env.finish()


@cocotb.test()
async def raw_lp_golden_in_use(dut):
    """A golden word written by MEM_WRITE into an entry in use is what the route commands
    find there, while keys keep the compare entry until a command rewrites it."""
    env, loader = await setup(dut, seed=5202)
    rng = env.rng
    await default_routes(loader)
    vrf = 0
    prefix_a, prefix_d, prefix_e, prefix_f = (lp_prefix(rng, length) for length in (80, 90, 110, 70))
    await expect_status(env, route_add(vrf, FAMILY_IPV6, 80, prefix_a, index=3), ST_OK)
    await expect_status(env, route_add(vrf, FAMILY_IPV6, 110, prefix_e, index=4), ST_OK)
    await expect_status(env, mem_write(MEM_LP_GOLDEN, 0, lp_entry(vrf, 90, prefix_d, result_word(7))), ST_OK)
    await expect_status(env, mem_write(MEM_LP_GOLDEN, 5, lp_entry(vrf, 70, prefix_f, result_word(9))), ST_OK)

    def traffic():
        pairs = ((prefix_a, 80), (prefix_d, 90), (prefix_e, 110), (prefix_f, 70))
        return [key_at(rng, FAMILY_IPV6, vrf, prefix, length) for prefix, length in pairs for _ in range(30)]

    records = await send_and_check(env, traffic())
    assert seen(records, SRC_LONG_PREFIX, 3) == 30, "keys lost the compare entry after a golden write"
    assert seen(records, SRC_LONG_PREFIX, 7) == 0, "keys matched a golden word"

    # Entry 0 now holds D for the commands, and entry 5 is unused
    await expect_status(env, route_del(vrf, FAMILY_IPV6, 80, prefix_a), ST_NOT_FOUND)
    await expect_status(env, route_add(vrf, FAMILY_IPV6, 90, prefix_d, index=7), ST_EXISTS)
    await expect_status(env, route_del(vrf, FAMILY_IPV6, 70, prefix_f), ST_NOT_FOUND)
    await expect_status(env, route_mod(vrf, FAMILY_IPV6, 90, prefix_d, index=8), ST_OK)
    await expect_word(env, MEM_LP_ARRAY, 0, lp_entry(vrf, 90, prefix_d, result_word(8)), "ROUTE_MOD of the golden route")
    await expect_status(env, route_add(vrf, FAMILY_IPV6, 70, prefix_f, index=9), ST_OK)
    await expect_word(env, MEM_LP_ARRAY, 2, lp_entry(vrf, 70, prefix_f, result_word(9)), "insert after a golden write")
    records = await send_and_check(env, traffic())
    assert seen(records, SRC_LONG_PREFIX, 8) == 30 and seen(records, SRC_LONG_PREFIX, 3) == 0

    await expect_status(env, route_del(vrf, FAMILY_IPV6, 90, prefix_d), ST_OK)
    await expect_word(env, MEM_LP_ARRAY, 0, 0, "ROUTE_DEL of the golden route")
    assert await env.csr_read(CSR_LONG_PREFIX_ROUTES) == 2
    records = await send_and_check(env, traffic())
    assert seen(records, SRC_LONG_PREFIX, 8) == 0 and seen(records, SRC_LONG_PREFIX, 9) == 30
    await env.check_counters()
    env.finish()


# HOST TABLE
@cocotb.test()
async def raw_host_slot(dut):
    """Host slots written by MEM_WRITE are matched by keys and found by the route commands,
    which modify and delete them in place. HOST_ROUTES counts only commands, and wraps."""
    env, loader = await setup(dut, seed=5301)
    rng = env.rng
    await default_routes(loader)
    vrf = 0
    buckets = SIZES[env.size]["host_buckets"]
    host4 = 10 << 24 | rng.getrandbits(24)
    bucket4 = host_buckets(FAMILY_IPV4, vrf, host4, buckets)[0]
    other4 = next(
        address
        for address in colliding_host_addresses(rng, vrf, buckets, [bucket4], range(buckets), 4)
        if address != host4
    )
    host6 = 0x2001_0DB8 << 96 | rng.getrandbits(96)
    bucket6 = host_buckets(FAMILY_IPV6, vrf, host6, buckets)[1]
    mem4, mem6 = host_slot_mem(0, 1), host_slot_mem(1, 2)
    await expect_status(env, mem_write(mem4, bucket4, host_slot(FAMILY_IPV4, vrf, host4, result_word(3))), ST_OK)
    await expect_status(env, mem_write(mem6, bucket6, host_slot(FAMILY_IPV6, vrf, host6, result_word(4))), ST_OK)
    assert await env.csr_read(CSR_HOST_ROUTES) == 0, "HOST_ROUTES changed by MEM_WRITE"

    def traffic():
        return [key_at(rng, FAMILY_IPV4, vrf, host4) for _ in range(30)] + [key_at(rng, FAMILY_IPV6, vrf, host6) for _ in range(30)]

    records = await send_and_check(env, traffic())
    assert seen(records, SRC_HOST, 3) == 30 and seen(records, SRC_HOST, 4) == 30, "keys did not see the planted slots"

    # The commands read the planted slots like any other
    await expect_status(env, route_add(vrf, FAMILY_IPV4, 32, host4, index=5), ST_EXISTS)
    await expect_status(env, route_add(vrf, FAMILY_IPV4, 32, other4, index=6), ST_OK)
    await expect_word(env, host_slot_mem(0, 0), bucket4, host_slot(FAMILY_IPV4, vrf, other4, result_word(6)), "insert beside a planted slot")
    await expect_status(env, route_mod(vrf, FAMILY_IPV4, 32, host4, index=7), ST_OK)
    await expect_word(env, mem4, bucket4, host_slot(FAMILY_IPV4, vrf, host4, result_word(7)), "ROUTE_MOD of a planted slot")
    records = await send_and_check(env, traffic())
    assert seen(records, SRC_HOST, 7) == 30

    await expect_status(env, route_del(vrf, FAMILY_IPV4, 32, host4), ST_OK)
    await expect_word(env, mem4, bucket4, 0, "ROUTE_DEL of a planted slot")
    await expect_status(env, route_del(vrf, FAMILY_IPV4, 32, host4), ST_NOT_FOUND)
    assert await env.csr_read(CSR_HOST_ROUTES) == 0
    await expect_status(env, route_del(vrf, FAMILY_IPV6, 128, host6), ST_OK)
    assert await env.csr_read(CSR_HOST_ROUTES) == 0xFFFFFFFF, "HOST_ROUTES did not wrap below zero"
    records = await send_and_check(env, traffic())
    assert seen(records, SRC_HOST, 7) == 0 and seen(records, SRC_HOST, 4) == 0
    await env.check_counters()
    env.finish()


# COUNTERS
@cocotb.test()
async def raw_counter_word(dut):
    """Keys count on from a counter word written by MEM_WRITE."""
    env, loader = await setup(dut, seed=5401)
    rng = env.rng
    vrf = 0
    await loader.routes([Route(vrf, FAMILY_IPV4, 8, 10 << 24, KIND_NEXT_HOP, 5)])
    packets, byte_count = (1 << 64) - 7, 1 << 40
    await expect_status(env, mem_write(MEM_NH_COUNTER, 5, packets | (byte_count << 64)), ST_OK)
    keys = [key_at(rng, FAMILY_IPV4, vrf, 10 << 24, 8) for _ in range(50)]
    records = await send_and_check(env, keys)
    read = await expect_status(env, counter_read(MEM_NH_COUNTER, 5), ST_OK)
    total_bytes = byte_count + sum(record.key.pkt_len for record in records)
    assert read.counter_value() == ((packets + 50) & ((1 << 64) - 1), total_bytes), (
        f"counter reads {read.counter_value()} after 50 keys on the written word"
    )
    env.finish()
    assert env.model.counter_reads_checked >= 1


# ALLOCATOR BLOCKS
@cocotb.test()
async def raw_free_blocks_overwritten(dut):
    """Every free word of trie levels 2 to 6 and of the route results filled by MEM_WRITE,
    some with double-bit errors, then routes inserted into the blocks. Keys read only what
    the inserts wrote, and the allocators do not notice the writes."""
    env, loader = await setup(dut, seed=5501)
    rng = env.rng
    before = await alloc_free(env)
    mems = list(range(1, 6)) + [MEM_ROUTE_RESULT]
    commands = []
    for mem in mems:
        width = mem_data_bits(mem)
        for address in range(mem_depth(env.size, mem)):
            data = rng.getrandbits(width)
            if address % 3:
                commands.append(mem_write(mem, address, data))
            else:
                commands.append(mem_write(mem, address, data, check=secded.encode(data, width) ^ 0x3, encode=False))
    await loader.run(commands)
    assert await alloc_free(env) == before, "ALLOC_FREE changed by MEM_WRITE"

    routes = {}
    for vrf in (0, 1):
        routes[(vrf, 0)] = Route(vrf, FAMILY_IPV4, 0, 0, KIND_NEXT_HOP, 1)
        for _ in range(60):
            length = rng.randint(1, 31)
            prefix = (10 << 24 | rng.getrandbits(24)) >> (32 - length) << (32 - length)
            routes[(vrf, length, prefix)] = Route(vrf, FAMILY_IPV4, length, prefix, KIND_NEXT_HOP, rng.randint(1, NEXT_HOPS))
    await loader.routes(list(routes.values()))
    after = await alloc_free(env)
    assert after != before, "the inserts took no blocks"

    env.set_result_backpressure(ready_random(rng, 0.8))
    keys = []
    for _ in range(1500):
        route = rng.choice(list(routes.values()))
        keys.append(key_at(rng, FAMILY_IPV4, route.vrf, route.prefix, route.length))
    records = await send_and_check(env, keys)
    errors = sum(1 for record in records if record.result.status == RES_LOOKUP_ERROR)
    assert errors == 0, f"{errors} keys read a planted word"
    await env.check_counters()
    env.finish()


# ACL ROWS AND NODES
@cocotb.test()
async def raw_acl_rows(dut):
    """An ACL tree whose rule lanes and nodes are all written by MEM_WRITE, and only its
    root by ACL_ROOT, classifies keys exactly as the rules say."""
    env, loader = await setup(dut, seed=5601)
    rng = env.rng
    await default_routes(loader)
    table, port_class = 9, 0x21
    builder = AclTreeBuilder(AclSpace(env.size), rng)
    rules = random_rules(rng, FAMILY_IPV4, 60, 1, range(1, NEXT_HOPS + 1), (), SIZES[env.size]["rule_counters"])
    tree = builder.build(table, 0, FAMILY_IPV4, rules, AclAction(qos=3))
    commands = [mem_write(MEM_ACL_LANE0 + lane, row, word) for (row, lane), word in sorted(tree.lane_words().items())]
    commands += [mem_write(MEM_ACL_L2 + level - 2, addr, word) for (level, addr), word in sorted(tree.nodes.items())]
    commands += [command for command in tree.commands() if command.opcode == 0x22]
    await loader.run(commands)
    await env.set_profile(0, profile_word(acl4_enable=1, acl4_table=table, port_class=port_class))
    keys = [key_for_rule(rng, rng.choice(rules), tag=number) for number in range(800)]
    records = await send_and_check(env, keys)
    hits = Counter(record.result.rule_id for record in records if record.result.acl_hit)
    env.log.info("%d keys hit %d rules", sum(hits.values()), len(hits))
    assert len(hits) > len(rules) // 2, "too few rules matched"
    await env.check_counters()
    env.finish()


# POINTERS BEYOND A TABLE
async def error_state(env):
    return [await env.csr_read(address) for address in (CSR_ECC_UNCORRECTABLE, CSR_ERRLOG_STATUS)]


async def plant_uncorrectable(env, mem, addr):
    """A double-bit error in the word that an out-of-range pointer would fold onto."""
    data = pattern(env.rng, mem)
    check = secded.encode(data, mem_data_bits(mem)) ^ 0x3
    await expect_status(env, mem_write(mem, addr, data, check=check, encode=False), ST_OK)


def errors_of(records, condition):
    """(keys meeting condition, how many of them gave LOOKUP_ERROR)."""
    chosen = [record for record in records if condition(record)]
    return len(chosen), sum(1 for record in chosen if record.result.status == RES_LOOKUP_ERROR)


@cocotb.test()
async def raw_commands_beyond(dut):
    """Route, group, member and ACL commands that carry an index beyond its table complete
    BAD_COMMAND and change nothing, and the last index in range is taken."""
    env, loader = await setup(dut, seed=5701)
    rng = env.rng
    vrf = 0
    next_hops = SIZES[env.size]["next_hop"]
    groups = SIZES[env.size]["ecmp_group"]
    members = SIZES[env.size]["ecmp_member"]
    counters = SIZES[env.size]["rule_counters"]
    await default_routes(loader)
    await loader.run([ecmp_member(members - 1, 9), ecmp_group(groups - 1, members - 1, 1)])
    route = Route(vrf, FAMILY_IPV4, 16, 10 << 24 | 1 << 16, KIND_NEXT_HOP, 3)
    await loader.routes([route])
    host6 = 0x2001_0DB8 << 96 | rng.getrandbits(96)
    prefix = lp_prefix(rng, 80)

    refused = [
        route_add(vrf, FAMILY_IPV4, 24, 10 << 24 | 2 << 8, index=next_hops),
        route_add(vrf, FAMILY_IPV4, 24, 10 << 24 | 2 << 8, kind=KIND_ECMP, index=groups),
        route_mod(vrf, FAMILY_IPV4, 16, route.prefix, index=0xFFFF),
        route_add(vrf, FAMILY_IPV4, 32, 10 << 24 | 3, index=next_hops),
        route_add(vrf, FAMILY_IPV6, 128, host6, kind=KIND_ECMP, index=groups),
        route_add(vrf, FAMILY_IPV6, 80, prefix, kind=KIND_ECMP, index=0xFFFF),
        ecmp_group(groups - 1, members - 8, 9),
        ecmp_group(4, members, 1),
        ecmp_member(members - 1, next_hops),
        acl_root(3, 0, AclRoot(default_action=AclAction(redirect=1, target=result_word(next_hops))).encode()),
        acl_rule(0, 0, FAMILY_IPV4, rule_word(7, AclAction(redirect=1, target=(KIND_ECMP << 16) | groups))),
        acl_rule(0, 0, FAMILY_IPV4, rule_word(counters, AclAction(count=1))),
    ]
    for command in refused:
        await expect_status(env, command, ST_BAD_COMMAND)
    await expect_word(env, MEM_ECMP_GROUP, groups - 1, (1 << 16) | (members - 1), "after a refused ECMP_GROUP")
    await expect_word(env, MEM_ECMP_MEMBER, members - 1, 9, "after a refused ECMP_MEMBER")
    await expect_status(env, route_mod(vrf, FAMILY_IPV4, 16, route.prefix, kind=KIND_ECMP, index=groups - 1), ST_OK)
    await expect_status(env, route_add(vrf, FAMILY_IPV4, 24, 10 << 24 | 2 << 8, index=next_hops - 1), ST_OK)
    await expect_status(env, acl_rule(0, 0, FAMILY_IPV4, rule_word(counters - 1, AclAction(count=1))), ST_OK)

    keys = [key_at(rng, FAMILY_IPV4, vrf, 10 << 24 | 1 << 16, 16) for _ in range(30)]
    keys += [key_at(rng, FAMILY_IPV4, vrf, 10 << 24 | 2 << 8, 24) for _ in range(30)]
    keys += [key_at(rng, FAMILY_IPV4, vrf, 10 << 24 | 3) for _ in range(10)]
    keys += [key_at(rng, FAMILY_IPV6, vrf, host6) for _ in range(10)] + [key_at(rng, FAMILY_IPV6, vrf, prefix, 80) for _ in range(10)]
    records = await send_and_check(env, keys)
    assert seen(records, 2, 9) == 30, "the route lost its group after refused commands"
    assert seen(records, 2, next_hops - 1) == 30
    await env.check_counters()
    env.finish()


def rule_word(rule_id, action):
    """A lane word whose half 0 holds one IPv4 rule that matches every key."""
    return AclRule(family=FAMILY_IPV4, rule_id=rule_id, rank=1, action=action).encode()


@cocotb.test()
async def raw_route_pointers_beyond(dut):
    """Host slots, compare entries, group words and member slots written by MEM_WRITE with
    a pointer beyond its table give LOOKUP_ERROR, count nothing and raise no error event,
    even where the word they would fold onto holds an uncorrectable error."""
    env, loader = await setup(dut, seed=5702)
    rng = env.rng
    vrf = 0
    buckets = SIZES[env.size]["host_buckets"]
    next_hops = SIZES[env.size]["next_hop"]
    groups = SIZES[env.size]["ecmp_group"]
    members = SIZES[env.size]["ecmp_member"]
    await default_routes(loader)
    await loader.run([ecmp_member(members - 8 + slot, 10 + slot) for slot in range(8)] + [ecmp_member(0, 11)])

    # Words beyond their tables, each reached by its own route
    host_nh = 10 << 24 | rng.getrandbits(24)
    host_kind = 10 << 24 | rng.getrandbits(24)
    lp_group = lp_prefix(rng, 90)
    words = [
        (host_slot_mem(0, 0), host_buckets(FAMILY_IPV4, vrf, host_nh, buckets)[0], host_slot(FAMILY_IPV4, vrf, host_nh, result_word(next_hops))),
        (host_slot_mem(1, 3), host_buckets(FAMILY_IPV4, vrf, host_kind, buckets)[1], host_slot(FAMILY_IPV4, vrf, host_kind, 3 << 16 | 5)),
        (MEM_LP_ARRAY, 4, lp_entry(vrf, 90, lp_group, (KIND_ECMP << 16) | groups)),
        (MEM_ECMP_GROUP, 5, ((8 + 1) << 16) | (members - 8)),
        (MEM_ECMP_GROUP, 6, (8 << 16) | (members - 8)),
        (MEM_ECMP_GROUP, 7, (1 << 16) | 0),
        (MEM_ECMP_MEMBER, 0, next_hops),
    ]
    for mem, addr, data in words:
        await expect_status(env, mem_write(mem, addr, data), ST_OK)
    routes = [Route(vrf, FAMILY_IPV4, 16, (10 << 24) | (group << 16), KIND_ECMP, group) for group in (5, 6, 7)]
    await loader.routes(routes)

    # Words that an aliasing decoder would read instead
    await plant_uncorrectable(env, MEM_NEXT_HOP, 0)
    await plant_uncorrectable(env, MEM_ECMP_GROUP, 0)
    before = await error_state(env)

    keys = [key_at(rng, FAMILY_IPV4, vrf, address) for address in (host_nh, host_kind) for _ in range(20)]
    keys += [key_at(rng, FAMILY_IPV6, vrf, lp_group, 90) for _ in range(20)]
    keys += [key_at(rng, FAMILY_IPV4, vrf, route.prefix, 16) for route in routes for _ in range(40)]
    records = await send_and_check(env, keys)
    for name, condition in (
        ("host slot next hop", lambda record: record.key.dst_addr == host_nh),
        ("host slot kind 3", lambda record: record.key.dst_addr == host_kind),
        ("compare entry group", lambda record: record.key.family == FAMILY_IPV6),
        ("group past the member slots", lambda record: record.key.dst_addr >> 16 == (10 << 8 | 5)),
        ("member slot next hop", lambda record: record.key.dst_addr >> 16 == (10 << 8 | 7)),
    ):
        count, errors = errors_of(records, condition)
        assert count and errors == count, f"{name}: {errors} of {count} keys gave LOOKUP_ERROR"
    count, errors = errors_of(records, lambda record: record.key.dst_addr >> 16 == (10 << 8 | 6))
    assert count == 40 and errors == 0, "a group that ends at the last member slot gave LOOKUP_ERROR"
    assert await error_state(env) == before, "a pointer beyond its table raised an error event"
    await expect_status(env, counter_read(MEM_NH_COUNTER, 0), ST_OK)
    await env.check_counters()
    env.finish()


@cocotb.test()
async def raw_acl_pointers_beyond(dut):
    """ACL roots, nodes and rules written by MEM_WRITE with a child block, leaf row, counted
    rule id or redirect target beyond its table give LOOKUP_ERROR to the keys that use them."""
    env, loader = await setup(dut, seed=5703)
    rng = env.rng
    await default_routes(loader)
    node_depth = mem_depth(env.size, MEM_ACL_L2, ALL_UNITS)
    rows = SIZES[env.size]["acl_rows"]
    counters = SIZES[env.size]["rule_counters"]
    next_hops = SIZES[env.size]["next_hop"]
    cases = {
        1: (AclRoot(node=acl_internal(node_depth - 4, [(F_DST_ADDR, 0, 3)])), None),
        2: (AclRoot(node=acl_internal(0, [(F_DST_ADDR, 0, 4), (F_SRC_ADDR, 0, 4), (F_PROTO, 0, 1)])), None),
        3: (AclRoot(node=acl_leaf(rows + 3, 1)), None),
        4: (AclRoot(node=acl_leaf(4, 1)), AclRule(FAMILY_IPV4, counters + 1, 1, AclAction(count=1, qos=2))),
        5: (AclRoot(node=acl_leaf(5, 1)), AclRule(FAMILY_IPV4, 9, 1, AclAction(redirect=1, target=result_word(next_hops)))),
        6: (AclRoot(default_action=AclAction(redirect=1, target=3 << 16)), None),
        7: (AclRoot(node=acl_leaf(7, 1)), AclRule(FAMILY_IPV4, counters - 1, 1, AclAction(count=1, qos=4))),
    }
    for table, (root, rule) in cases.items():
        if rule is not None:
            await expect_status(env, mem_write(MEM_ACL_LANE0, table, rule.encode()), ST_OK)
            await expect_status(env, acl_root(table, 0, root.encode(), rules=(rule,)), ST_OK)
        else:
            await expect_status(env, mem_write(MEM_ACL_ROOT, 2 * table, root.encode()), ST_OK)
        await env.set_profile(table, profile_word(acl4_enable=1, acl4_table=table))
    await plant_uncorrectable(env, MEM_ACL_L2, 1)
    await plant_uncorrectable(env, MEM_ACL_LANE0, 3)
    before = await error_state(env)

    keys = []
    for table in cases:
        for _ in range(30):
            key = key_at(rng, FAMILY_IPV4, 0, rng.getrandbits(32))
            key.ingress_class = table
            keys.append(key)
    records = await send_and_check(env, keys)
    for table in cases:
        count, errors = errors_of(records, lambda record: record.key.ingress_class == table)
        want = 0 if table == 7 else count
        assert count == 30 and errors == want, f"ACL table {table}: {errors} of {count} keys gave LOOKUP_ERROR"
    assert await error_state(env) == before, "a pointer beyond its table raised an error event"
    await env.check_counters()
    env.finish()


class PlantedRootModel(UaruModel):
    """UaruModel for VRFs whose IPv4 root word a test wrote with MEM_WRITE. The word holds a
    /0 route and either one child or one /1 prefix, both pointing past their tables."""

    def __init__(self, *args, **kwargs):
        super().__init__(*args, **kwargs)
        self.roots = {}  # vrf: (/0 route result, chunk whose child is beyond, top bit whose result is beyond)

    def _lookup(self, key, profile):
        case = self.roots.get(key.vrf)
        if case is None or key.family != FAMILY_IPV4 or key.ingress_class:
            return super()._lookup(key, profile)
        default, chunk, top_bit = case
        addr = key.lookup_addr()
        if (chunk is not None and addr >> 26 == chunk) or (top_bit is not None and addr >> 31 == top_bit):
            return self._lookup_error(Result(tag=key.tag & 0xFFFF, flow_hash=flow_hash(key)), "trie pointer beyond")
        state = self.view
        state._route_match_override = (0, default, SRC_DEFAULT)
        try:
            return super()._lookup(key, profile)
        finally:
            del state._route_match_override

    def _route_match(self, state, vrf, family, addr, long_match):
        override = getattr(state, "_route_match_override", None)
        return override if override is not None else super()._route_match(state, vrf, family, addr, long_match)


def root_word(default, ext_chunks=(), child_base=0, int_bits=(), result_base=0):
    word = (1 << 242) | (default << 224) | (child_base << 191) | (result_base << 207)
    for chunk in ext_chunks:
        word |= 1 << (127 + chunk)
    for bit in int_bits:
        word |= 1 << (1 + bit)
    return word


@cocotb.test()
async def raw_trie_pointers_beyond(dut):
    """IPv4 root words written by MEM_WRITE: keys see the /0 route they hold, and a child or
    result word beyond its bank, or an invalid /0 route, gives LOOKUP_ERROR with no error event."""
    env = UaruEnv(dut, seed=5704)
    await env.start()
    model = PlantedRootModel(env.size, **env.model_options)
    env.model = model
    env.sb.model = model
    loader = TableLoader(env)
    await loader.next_hops({index: random_next_hop(env.rng) for index in range(1, NEXT_HOPS + 1)})
    rng = env.rng
    level2 = mem_depth(env.size, 1)
    results = mem_depth(env.size, MEM_ROUTE_RESULT)
    next_hops = SIZES[env.size]["next_hop"]

    # VRF 20: chunk 1 points one word past level 2, VRF 21: the /1 of top bit 0 past the results
    planted = {
        20: (root_word(result_word(7), ext_chunks=(0, 1), child_base=level2 - 1), (result_word(7), 1, None)),
        21: (root_word(result_word(8), int_bits=(0,), result_base=results), (result_word(8), None, 0)),
        22: (root_word(result_word(next_hops)), (result_word(next_hops), None, None)),
    }
    for vrf, (word, case) in planted.items():
        await expect_status(env, mem_write(0, (FAMILY_IPV4 << 8) | vrf, word), ST_OK)
        model.roots[vrf] = case
    await plant_uncorrectable(env, 1, 0)
    await plant_uncorrectable(env, MEM_ROUTE_RESULT, 0)
    before = await error_state(env)

    keys = []
    for vrf in planted:
        for _ in range(60):
            address = rng.getrandbits(32)
            if rng.random() < 0.4:
                address = (address & 0x03FFFFFF) | (rng.choice((0, 1)) << 26)
            keys.append(key_at(rng, FAMILY_IPV4, vrf, address))
    records = await send_and_check(env, keys)
    for vrf, next_hop in ((20, 7), (21, 8), (22, None)):
        mine = [record for record in records if record.key.vrf == vrf]
        count, errors = errors_of(mine, lambda record: True)
        forwarded = seen(mine, SRC_DEFAULT, next_hop) if next_hop else 0
        if next_hop is None:
            assert errors == count, f"VRF {vrf}: {errors} of {count} keys gave LOOKUP_ERROR with an invalid /0 route"
        else:
            assert errors and forwarded and errors + forwarded == count, (
                f"VRF {vrf}: {errors} LOOKUP_ERROR and {forwarded} by the /0 route of {count} keys"
            )
    assert await error_state(env) == before, "a pointer beyond its table raised an error event"
    await env.check_counters()
    env.finish()
