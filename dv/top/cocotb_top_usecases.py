"""Use cases 1, 2, 4 and 6 on the block with every unit: line rate with routes of every kind
and ACLs, route changes with host and long-prefix routes, ECMP rebalance, and counters."""

import os
import statistics
import zlib

import cocotb

from acl_tree import AclSpace, AclTreeBuilder, key_for_rule, random_rules
from builder import (
    KeyMaker,
    MixedKeyMaker,
    Route,
    TableLoader,
    TablePlan,
    add_exact_routes,
    colliding_host_addresses,
    host_route,
    load_acl,
    long_prefix_route,
    random_next_hop,
    random_plan,
)
from cocotb_top_traffic import update_commands
from env import UaruEnv, ready_bursts, ready_random
from review_support import Traffic, read_word
from uaru_model import (
    Key,
    counter_read,
    host_buckets,
    ecmp_member,
    nh_write,
    profile_word,
    route_del,
    route_mod,
    sync,
)
from uaru_model.acl import AclAction, AclRule
from uaru_model.model import route_kind_of_length
from uaru_model.consts import (
    ALL_UNITS,
    CSR_CUCKOO_MOVES,
    FAMILY_IPV4,
    FAMILY_IPV6,
    KIND_ECMP,
    KIND_NEXT_HOP,
    LATENCY,
    MEM_HOST_SLOT0,
    OP_ROUTE_ADD,
    OP_ROUTE_DEL,
    MEM_NH_COUNTER,
    MEM_RULE_COUNTER,
    RES_BYPASS,
    RES_DENY,
    RES_FORWARD,
    RES_NO_ROUTE,
    SIZES,
    SRC_DEFAULT,
    SRC_HOST,
    SRC_LONG_PREFIX,
    SRC_REDIRECT,
    SRC_TRIE,
    ST_OK,
    ST_TABLE_FULL,
)

VRFS = [0, 3, 17, 200]
BUDGET_CLOCKS = 1600
SHARED_SLOTS = 16  # two way-0 and two way-1 host buckets
PORT_CLASS = 0x5A

# Ingress classes of the use-case tables
CLASS_ACL = 0  # route lookup, ACL for both families
CLASS_OVERRIDE = 1  # VRF 17, no ACL
CLASS_BYPASS_ACL = 2  # no route lookup, ACL for both families
CLASS_ACL_VRF0 = 3  # VRF 0, ACL for IPv4 only, another port class


def new_env(dut, seed, **options):
    return UaruEnv(dut, seed=seed, max_errors=int(os.environ.get("UARU_MAX_ERRORS", "25")), units=ALL_UNITS, **options)


async def start(env):
    await env.start()
    if env.latency != LATENCY:
        env.sb.error(f"CONFIG.LATENCY reads {env.latency}, the specification gives {LATENCY}")
    assert env.latency <= 64


async def acl_profiles(env, table4, table6):
    await env.set_profile(
        CLASS_ACL,
        profile_word(acl4_enable=1, acl4_table=table4, acl6_enable=1, acl6_table=table6, port_class=PORT_CLASS),
    )
    await env.set_profile(CLASS_OVERRIDE, profile_word(vrf=17, vrf_override=1))
    await env.set_profile(
        CLASS_BYPASS_ACL,
        profile_word(route_enable=0, acl4_enable=1, acl4_table=table4, acl6_enable=1, acl6_table=table6),
    )
    await env.set_profile(
        CLASS_ACL_VRF0, profile_word(vrf=0, vrf_override=1, acl4_enable=1, acl4_table=table4, port_class=0x0F)
    )


def tally(env):
    """Counts of (status, source) over the checked results."""
    counts = {}
    for record in env.sb.records:
        if record.checked and record.result is not None:
            key = (record.result.status, record.result.source)
            counts[key] = counts.get(key, 0) + 1
    return counts


async def keys_through(env, maker, count):
    env.send_keys(maker() for _ in range(count))
    await env.wait_until(lambda: not env.sb.sent_keys, 20 * count + 1000, f"acceptance of {count} keys")


# USE CASE 1
@cocotb.test()
async def uc1_line_rate(dut):
    """20,000 mixed keys over 1,000 routes of every kind, 300 ACL rules and 100 groups."""
    env = new_env(dut, seed=1101)
    await start(env)
    rng = env.rng
    next_hops, groups = 512, 100
    small = env.size == "small"
    plan = random_plan(rng, 150 if small else 700, VRFS, next_hops=next_hops, groups=groups)
    add_exact_routes(rng, plan, VRFS, 100 if small else 150, 40 if small else 50, 16 if small else 100, next_hops, groups)
    loader = TableLoader(env)
    await loader.load(plan)
    env.log.info("loaded %d routes, %d next hops, %d groups", len(plan.routes), len(plan.next_hops), len(plan.groups))

    # ACL tables: 200 IPv4 rules in table 1, 100 IPv6 rules in table 2
    space = AclSpace(env.size)
    builder = AclTreeBuilder(space, rng)
    rules4 = random_rules(rng, FAMILY_IPV4, 200, 1, range(1, next_hops + 1), range(groups))
    rules6 = random_rules(rng, FAMILY_IPV6, 100, 1001, range(1, next_hops + 1), range(groups))
    tree4 = builder.build(1, 0, FAMILY_IPV4, rules4, AclAction(qos=1))
    tree6 = builder.build(2, 0, FAMILY_IPV6, rules6, AclAction(qos=2, count=1))
    await load_acl(loader, tree4)
    await load_acl(loader, tree6)
    await acl_profiles(env, 1, 2)
    env.log.info("ACL trees: IPv4 %d leaves depth %d, IPv6 %d leaves depth %d", tree4.leaves, tree4.depth, tree6.leaves, tree6.depth)

    routes = KeyMaker(rng, plan.routes, VRFS, classes=[0, 0, 0, 0, 1, 2, 3])
    maker = MixedKeyMaker(
        rng,
        routes,
        {FAMILY_IPV4: (rules4, [CLASS_ACL, CLASS_ACL_VRF0, CLASS_BYPASS_ACL]), FAMILY_IPV6: (rules6, [CLASS_ACL, CLASS_BYPASS_ACL])},
        acl_share=0.4,
        vrfs=VRFS,
    )
    total = 20_000
    first_key = env.sb.keys_accepted

    # Random backpressure
    env.set_result_backpressure(ready_bursts(rng, ready_fraction=0.6))
    await keys_through(env, maker, 10_500)
    env.set_result_backpressure(ready_random(rng, 0.8))
    await keys_through(env, maker, 3_500)
    await env.drain()
    env.set_result_backpressure(None)
    assert env.sb.latency_stalled > 0, "the backpressure phase never stalled the result port"

    # One key per clock with no command pending
    count = 3_000
    env.send_keys(maker() for _ in range(count))
    await env.wait_until(lambda: env.sb.keys_accepted > 0 and len(env.sb.sent_keys) < count - 100, 5_000, "key flow")
    window = env.start_window()
    await env.wait_until(lambda: len(env.sb.sent_keys) < 100, 10_000, "key flow")
    env.stop_window()
    idle_rate = window.rate()
    await env.drain()

    # Commands running: next-hop writes and barriers
    spare = next_hops + 1
    commands = [nh_write(spare + index % 64, random_next_hop(rng)) if index % 2 else sync() for index in range(300)]
    count = total - (env.sb.keys_accepted - first_key)
    env.send_keys(maker() for _ in range(count))
    await env.wait_until(lambda: env.sb.keys_accepted > 0 and len(env.sb.sent_keys) < count - 100, 5_000, "key flow")
    records = [env.send_command(command) for command in commands]
    await env.wait_until(lambda: records[0].first_beat_cycle is not None, 5_000, "first command beat")
    busy = env.start_window()
    await env.wait_until(lambda: records[-1].done.is_set() or len(env.sb.sent_keys) < 50, 30_000, "command stream")
    env.stop_window()
    await env.wait_event(records[-1].done, len(records) * 3_000, "command stream")
    await env.drain()
    await env.check_counters()
    env.finish()

    counts = tally(env)
    env.log.info("uc1: %s", env.sb.summary())
    env.log.info("uc1: no commands %.4f keys per clock over %d clocks", idle_rate, window.cycles)
    env.log.info(
        "uc1: commands running %.4f keys per clock over %d clocks, fewest in 8 clocks %s",
        busy.rate(),
        busy.cycles,
        busy.min_accepts(8),
    )
    env.log.info("uc1: (status, source) counts %s", sorted(counts.items()))
    assert env.sb.keys_accepted - first_key == total
    assert idle_rate == 1.0, f"{idle_rate:.4f} keys per clock with no command pending"
    assert busy.cycles >= 300, f"the command window lasted only {busy.cycles} clocks"
    fewest = busy.min_accepts(8)
    assert fewest is not None and fewest >= 7, f"only {fewest} keys in some 8 clocks with commands running"
    assert env.sb.latency_checked > total // 2
    wanted = [
        (RES_FORWARD, SRC_DEFAULT),
        (RES_FORWARD, SRC_TRIE),
        (RES_FORWARD, SRC_LONG_PREFIX),
        (RES_FORWARD, SRC_HOST),
        (RES_FORWARD, SRC_REDIRECT),
        (RES_DENY, 0),
        (RES_NO_ROUTE, 0),
        (RES_BYPASS, 0),
    ]
    missing = [pair for pair in wanted if not counts.get(pair)]
    assert not missing, f"no result of these (status, source) kinds: {missing}"
    hits = sum(1 for record in env.sb.records if record.checked and record.result.acl_hit)
    assert hits > 2_000, f"only {hits} keys matched an ACL rule"


# USE CASE 2
def host_and_long_prefix_updates(rng, plan, colliding, count, next_hops, long_prefix_room):
    """Host and long-prefix changes: the colliding host routes added one by one with deletes
    and re-adds among them, random host routes, and long-prefix adds, modifies and deletes."""
    exact = ("host", "long_prefix")
    present = {route.ident(): route for route in plan.routes if route_kind_of_length(route.family, route.length) in exact}
    commands = []
    hot = []
    long_held = sum(1 for route in present.values() if route.family == FAMILY_IPV6 and 64 < route.length < 128)
    crafted = [Route(9, FAMILY_IPV4, 32, address, KIND_NEXT_HOP, rng.choice(next_hops)) for address in colliding]
    waiting = list(crafted)
    peak = 0
    while len(commands) < count:
        draw = rng.random()
        # Near the end, add colliding routes until one more is held than the shared buckets have
        # slots, so that every seed makes at least one add find the table full.
        held = sum(1 for route in crafted if route.ident() in present)
        peak = max(peak, held)
        short = peak <= SHARED_SLOTS and count - len(commands) <= SHARED_SLOTS + 1 - held
        if (draw < 0.35 or short) and waiting:
            route = waiting.pop(0)
            commands.append(route.add())
            present[route.ident()] = route
            hot.append(route)
        elif draw < 0.45:
            held = [route for route in crafted if route.ident() in present]
            if held:
                route = rng.choice(held)
                commands.append(route_del(route.vrf, route.family, route.length, route.prefix))
                present.pop(route.ident())
                waiting.append(route)
                hot.append(route)
        elif draw < 0.6:
            route = host_route(rng, rng.choice(VRFS), rng.choice([FAMILY_IPV4, FAMILY_IPV6]), len(next_hops))
            if route.ident() not in present:
                commands.append(route.add())
                present[route.ident()] = route
                hot.append(route)
        elif draw < 0.75:
            route = long_prefix_route(rng, rng.choice(VRFS), len(next_hops))
            if route.ident() not in present:
                commands.append(route.add())
                if long_held < long_prefix_room:
                    present[route.ident()] = route
                    long_held += 1
                    hot.append(route)
        elif draw < 0.9 and present:
            route = present[rng.choice(sorted(present))]
            route.kind, route.index = KIND_NEXT_HOP, rng.choice(next_hops)
            commands.append(route_mod(route.vrf, route.family, route.length, route.prefix, route.kind, route.index))
            hot.append(route)
        elif present:
            route = present.pop(rng.choice(sorted(present)))
            commands.append(route_del(route.vrf, route.family, route.length, route.prefix))
            if route.family == FAMILY_IPV6 and 64 < route.length < 128:
                long_held -= 1
            if route in crafted:
                waiting.append(route)
            hot.append(route)
    return commands, hot, crafted


async def check_shared_buckets(env, crafted, shared, buckets):
    """Read every slot of the shared buckets: each entry is a present host route in one of
    its own buckets with its route result, and each present colliding route sits in exactly
    one slot."""
    found = {}
    for way, chosen in shared.items():
        for bucket in chosen:
            for slot in range(4):
                word = await read_word(env, MEM_HOST_SLOT0 + 4 * way + slot, bucket, tag=0x6200)
                if not (word.data >> 155) & 1:
                    continue
                family, vrf = (word.data >> 154) & 1, (word.data >> 146) & 0xFF
                result, address = (word.data >> 128) & 0x3FFFF, word.data & ((1 << 128) - 1)
                where = f"way {way} bucket {bucket} slot {slot}"
                length = 32 if family == FAMILY_IPV4 else 128
                assert env.model.head.route_get(vrf, family, length, address) == result, (
                    f"{where} holds VRF {vrf} family {family} address {address:#x} result {result:#x}, "
                    "which is not a present host route with that result"
                )
                assert host_buckets(vrf, family, address, buckets)[way] == bucket, f"{where} holds a route of another bucket"
                found.setdefault((vrf, family, address), []).append(where)
    for route in crafted:
        places = found.get((route.vrf, route.family, route.prefix), [])
        expected = 1 if env.model.route_present(route.vrf, route.family, 32, route.prefix) else 0
        assert len(places) == expected, f"host route {route.prefix:#x} found in {places}, expected {expected} slot"
    env.log.info("uc2: %d routes in the shared buckets", len(found))


def interleave(rng, first, second):
    out = []
    first, second = list(first), list(second)
    while first or second:
        if first and (not second or rng.random() < len(first) / (len(first) + len(second))):
            out.append(first.pop(0))
        else:
            out.append(second.pop(0))
    return out


@cocotb.test()
async def uc2_route_changes(dut):
    """200 route changes at full lookup rate, with host routes that need cuckoo moves and
    long-prefix routes, each result checked against the commit points."""
    env = new_env(dut, seed=1202, allow_table_full=True, allow_out_of_memory=True)
    await start(env)
    rng = env.rng
    size = env.size
    buckets = SIZES[size]["host_buckets"]
    long_room = SIZES[size]["long_prefix"]
    plan = random_plan(rng, 100 if size == "small" else 500, VRFS, next_hops=32, groups=8)
    add_exact_routes(rng, plan, VRFS, 20, 10, min(8, long_room // 2), 32, 8)
    loader = TableLoader(env)
    await loader.load(plan)
    await env.set_profile(1, profile_word(vrf=17, vrf_override=1))
    await env.set_profile(3, profile_word(vrf=0, vrf_override=1))
    moves_before = await env.csr_read(CSR_CUCKOO_MOVES)

    # Two way-0 and two way-1 buckets shared by 20 routes: 16 slots, so moves and table-full
    colliding = colliding_host_addresses(rng, 9, buckets, {3, 40}, {7, 51}, 20) if size == "small" else []
    exact = [route for route in plan.routes if route_kind_of_length(route.family, route.length) in ("host", "long_prefix")]
    trie_plan = TablePlan(plan.next_hops, plan.groups, plan.slot_bases, [route for route in plan.routes if route not in exact])
    trie_updates, hot = update_commands(rng, trie_plan, True, count=120)
    next_hops = sorted(plan.next_hops)
    exact_updates, exact_hot, crafted = host_and_long_prefix_updates(rng, plan, colliding, 80, next_hops, long_room)
    updates = interleave(rng, trie_updates, exact_updates)
    maker = KeyMaker(rng, plan.routes + crafted, VRFS + [9], classes=[0, 0, 0, 1, 3])
    maker.aim_at(hot + exact_hot, 0.5)
    env.set_completion_backpressure(ready_random(rng, 0.5))
    env.sb.keep_records = False

    traffic = Traffic(env, maker, depth=64).start()
    await env.wait_until(lambda: env.sb.keys_accepted > 200, 5_000, "key flow")
    first_key = env.sb.keys_accepted
    window = env.start_window()
    start_cycle = env.cycle
    records = [env.send_command(command) for command in updates]
    await env.wait_until(lambda: records[-1].done.is_set(), len(records) * 5_000, "update completions")
    elapsed = env.cycle - start_cycle
    env.stop_window()
    await traffic.stop()
    await env.check_counters()
    moves = (await env.csr_read(CSR_CUCKOO_MOVES)) - moves_before
    if size == "small":
        await check_shared_buckets(env, crafted, {0: (3, 40), 1: (7, 51)}, buckets)
    env.finish()

    # Update rate
    times = {}
    previous = None
    for record in records:
        begin = record.last_beat_cycle if previous is None else max(record.last_beat_cycle, previous)
        times.setdefault(record.command.name, []).append(record.presented_cycle - begin)
        previous = record.presented_cycle
    for name, values in sorted(times.items()):
        env.log.info("uc2: %-12s %3d commands, mean %7.1f clocks, max %5d", name, len(values), statistics.mean(values), max(values))
    every = [value for values in times.values() for value in values]
    statuses = {}
    for record in records:
        statuses[record.completion.status_name] = statuses.get(record.completion.status_name, 0) + 1
    env.log.info(
        "uc2: %d updates in %d clocks, mean service %.1f clocks (target %d), statuses %s, %d cuckoo moves, "
        "%d keys at %.4f per clock",
        len(records),
        elapsed,
        statistics.mean(every),
        BUDGET_CLOCKS,
        statuses,
        moves,
        env.sb.keys_accepted - first_key,
        window.rate(),
    )
    env.log.info("uc2: %s", env.sb.summary())

    # A colliding add with all 16 shared slots held by colliding routes must find the table full.
    held = set()
    full_when_due = 0
    for record in records:
        info = record.command.info
        if record.command.opcode in (OP_ROUTE_ADD, OP_ROUTE_DEL) and info.get("vrf") == 9:
            ident = info["prefix"]
            if record.command.opcode == OP_ROUTE_ADD:
                if len(held) >= SHARED_SLOTS:
                    assert record.completion.status == ST_TABLE_FULL, f"{record.command} completed {record.completion.status_name} with {len(held)} colliding routes held"
                    full_when_due += 1
                elif record.completion.status == ST_OK:
                    held.add(ident)
            elif record.completion.status == ST_OK:
                held.discard(ident)
    env.log.info("uc2: colliding routes held at most %d, table-full checks %d", len(held), full_when_due)
    ok = statuses.get("OK", 0)
    assert ok >= 0.85 * len(records), f"only {ok} of the updates completed OK"
    assert statistics.mean(every) <= BUDGET_CLOCKS, f"updates average {statistics.mean(every):.1f} clocks"
    if size == "small":
        assert moves > 0, "no cuckoo move was made"
        assert statuses.get("TABLE_FULL", 0) > 0, "no host or long-prefix add found its table full"


# USE CASE 4
@cocotb.test()
async def uc4_ecmp_rebalance(dut):
    """Weight change and member removal under traffic: only flows whose slot changed move."""
    env = new_env(dut, seed=1404)
    await start(env)
    rng = env.rng
    loader = TableLoader(env)
    members = {1: 16, 2: 16, 3: 16, 4: 16}
    await loader.next_hops({index: random_next_hop(rng) for index in range(1, 9)})
    base, group = 100, 5
    slots = [hop for hop, weight in members.items() for _ in range(weight)]
    await loader.groups({group: slots}, {group: base})
    aggregate = (10 << 24) | (20 << 16)
    await loader.routes([Route(0, FAMILY_IPV4, 16, aggregate, KIND_ECMP, group), Route(0, FAMILY_IPV4, 0, 0, KIND_NEXT_HOP, 8)])

    flows = []
    for number in range(600):
        flows.append(
            Key(
                family=FAMILY_IPV4,
                src_addr=rng.getrandbits(32),
                dst_addr=aggregate | rng.getrandbits(16),
                proto=rng.choice([6, 17]),
                src_port=rng.getrandbits(16),
                dst_port=rng.choice([80, 443, rng.getrandbits(16)]),
                pkt_len=rng.randint(64, 1500),
            )
        )

    def flow_slot(key):
        data = key.src_addr.to_bytes(4, "big") + key.dst_addr.to_bytes(4, "big") + bytes([key.proto])
        data += key.src_port.to_bytes(2, "big") + key.dst_port.to_bytes(2, "big")
        return ((zlib.crc32(data) & 0xFFFF) * len(slots)) >> 16, zlib.crc32(data)

    tag = [0]

    def next_key():
        number = rng.randrange(len(flows))
        flow = flows[number]
        key = Key(**{**flow.__dict__, "tag": tag[0] & 0xFFFF})
        key.flow_number = number
        tag[0] += 1
        return key

    traffic = Traffic(env, next_key, depth=64).start()
    await env.clocks(3_000)

    # Weights 16/16/16/16 to 24/8/16/16, then member 3 removed
    new_slots = list(slots)
    reweight = [index for index, hop in enumerate(slots) if hop == 2][:8]
    for index in reweight:
        new_slots[index] = 1
    await env.run_commands([ecmp_member(base + index, 1) for index in reweight])
    await env.clocks(2_000)
    removed = [index for index, hop in enumerate(new_slots) if hop == 3]
    final_slots = list(new_slots)
    for number, index in enumerate(removed):
        final_slots[index] = (1, 2, 4)[number % 3]
    await env.run_commands([ecmp_member(base + index, final_slots[index]) for index in removed])
    await env.clocks(3_000)
    await traffic.stop()
    await env.check_counters()
    env.finish()

    # Per flow: the next hops seen in key order
    seen = {}
    for record in env.sb.records:
        number = getattr(record.key, "flow_number", None)
        if number is None or record.result is None:
            continue
        slot, hashed = flow_slot(record.key)
        assert record.result.flow_hash == hashed, f"flow {number}: flow hash {record.result.flow_hash:#x}, zlib gives {hashed:#x}"
        hops = seen.setdefault(number, [])
        if not hops or hops[-1] != record.result.next_hop:
            hops.append(record.result.next_hop)
    moved = steady = 0
    for number, hops in seen.items():
        slot, _ = flow_slot(flows[number])
        path = [slots[slot]]
        for table in (new_slots, final_slots):
            if table[slot] != path[-1]:
                path.append(table[slot])
        # The hops seen must follow the slot's members in order, so a flow whose slot kept
        # its member has one next hop throughout.
        assert all(hop in path for hop in hops), f"flow {number} in slot {slot} went to {hops}, its slot held {path}"
        positions = [path.index(hop) for hop in hops]
        assert positions == sorted(set(positions)), f"flow {number} went back: {hops}, its slot held {path}"
        if len(path) > 1:
            moved += 1
        else:
            steady += 1
    env.log.info("uc4: %d flows seen, %d kept their member, %d moved with their slot; %s", len(seen), steady, moved, env.sb.summary())
    assert len(seen) > 500 and moved > 50 and steady > 200


# USE CASE 6
@cocotb.test()
async def uc6_counters(dut):
    """Back-to-back hits on one rule, counter reads under traffic, clear-on-read."""
    env = new_env(dut, seed=1606)
    await start(env)
    rng = env.rng
    loader = TableLoader(env)
    await loader.next_hops({index: random_next_hop(rng) for index in range(1, 17)})
    await loader.groups({0: [3, 4, 5, 6]}, {0: 0})
    await loader.routes(
        [
            Route(0, FAMILY_IPV4, 8, 10 << 24, KIND_NEXT_HOP, 1),
            Route(0, FAMILY_IPV4, 16, (10 << 24) | (1 << 16), KIND_ECMP, 0),
            Route(0, FAMILY_IPV4, 0, 0, KIND_NEXT_HOP, 2),
        ]
    )
    hot = AclRule(
        family=FAMILY_IPV4,
        rule_id=77,
        rank=0,
        action=AclAction(count=1, qos=6),
        dst_prefix=(10 << 24) | (1 << 16),
        dst_len=16,
        proto=17,
        proto_mask=0xFF,
    )
    rules = [hot] + random_rules(rng, FAMILY_IPV4, 60, 100, range(1, 17), [0])
    tree = AclTreeBuilder(AclSpace(env.size), rng).build(9, 0, FAMILY_IPV4, rules, AclAction(count=1))
    await load_acl(loader, tree)
    await env.set_profile(0, profile_word(acl4_enable=1, acl4_table=9))

    def hot_key():
        key = Key(
            dst_addr=(10 << 24) | (1 << 16) | rng.getrandbits(16),
            src_addr=rng.getrandbits(32),
            proto=17,
            src_port=rng.getrandbits(16),
            dst_port=rng.getrandbits(16),
            pkt_len=rng.randint(64, 9000),
        )
        return key

    def mixed_key():
        if rng.random() < 0.3:
            return key_for_rule(rng, rng.choice(rules))
        return hot_key()

    # Every clock a hit on rule 77 and on a group member's next-hop counter
    reads = 0
    hot_reads = []
    traffic = Traffic(env, hot_key, depth=64).start()
    await env.wait_until(lambda: env.sb.keys_accepted > 500, 5_000, "key flow")
    window = env.start_window()
    for round_number in range(12):
        commands = [
            counter_read(MEM_RULE_COUNTER, 77, clear=round_number % 3 == 2),
            counter_read(MEM_NH_COUNTER, rng.choice([3, 4, 5, 6]), clear=round_number % 4 == 3),
        ]
        hot_reads += (await env.run_commands(commands))[:1]
        reads += len(commands)
        await env.clocks(rng.randint(50, 400))
    env.stop_window()
    await traffic.stop()
    env.log.info("uc6: hot phase %d keys in %d clocks", sum(window.accepted), window.cycles)
    assert sum(window.accepted) > 0.85 * window.cycles, "the hot rule was not hit in nearly every clock"

    # Mixed traffic with reads, then totals of every counter touched
    traffic = Traffic(env, mixed_key, depth=64).start()
    for _ in range(10):
        commands = [counter_read(MEM_RULE_COUNTER, rng.choice(rules).rule_id, clear=rng.random() < 0.3)]
        commands.append(counter_read(MEM_NH_COUNTER, rng.randint(1, 16), clear=rng.random() < 0.3))
        await env.run_commands(commands)
        reads += len(commands)
        await env.clocks(rng.randint(100, 500))
    await traffic.stop()
    finals = [counter_read(MEM_RULE_COUNTER, rule.rule_id, clear=True) for rule in rules]
    finals += [counter_read(MEM_NH_COUNTER, index, clear=True) for index in range(1, 17)]
    await env.run_commands(finals)
    reads += len(finals)
    finals = [counter_read(MEM_RULE_COUNTER, 77), counter_read(MEM_NH_COUNTER, 3)]
    records = await env.run_commands(finals)
    reads += len(finals)
    await env.check_counters()
    env.finish()
    checked = env.model.counter_reads_checked
    env.log.info("uc6: %d counter reads, %d checked against the model; %s", reads, checked, env.sb.summary())
    assert checked == reads, f"{reads} counter reads sent, {checked} checked"
    busiest = max(record.completion.counter_value()[0] for record in hot_reads if record.completion.status == ST_OK)
    assert busiest > 300, f"rule 77 counted at most {busiest} packets between reads"
    for record in records:
        assert record.completion.status == ST_OK
        assert record.completion.counter_value() == (0, 0), f"{record.command} after a clear with no traffic"
