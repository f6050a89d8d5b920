import zlib

import cocotb

from acl_tree import WELL_KNOWN_PORTS, AclSpace, AclTreeBuilder, random_action
from builder import KeyMaker, MixedKeyMaker, Route, TableLoader, load_acl, random_plan
from env import UaruEnv
from review_support import AimedKeys, MemWord, Traffic, add_batch, alloc_free, check_counters
from uaru_model import acl_switch, counter_read, mem_read, next_hop_entry, profile_word, route_del, route_mod, sync
from uaru_model.acl import AclAction, AclRule, acl_search
from uaru_model.consts import (
    ADDR_BITS,
    CSR_CONFIG,
    CSR_CUCKOO_MOVES,
    CSR_HOST_ROUTES,
    CSR_LONG_PREFIX_ROUTES,
    CSR_MOVE_LIMIT,
    FAMILY_IPV4,
    FAMILY_IPV6,
    KIND_NEXT_HOP,
    MEM_RULE_COUNTER,
    SIZES,
    STATUS_NAMES,
    ST_EXISTS,
    ST_OK,
    ST_OUT_OF_MEMORY,
    ST_TABLE_FULL,
)
from uaru_model.hostlp import MEM_LP_ARRAY, MEM_LP_GOLDEN, host_slot_mem, unpack_host_slot
from uaru_model.route_tables import OP_ROUTE_ADD, OP_ROUTE_DEL, HostTable, crc32c, hash_message

V4 = FAMILY_IPV4
V6 = FAMILY_IPV6
FULL = SIZES["full"]
DOC6 = 0x2001_0DB8 << 96
NEXT_HOPS = 64
CSR_BUCKET_BUDGET = 0x01C
MOVE_LIMIT_RESET = 8
BUCKET_BUDGET_RESET = 64
ALLOC_LEVEL_11 = 9  # ALLOC_FREE index of trie level 11
ALLOC_RESULTS = 10  # and of the route results


# SETUP
async def setup(dut, seed, next_hops=True, max_cycles=4_000_000, **options):
    env = UaruEnv(dut, size="full", seed=seed, max_cycles=max_cycles, **options)
    await env.start()
    config = await env.csr_read(CSR_CONFIG)
    assert not (config >> 16) & 1, f"CONFIG {config:#x}: this test needs the full-size build"
    loader = TableLoader(env)
    if next_hops:
        await loader.next_hops({index: next_hop_entry(egress_port=index, rewrite_idx=0x100 + index) for index in range(1, NEXT_HOPS + 1)})
    return env, loader


async def finish(env, traffic=None):
    if traffic is not None:
        await traffic.stop()
    await env.drain()
    await check_counters(env)
    env.finish()


def hop(index):
    return (KIND_NEXT_HOP << 16) | index


def top_prefix(address, length, width=128):
    return address >> (width - length) << (width - length) if length else 0


def expect(records, statuses, what):
    assert len(records) == len(statuses)
    for record, status in zip(records, statuses):
        assert record.completion.status == status, (
            f"{what}: {record.command} completed {record.completion.status_name}, the specification gives {STATUS_NAMES[status]}"
        )


async def read_words(env, places, tag=0x7E00):
    records = await env.run_commands([mem_read(mem, addr, tag=(tag + n) & 0xFFFF) for n, (mem, addr) in enumerate(places)])
    for record in records:
        assert record.completion.status == ST_OK, f"{record.command} completed {record.completion.status_name}"
    return {place: MemWord(*place, record.completion) for place, record in zip(places, records)}


# LONG-PREFIX TABLE
async def check_long_prefix_copies(env, what):
    """Both copies of every entry as the model's lowest-free-entry placement wrote them."""
    entries = FULL["long_prefix"]
    places = [(mem, index) for mem in (MEM_LP_GOLDEN, MEM_LP_ARRAY) for index in range(entries)]
    words = await read_words(env, places)
    for (mem, index), word in words.items():
        want = env.model.head.word(mem, index)
        assert (word.data, word.check) == want, f"{what}: memory {mem} entry {index} reads {word.data:#x}, the model holds {want[0]:#x}"


# HOST TABLE
def hash_pair(family, vrf, addr):
    message = hash_message(family, vrf, addr)
    return zlib.crc32(message) | (crc32c(message) << 32)


def twin_offsets(family, vrf, bits=96):
    """Offsets d of the low address bits with equal CRC-32 and CRC-32C for addr and addr ^ d.

    Over messages of one length both CRCs are affine in the message bits, so the offsets are
    the kernel of a 64 x bits matrix over GF(2), found by elimination.
    """
    zero = hash_pair(family, vrf, 0)
    pivots = {}
    kernel = []
    for bit in range(bits):
        vector = hash_pair(family, vrf, 1 << bit) ^ zero
        combination = 1 << bit
        while vector:
            top = vector.bit_length() - 1
            if top not in pivots:
                pivots[top] = (vector, combination)
                break
            vector ^= pivots[top][0]
            combination ^= pivots[top][1]
        if not vector:
            kernel.append(combination)
    return kernel


def twins(rng, family, vrf, anchor, count):
    """count distinct addresses with the anchor's hashes, the anchor first."""
    kernel = twin_offsets(family, vrf)
    found = [anchor]
    while len(found) < count:
        offset = 0
        for vector in kernel:
            if rng.random() < 0.5:
                offset ^= vector
        if anchor ^ offset not in found:
            found.append(anchor ^ offset)
    return found


def way_zero_mates(rng, table, family, vrf, bucket, count, avoid):
    """Addresses under DOC6 whose way-0 bucket is bucket and whose way-1 bucket is not avoid."""
    found = []
    while len(found) < count:
        address = DOC6 | rng.getrandbits(96)
        way0, way1 = table.hash(family, vrf, address)
        if way0 == bucket and way1 != avoid and address not in found:
            found.append(address)
    return found


async def check_host_buckets(env, table, places, what):
    """Every slot of the given (way, bucket) pairs as the cuckoo search placed it."""
    reads = [(host_slot_mem(way, slot), bucket) for way, bucket in places for slot in range(4)]
    words = await read_words(env, reads, tag=0x7C00)
    for way, bucket in places:
        for slot in range(4):
            word = words[(host_slot_mem(way, slot), bucket)]
            fields = unpack_host_slot(word.data)
            got = (fields["family"], fields["vrf"], fields["addr"], fields["result"]) if fields["valid"] else None
            entry = table.slots[way][bucket][slot]
            assert word.syndrome == 0 and got == entry, f"{what}: way {way} bucket {bucket} slot {slot} holds {got}, the search placed {entry}"


async def host_commands(env, table, routes, opcode, statuses, what, move_limit=MOVE_LIMIT_RESET, budget=BUCKET_BUDGET_RESET):
    """Host route commands, each status taken from the search of Host table updates and
    checked against statuses. Returns the moves the search made."""
    if opcode == OP_ROUTE_ADD:
        commands = [route.add(tag=0x3000 + n) for n, route in enumerate(routes)]
    else:
        commands = [route_del(route.vrf, V6, 128, route.prefix, tag=0x3100 + n) for n, route in enumerate(routes)]
    records = await env.run_commands(commands)
    moves = 0
    for route, record, status in zip(routes, records, statuses):
        want, _, moved, _ = table.command(opcode, V6, route.vrf, route.prefix, hop(route.index), move_limit, budget)
        assert want == status, f"{what}: the search gives status {want} for {route.prefix:#x}, the case was built for {status}"
        moves += moved
    expect(records, statuses, what)
    return moves


# EXACT-MATCH TABLES FULL
HOST_VRF = 9
LP_VRFS = (0, 1, 2, 3)


@cocotb.test()
async def full_exact_tables_full(dut):
    """TABLE_FULL of the 128-entry long-prefix table and of the host table at full size, under
    IPv6 traffic. A refused insert changes neither copy of any entry and no host slot, and
    deletes give back room that the refused routes then take."""
    env, loader = await setup(dut, seed=9101, allow_table_full=True)
    rng = env.rng
    entries = FULL["long_prefix"]
    buckets = FULL["host_buckets"]
    covering = [Route(vrf, V6, 32, DOC6, KIND_NEXT_HOP, 1) for vrf in LP_VRFS + (HOST_VRF,)]
    await loader.routes(covering)
    maker = AimedKeys(rng, [(route.vrf, V6, DOC6, 32) for route in covering], vrfs=list(LP_VRFS), miss_share=0.02)
    traffic = Traffic(env, maker, depth=64).start()

    # Long-prefix fill, /65 and /127 among the lengths
    lengths = [65, 127] + [rng.randint(65, 127) for _ in range(entries + 2)]
    routes = []
    seen = set()
    for length in lengths:
        while True:
            route = Route(rng.choice(LP_VRFS), V6, length, top_prefix(DOC6 | rng.getrandbits(96), length), KIND_NEXT_HOP, 2 + len(routes) % 60)
            if route.ident() not in seen:
                break
        seen.add(route.ident())
        routes.append(route)
        maker.regions.append((route.vrf, V6, route.prefix, route.length))
    held, refused = routes[:entries], routes[entries:]
    for start in range(0, entries, 16):
        records = await env.run_commands([route.add(tag=0x1000 + start + n) for n, route in enumerate(held[start : start + 16])])
        expect(records, [ST_OK] * len(records), "long-prefix fill")
    assert await env.csr_read(CSR_LONG_PREFIX_ROUTES) == entries
    records = await env.run_commands([route.add(tag=0x1200 + n) for n, route in enumerate(refused)])
    expect(records, [ST_TABLE_FULL] * len(refused), "long-prefix insert into a full table")
    records = await env.run_commands([held[5].add(tag=0x1210), route_mod(held[9].vrf, V6, held[9].length, held[9].prefix, index=63, tag=0x1211)])
    expect(records, [ST_EXISTS, ST_OK], "long-prefix add of a held route and modify, table full")
    assert await env.csr_read(CSR_LONG_PREFIX_ROUTES) == entries, "LONG_PREFIX_ROUTES moved on a refused insert"
    await check_long_prefix_copies(env, "full long-prefix table")

    # Deletes give room to exactly as many refused routes
    gone = [held[40], held[77]]
    records = await env.run_commands([route_del(route.vrf, V6, route.length, route.prefix, tag=0x1220 + n) for n, route in enumerate(gone)])
    expect(records, [ST_OK, ST_OK], "long-prefix delete, table full")
    records = await env.run_commands([route.add(tag=0x1230 + n) for n, route in enumerate(refused)])
    expect(records, [ST_OK, ST_OK, ST_TABLE_FULL, ST_TABLE_FULL], "long-prefix inserts after two deletes")
    assert await env.csr_read(CSR_LONG_PREFIX_ROUTES) == entries
    await check_long_prefix_copies(env, "refilled long-prefix table")
    env.log.info("long-prefix table: %d entries held, refused inserts checked", entries)

    # Host table, a closed bucket pair. Ten routes share both buckets, so after eight the search
    # finds only the two buckets again and ends TABLE_FULL at the reset MOVE_LIMIT and BUCKET_BUDGET.
    table = HostTable(buckets)
    anchor = DOC6 | rng.getrandbits(96)
    pair = table.hash(V6, HOST_VRF, anchor)
    closed = [Route(HOST_VRF, V6, 128, address, KIND_NEXT_HOP, 20 + n) for n, address in enumerate(twins(rng, V6, HOST_VRF, anchor, 10))]
    assert all(table.hash(V6, HOST_VRF, route.prefix) == pair for route in closed)
    for route in closed:
        maker.regions.append((HOST_VRF, V6, route.prefix, 128))
    moves = await env.csr_read(CSR_CUCKOO_MOVES)
    moves += await host_commands(env, table, closed[:8], OP_ROUTE_ADD, [ST_OK] * 8, "host fill of one bucket pair")
    moves += await host_commands(env, table, closed[8:], OP_ROUTE_ADD, [ST_TABLE_FULL] * 2, "host insert into a closed bucket pair")
    records = await env.run_commands([closed[2].add(tag=0x3200)])
    expect(records, [ST_EXISTS], "host add of a held route, buckets full")
    assert await env.csr_read(CSR_HOST_ROUTES) == 8, "HOST_ROUTES moved on a refused insert"
    assert await env.csr_read(CSR_CUCKOO_MOVES) == moves, "CUCKOO_MOVES moved on a refused insert"
    await check_host_buckets(env, table, [(0, pair[0]), (1, pair[1])], "closed bucket pair")
    moves += await host_commands(env, table, [closed[3]], OP_ROUTE_DEL, [ST_OK], "host delete, buckets full")
    moves += await host_commands(env, table, closed[8:], OP_ROUTE_ADD, [ST_OK, ST_TABLE_FULL], "host inserts after a delete")
    await check_host_buckets(env, table, [(0, pair[0]), (1, pair[1])], "bucket pair after a delete")

    # Host table, the bucket budget. The way-0 bucket holds routes whose way-1 buckets have
    # room, so one move frees a slot, but BUCKET_BUDGET 2 stops the search after the route's
    # own two buckets.
    anchor = DOC6 | rng.getrandbits(96)
    way0, way1 = table.hash(V6, HOST_VRF, anchor)
    mates = way_zero_mates(rng, table, V6, HOST_VRF, way0, 4, way1)
    sharers = twins(rng, V6, HOST_VRF, anchor, 5)
    opened = [Route(HOST_VRF, V6, 128, address, KIND_NEXT_HOP, 40 + n) for n, address in enumerate(mates + sharers[1:] + sharers[:1])]
    for route in opened:
        maker.regions.append((HOST_VRF, V6, route.prefix, 128))
    moves += await host_commands(env, table, opened[:8], OP_ROUTE_ADD, [ST_OK] * 8, "host fill of an open bucket pair")
    assert await env.csr_write(CSR_BUCKET_BUDGET, 2) == 0
    moves += await host_commands(env, table, opened[8:], OP_ROUTE_ADD, [ST_TABLE_FULL], "host insert at BUCKET_BUDGET 2", budget=2)
    assert await env.csr_read(CSR_CUCKOO_MOVES) == moves
    assert await env.csr_write(CSR_BUCKET_BUDGET, BUCKET_BUDGET_RESET) == 0
    moved = await host_commands(env, table, opened[8:], OP_ROUTE_ADD, [ST_OK], "host insert at BUCKET_BUDGET 64")
    assert moved == 1, f"the search made {moved} moves, the case was built for one"
    assert await env.csr_read(CSR_CUCKOO_MOVES) == moves + moved
    assert await env.csr_read(CSR_HOST_ROUTES) == 17
    mover = opened[0]
    places = [(0, way0), (1, way1), (1, table.hash(V6, HOST_VRF, mover.prefix)[1])]
    await check_host_buckets(env, table, places, "open bucket pair after one move")
    assert await env.csr_read(CSR_MOVE_LIMIT) == MOVE_LIMIT_RESET
    await finish(env, traffic)
    env.log.info("host table: closed pair %s, open pair %s, %d moves; %s", pair, (way0, way1), moves + moved, env.sb.summary())


# TRIE LEVEL 11
BASE64 = 0x2001_0DB8_AB00 << 80
CHILDREN = 33  # one past a 32-word child block, so every parent holds a 64-word block


def level_eleven_route(parent, child, index):
    """A /64 whose level-10 parent is parent (address bits 42 to 53) and whose level-11 node
    is child (bits 54 to 59), counted from the top."""
    return Route(0, V6, 64, BASE64 | (parent << 74) | (child << 68), KIND_NEXT_HOP, index)


@cocotb.test()
async def full_trie_out_of_memory(dut):
    """IPv6 /64 routes fill trie level 11, the smallest bank, until ROUTE_ADD completes
    OUT_OF_MEMORY. Refused inserts leave the table and ALLOC_FREE unchanged, deletes at
    exhaustion complete OK, and the refused route is then taken."""
    env, loader = await setup(dut, seed=9201, allow_out_of_memory=True, max_cycles=8_000_000)
    rng = env.rng
    depth = FULL["trie"][10]
    free_after_init = await alloc_free(env)
    assert free_after_init[ALLOC_LEVEL_11] == depth - 127, f"ALLOC_FREE after init {free_after_init}"
    await loader.routes([Route(0, V6, 48, BASE64, KIND_NEXT_HOP, 1)])

    # Fill without keys, 33 children per parent, until a batch is refused
    added, refused = [], []
    parent = 0
    while not refused:
        assert parent < 4096 // CHILDREN, f"{len(added)} routes in level-11 nodes and no OUT_OF_MEMORY"
        batch = [level_eleven_route(parent, child, 2 + (parent + child) % 60) for child in range(CHILDREN)]
        await add_batch(env, [route.add(tag=(0x1000 + len(added) + n) & 0xFFFF) for n, route in enumerate(batch)], batch, added, refused)
        parent += 1
    await env.run_commands([sync(tag=0x2000)])
    await env.clocks(500)
    free_when_full = await alloc_free(env)
    env.log.info("level 11 out of memory after %d routes under %d parents, ALLOC_FREE %s", len(added), parent, free_when_full)
    assert len(added) <= depth - 127, f"{len(added)} routes need more level-11 nodes than the bank holds"
    assert free_when_full[ALLOC_LEVEL_11] < 2 * 64, f"level 11 still has {free_when_full[ALLOC_LEVEL_11]} free words at the refusal"

    # Refused inserts under traffic
    regions = [(0, V6, route.prefix, 64) for route in added[-40:] + refused] + [(0, V6, BASE64, 48)]
    maker = AimedKeys(rng, regions, vrfs=[0], miss_share=0.02)
    traffic = Traffic(env, maker, depth=64).start()
    first = refused[0]
    full_parent = [route for route in added if route.prefix >> 74 == BASE64 >> 74]
    extra = level_eleven_route(0, CHILDREN, 3)
    records = await env.run_commands([first.add(tag=0x2100), first.add(tag=0x2101), extra.add(tag=0x2102)])
    expect(records[:2], [ST_OUT_OF_MEMORY] * 2, "insert of the refused route again")
    assert records[2].completion.status in (ST_OK, ST_OUT_OF_MEMORY), f"{records[2].command} completed {records[2].completion.status_name}"
    if records[2].completion.status == ST_OK:
        added.append(extra)
    await env.run_commands([sync(tag=0x2103)])
    assert await alloc_free(env) == free_when_full or records[2].completion.status == ST_OK, "ALLOC_FREE moved across refused inserts"
    await env.clocks(2_000)

    # Deletes at exhaustion, then the refused route fits
    deletes = [route for route in full_parent if route in added]
    records = await env.run_commands([route_del(0, V6, 64, route.prefix, tag=0x2200 + n) for n, route in enumerate(deletes)])
    expect(records, [ST_OK] * len(deletes), "delete at exhaustion")
    for route in deletes:
        added.remove(route)
    await env.run_commands([sync(tag=0x2300)])
    await env.clocks(500)
    records = await env.run_commands([first.add(tag=0x2301)] + [route.add(tag=0x2302 + n) for n, route in enumerate(deletes[:8])])
    expect(records, [ST_OK] * len(records), "inserts after the deletes")
    added += [first] + deletes[:8]
    await finish(env, traffic)
    env.log.info("%d routes held at the end; %s", len(added), env.sb.summary())


# ROUTE RESULT MEMORY
# Route counts per trie level: 250 VRFs of 64 level-2 nodes, then 64 children under as many
# parents of the level above as each bank allows with a margin of two 64-word blocks. Every
# route is the only one of its node, so it holds one result word of its own.
RESULT_FILL = ((2, 16_000), (3, 32_448), (4, 65_280), (5, 16_128), (6, 1_600))


def result_fill_routes():
    """Routes of relative length 1 in nodes of levels 2 to 6, parents before children."""
    paths = [(vrf, 0) for vrf in range(250)]
    for level, count in RESULT_FILL:
        children = []
        for vrf, path in paths:
            for chunk in range(64):
                children.append((vrf, (path << 6) | chunk))
                if len(children) == count:
                    break
            if len(children) == count:
                break
        for number, (vrf, path) in enumerate(children):
            length = 6 * (level - 1) + 1
            yield Route(vrf, V6, length, path << (128 - 6 * (level - 1)), KIND_NEXT_HOP, 2 + number % 60)
        paths = children


@cocotb.test()
async def full_result_memory_out_of_memory(dut):
    """IPv6 routes, each alone in its trie node, until the route result memory runs out and
    ROUTE_ADD completes OUT_OF_MEMORY. Refused inserts leave the table and ALLOC_FREE
    unchanged, deletes at exhaustion complete OK, and the refused route is then taken."""
    env, loader = await setup(dut, seed=9501, allow_out_of_memory=True, max_cycles=200_000_000)
    rng = env.rng
    results = FULL["result"]
    assert sum(count for _, count in RESULT_FILL) > results - 127

    added, refused = [], []
    batch = []
    for route in result_fill_routes():
        batch.append(route)
        if len(batch) < 64:
            continue
        await add_batch(env, [item.add(tag=(0x1000 + len(added) + n) & 0xFFFF) for n, item in enumerate(batch)], batch, added, refused)
        batch = []
        if refused:
            break
        if len(added) % 8192 == 0:
            env.log.info("%d routes added, cycle %d", len(added), env.cycle)
    assert refused, f"{len(added)} routes in nodes of their own and no OUT_OF_MEMORY"
    await env.run_commands([sync(tag=0x2000)])
    await env.clocks(500)
    free_when_full = await alloc_free(env)
    env.log.info("out of memory after %d routes, ALLOC_FREE %s", len(added), free_when_full)
    assert len(added) <= results - 127, f"{len(added)} routes hold more result words than the memory has"
    assert free_when_full[ALLOC_RESULTS] < 64, f"the route results still have {free_when_full[ALLOC_RESULTS]} free words at the refusal"

    # Refused inserts under traffic
    regions = [(route.vrf, V6, route.prefix, route.length) for route in added[-40:] + refused]
    maker = AimedKeys(rng, regions, vrfs=[0], miss_share=0.02)
    traffic = Traffic(env, maker, depth=64).start()
    first = refused[0]
    records = await env.run_commands([first.add(tag=0x2100), first.add(tag=0x2101)])
    expect(records, [ST_OUT_OF_MEMORY] * 2, "insert of the refused route again")
    await env.run_commands([sync(tag=0x2103)])
    assert await alloc_free(env) == free_when_full, "ALLOC_FREE moved across refused inserts"
    await env.clocks(2_000)

    # Deletes at exhaustion, then the refused route fits
    deletes = added[-64:]
    records = await env.run_commands([route_del(route.vrf, V6, route.length, route.prefix, tag=0x2200 + n) for n, route in enumerate(deletes)])
    expect(records, [ST_OK] * len(deletes), "delete at exhaustion")
    del added[-64:]
    await env.run_commands([sync(tag=0x2300)])
    await env.clocks(500)
    records = await env.run_commands([first.add(tag=0x2301)] + [route.add(tag=0x2302 + n) for n, route in enumerate(deletes[:8])])
    expect(records, [ST_OK] * len(records), "inserts after the deletes")
    added += [first] + deletes[:8]
    await finish(env, traffic)
    env.log.info("%d routes held at the end; %s", len(added), env.sb.summary())


# ACL NEAR CAPACITY
VRFS = [0, 1, 7]
TABLE_BIG = 9
TABLE_OTHER = 10
PORT_CLASS = 0x33


def dense_rule(rng, family, rule_id):
    """A rule on one host or a short run of hosts, so that few rules overlap and a tree near
    the rule counter depth fits the node banks and rule rows."""
    width = ADDR_BITS[family]
    if family == V4:
        base, base_length, shortest, longest = 10 << 24, 8, 24, 32
    else:
        base, base_length, shortest, longest = DOC6, 32, 48, 64
    length = rng.randint(shortest, longest)
    fields = dict(dst_prefix=top_prefix(base | rng.getrandbits(width - base_length), length, width), dst_len=length)
    if rng.random() < 0.3:
        source_length = rng.randint(8, 16) if family == V4 else rng.randint(16, 32)
        fields.update(src_prefix=top_prefix(rng.getrandbits(width), source_length, width), src_len=source_length)
    draw = rng.random()
    if draw < 0.5:
        port = rng.choice(WELL_KNOWN_PORTS)
        fields.update(dst_port_lo=port, dst_port_hi=port)
    elif draw < 0.7:
        low = rng.randint(0, 60000)
        fields.update(dst_port_lo=low, dst_port_hi=low + rng.randint(0, 4000))
    if rng.random() < 0.6:
        fields.update(proto=rng.choice([6, 17, 1]), proto_mask=0xFF)
    if rng.random() < 0.1:
        fields.update(dscp=rng.getrandbits(6), dscp_mask=0x3F)
    return AclRule(family=family, rule_id=rule_id, rank=rng.randint(0, 2000), action=random_action(rng, range(1, 65), range(2, 10)), **fields)


def outcome(rules, key):
    rule = acl_search(rules, key, PORT_CLASS)
    return None if rule is None else (rule.rule_id, rule.action)


async def acl_near_capacity(dut, family, count, side_count, seed):
    """count rules of family built into version 1 of a table whose version 0 holds 200 rules
    and carries traffic, switched in under keys of both families, and checked against the
    model on both sides of the switch. side_count rules of the other family sit in a table of
    their own."""
    env, loader = await setup(dut, seed=seed, next_hops=False)
    rng = env.rng
    plan = random_plan(rng, 60, VRFS, next_hops=NEXT_HOPS, groups=10)
    await loader.load(plan)
    other = V6 if family == V4 else V4

    space = AclSpace(env.size)
    builder = AclTreeBuilder(space, rng)
    big_rules = [dense_rule(rng, family, rule_id) for rule_id in range(count)]
    big = builder.build(TABLE_BIG, 1, family, big_rules, AclAction(qos=2, count=1))
    old_rules = [dense_rule(rng, family, rule_id) for rule_id in range(200)]
    old = builder.build(TABLE_BIG, 0, family, old_rules, AclAction(qos=1))
    other_rules = [dense_rule(rng, other, 16000 + number) for number in range(side_count)]
    side = builder.build(TABLE_OTHER, 0, other, other_rules, AclAction(qos=3))
    rows = sum(space.row_used)
    words = {level: sum(space.node_used[level]) for level in range(2, 10)}
    env.log.info("%d rules: %d leaves, %d rule copies, %d rows in use, node words in use %s", count, big.leaves, big.copies, rows, words)

    await load_acl(loader, old)
    await load_acl(loader, side)
    tables = {"acl4_enable": 1, "acl6_enable": 1, "port_class": PORT_CLASS}
    tables["acl4_table" if family == V4 else "acl6_table"] = TABLE_BIG
    tables["acl6_table" if family == V4 else "acl4_table"] = TABLE_OTHER
    await env.set_profile(0, profile_word(**tables))

    # The large tree is written beside the live one with no keys flowing, because the model
    # searches every rule of the active version for each key.
    await load_acl(loader, big)
    routes = KeyMaker(rng, plan.routes, VRFS)
    maker = MixedKeyMaker(rng, routes, {family: (big_rules + old_rules, [0]), other: (other_rules, [0])}, acl_share=0.7, vrfs=VRFS)
    traffic = Traffic(env, maker, depth=64).start()
    await env.clocks(1_500)
    (switch,) = await env.run_commands([acl_switch(TABLE_BIG, tag=0x5301)])
    assert switch.completion.status == ST_OK
    point = switch.completion.commit_point
    await env.clocks(1_500)
    await traffic.stop()

    # Counters of the rules hit most after the switch
    hits = {}
    sides = {"before": 0, "after": 0}
    families = {V4: 0, V6: 0}
    for record in env.sb.records:
        key, result = record.key, record.result
        if not record.checked:
            continue
        families[key.family] += 1
        if key.family == family and outcome(old_rules, key) != outcome(big_rules, key):
            sides["before" if record.number < point else "after"] += 1
        if record.number >= point and key.family == family and result.acl_hit and result.acl_count:
            hits[result.rule_id] = hits.get(result.rule_id, 0) + 1
    counted = sorted(hits, key=lambda rule_id: (-hits[rule_id], -rule_id))[:4] + [max(hits)]
    records = await env.run_commands([counter_read(MEM_RULE_COUNTER, rule_id, tag=0x5400 + n) for n, rule_id in enumerate(counted)])
    expect(records, [ST_OK] * len(records), "counter reads")
    await finish(env)
    env.log.info(
        "switch at key %d, keys that tell the versions apart %s, keys per family %s, %d rule ids hit, highest %d; %s",
        point, sides, families, len(hits), max(hits), env.sb.summary(),
    )
    assert all(value > 100 for value in sides.values()), f"too few keys tell the versions apart: {sides}"
    assert all(value > 300 for value in families.values()), f"too few keys of a family: {families}"
    assert max(hits) >= count - count // 16, f"no rule near the top of the rule ids was hit, highest {max(hits)}"
    return env


@cocotb.test()
async def full_acl4_near_capacity(dut):
    # The IPv4 tree takes nearly every level-3 word, so the IPv6 table is a single leaf
    await acl_near_capacity(dut, V4, FULL["rule_counters"], 8, seed=9301)


@cocotb.test()
async def full_acl6_near_capacity(dut):
    await acl_near_capacity(dut, V6, 12_288, 300, seed=9401)
