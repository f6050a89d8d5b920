"""Reset in the middle of a host insert that moves routes, of an ACL_SWITCH and of a COUNTER_READ
with clear, with every table kind loaded, on the small build."""

from types import SimpleNamespace

import cocotb

from acl_tree import AclSpace, AclTreeBuilder, rebuilt_rules
from builder import KeyMaker, MixedKeyMaker, TableLoader, colliding_host_addresses, random_next_hop
from cocotb_top_reset_load import NEXT_HOPS, read_back, registers, reset_and_check, table_set
from cocotb_top_unit_faults import holders, host_slot_fields, keys_after, read_buckets
from env import UaruEnv, ready_random
from review_support import Traffic, check_counters, find_trie_node, ipv4, read_word
from uaru_model import Key, acl_switch, counter_read, host_buckets, mem_read, profile_word, route_add, route_del, secded
from uaru_model.acl import AclAction
from uaru_model.consts import (
    ALL_UNITS,
    CSR_CUCKOO_MOVES,
    FAMILY_IPV4,
    FAMILY_IPV6,
    MEM_ACL_L2,
    MEM_ACL_LANE0,
    MEM_ACL_ROOT,
    MEM_ECMP_GROUP,
    MEM_ECMP_MEMBER,
    MEM_HOST_SLOT0,
    MEM_LP_ARRAY,
    MEM_LP_GOLDEN,
    MEM_NH_COUNTER,
    MEM_RULE_COUNTER,
    MEM_TRIE_ROOT,
    PROFILE_RESET,
    RES_NO_ROUTE,
    SIZES,
    SRC_NONE,
    ST_OK,
)
from uaru_model.route_tables import OP_ROUTE_ADD, OP_ROUTE_DEL, HostTable

V4 = FAMILY_IPV4
V6 = FAMILY_IPV6
ACL_PROFILE = profile_word(acl4_enable=1, acl4_table=1, acl6_enable=1, acl6_table=2, port_class=0x3C)
MOVE_LIMIT = 8  # reset values of MOVE_LIMIT and BUCKET_BUDGET
BUCKET_BUDGET = 64
COLLIDE_VRF = 9
COLLIDE_BUCKETS = 3  # per way
COLLIDE_HELD = 2 * 4 * COLLIDE_BUCKETS - 1
EMPTY_KEYS = 300  # keys checked against the empty tables after each reset


# TABLES
def new_env(dut, seed):
    return UaruEnv(dut, seed=seed, units=ALL_UNITS, allow_table_full=True)


async def load(env, rng):
    """Every table kind: routes of every kind, next hops, ECMP groups, an IPv4 and an IPv6 ACL."""
    routes, groups, slot_bases, rules4, rules6 = table_set(rng)
    loader = TableLoader(env)
    await loader.next_hops({index: random_next_hop(rng) for index in range(1, NEXT_HOPS + 1)})
    await loader.groups(groups, slot_bases)
    await loader.routes(routes)
    builder = AclTreeBuilder(AclSpace(env.size), rng)
    tree4 = builder.build(1, 0, V4, rules4, AclAction(qos=1, count=1))
    tree6 = builder.build(2, 0, V6, rules6, AclAction(qos=2))
    await loader.run(tree4.commands() + tree6.commands())
    await env.set_profile(0, ACL_PROFILE)
    maker = MixedKeyMaker(rng, KeyMaker(rng, routes, [0]), {V4: (rules4, [0]), V6: (rules6, [0])}, acl_share=0.5, vrfs=[0])
    return SimpleNamespace(
        loader=loader, builder=builder, routes=routes, groups=groups, slot_bases=slot_bases,
        rules4=rules4, rules6=rules6, trees=[tree4, tree6], maker=maker,
    )


async def written_words(env, tables):
    """(memory, address) of words that the load wrote, each read back and required nonzero so
    that the check after reset means something."""
    places = [(MEM_TRIE_ROOT, (V4 << 8) | 0), (MEM_TRIE_ROOT, (V6 << 8) | 0)]
    node = await find_trie_node(env, 0, V4, ipv4(10, 1, 2, 0), 2)
    places.append((node.mem, node.addr))
    places += [(MEM_ECMP_GROUP, group) for group in (1, 2, 3)]
    places += [(MEM_ECMP_MEMBER, tables.slot_bases[group]) for group in (1, 2, 3)]
    places += [(MEM_LP_GOLDEN, 0), (MEM_LP_ARRAY, 0), (MEM_LP_GOLDEN, 1), (MEM_LP_ARRAY, 1)]
    for tree in tables.trees:
        places.append((MEM_ACL_ROOT, 2 * tree.table + tree.version))
        places += [(MEM_ACL_L2 + level - 2, addr) for (level, addr), word in sorted(tree.nodes.items()) if word][:2]
        row, lane = sorted(tree.lane_words())[0]
        places.append((MEM_ACL_LANE0 + lane, row))
    buckets = SIZES[env.size]["host_buckets"]
    for route in tables.routes:
        if (route.family, route.length) in ((V4, 32), (V6, 128)):
            for way, bucket in enumerate(host_buckets(route.vrf, route.family, route.prefix, buckets)):
                places += [(MEM_HOST_SLOT0 + 4 * way + slot, bucket) for slot in range(4)]
    written = []
    for mem, addr in places:
        word = await read_word(env, mem, addr, tag=0x6600)
        if word.data:
            written.append((mem, addr))
        else:
            # An empty host slot of a loaded route's bucket is expected, any other is not.
            assert MEM_HOST_SLOT0 <= mem < MEM_HOST_SLOT0 + 8, f"memory {mem} word {addr} reads zero after the load"
    return written


async def hit_counter(env):
    """A read of a next-hop counter that has counted before the reset."""
    records = await env.run_commands([counter_read(MEM_NH_COUNTER, index, tag=0x6700 + index) for index in range(1, NEXT_HOPS + 1)])
    counted = [record.command for record in records if record.completion.counter_value()[0]]
    assert counted, "no next-hop counter counted before the reset"
    return counted[0]


# AFTER RESET
async def check_empty(env, label, words, tables):
    """Every word the load wrote reads as the all-zero codeword, and keys of every loaded route and
    rule, with the ACL profile back on, find nothing."""
    for mem, addr in words:
        word = await read_word(env, mem, addr, tag=0x6800)
        assert (word.data, word.check) == (0, 0), f"{label}: memory {mem} word {addr} reads {word.data:#x} {word.check:#x} after init"
    first = env.sb.keys_accepted
    await env.set_profile(0, ACL_PROFILE)
    traffic = Traffic(env, tables.maker, depth=48).start()
    await env.wait_until(lambda: env.sb.keys_accepted - first >= EMPTY_KEYS, 20_000, f"{label}: keys after reset")
    await traffic.stop()
    after = keys_after(env, first)
    found = [record for record in after if record.result.status != RES_NO_ROUTE or record.result.source != SRC_NONE]
    acl = [record for record in after if record.result.acl_hit or record.result.qos or record.result.rule_id]
    env.log.info("%s: %d keys checked against the empty tables", label, len(after))
    assert len(after) >= EMPTY_KEYS, f"{label}: only {len(after)} keys checked after reset"
    assert not found, f"{label}: {len(found)} keys found a route after reset, first {found[0].result}"
    assert not acl, f"{label}: {len(acl)} keys carry ACL fields after reset"
    assert not env.sb.errors, f"{label}: scoreboard errors after reset: {env.sb.errors[:2]}"
    await env.set_profile(0, PROFILE_RESET)


async def reload_and_finish(env, rng):
    """Load everything again and run checked traffic under result backpressure."""
    tables = await load(env, rng)
    traffic = Traffic(env, tables.maker, depth=48).start()
    env.set_result_backpressure(ready_random(rng, 0.8))
    await env.clocks(1_500)
    counted = [rule for rule in tables.rules4 if rule.action.count][:4]
    await env.run_commands([counter_read(MEM_RULE_COUNTER, rule.rule_id, clear=True, tag=0x6900 + n) for n, rule in enumerate(counted)])
    await env.clocks(500)
    await traffic.stop()
    env.set_result_backpressure(None)
    assert env.sb.results_checked > 1_000, f"only {env.sb.results_checked} results checked after the reload"
    await check_counters(env)
    env.finish()


async def start_loaded(env):
    rng = env.rng
    await env.start()
    baseline = await registers(env)
    tables = await load(env, rng)
    traffic = Traffic(env, tables.maker, depth=48).start()
    env.set_result_backpressure(ready_random(rng, 0.7))
    await env.clocks(1_200)
    return baseline, tables, traffic


async def header_taken(env, record, label):
    await env.wait_until(lambda: record.last_beat_cycle is not None, 5_000, f"{label}: the command's last beat")


# HOST MOVES
def collide_buckets(tables, buckets):
    """COLLIDE_BUCKETS buckets per way that no loaded host route can use."""
    used = ({}, {})
    for route in tables.routes:
        if (route.family, route.length) in ((V4, 32), (V6, 128)):
            for way, bucket in enumerate(host_buckets(route.vrf, route.family, route.prefix, buckets)):
                used[way][bucket] = True
    ways = []
    for way in (0, 1):
        free = [bucket for bucket in range(5 + 11 * way, buckets) if bucket not in used[way]]
        ways.append(free[: 7 * COLLIDE_BUCKETS : 7])
    return ways


def host_image(words, buckets):
    """The specification's host table holding the slots read back."""
    table = HostTable(buckets)
    for (vrf, family, addr), where in holders(words).items():
        assert vrf == COLLIDE_VRF, f"slot {where} holds a route of VRF {vrf}"
        way, bucket, slot = where[0]
        data = secded.decode(words[where[0]].data, words[where[0]].check, words[where[0]].width)[0]
        table.slots[way][bucket][slot] = (family, vrf, addr, host_slot_fields(data)["result"])
    return table


def longest_insert(table, addresses):
    """(moves, address) of the spare address whose insert makes the most moves."""
    best = (0, None)
    for address in addresses:
        status, _, moves, _ = table.copy().command(OP_ROUTE_ADD, V4, COLLIDE_VRF, address, 0, MOVE_LIMIT, BUCKET_BUDGET)
        if status == 0 and moves > best[0]:
            best = (moves, address)
    return best


def opening_route(table, held, addresses):
    """Held address whose delete lets a spare address make the most moves."""
    best = (0, None)
    for address in held:
        trial = table.copy()
        trial.command(OP_ROUTE_DEL, V4, COLLIDE_VRF, address, 0, MOVE_LIMIT, BUCKET_BUDGET)
        moves = longest_insert(trial, addresses)[0]
        if moves > best[0]:
            best = (moves, address)
    return best[1]


@cocotb.test()
async def reset_mid_cuckoo_move(dut):
    """Fill three buckets of each way to one free slot, add a route whose insert must make two or
    more moves, and reset once CUCKOO_MOVES shows a move done with another still to come."""
    env = new_env(dut, seed=4501)
    rng = env.rng
    baseline, tables, traffic = await start_loaded(env)
    buckets = SIZES[env.size]["host_buckets"]
    assert buckets == 64, "this test needs the small build"
    words = await written_words(env, tables)
    counter = await hit_counter(env)

    # Colliding routes
    way0, way1 = collide_buckets(tables, buckets)
    addresses = colliding_host_addresses(rng, COLLIDE_VRF, buckets, set(way0), set(way1), 80)
    held = []
    while len(held) < COLLIDE_HELD:
        address = addresses.pop(0)
        completion = await env.command(route_add(COLLIDE_VRF, V4, 32, address, index=1 + len(held) % NEXT_HOPS, tag=0x6A00 + len(held)))
        if completion.status == ST_OK:
            held.append(address)
    shared = [(0, bucket) for bucket in way0] + [(1, bucket) for bucket in way1]

    # Inserts until one is caught between two moves
    caught = None
    for attempt in range(4):
        image = host_image(await read_buckets(env, shared, tag=0x6B00), buckets)
        moves, newcomer = longest_insert(image, addresses)

        # A random fill can leave its free slot where no chain of moves leads. One held route is
        # then deleted, the one whose slot gives a spare address the longest insert.
        if moves < 2:
            opened = opening_route(image, held, addresses)
            assert opened is not None, f"attempt {attempt}: no held route opens a slot that needs two moves"
            removed = await env.command(route_del(COLLIDE_VRF, V4, 32, opened, tag=0x6B80 + attempt))
            assert removed.status == ST_OK, removed.status_name
            held.remove(opened)
            image = host_image(await read_buckets(env, shared, tag=0x6B00), buckets)
            moves, newcomer = longest_insert(image, addresses)
        assert moves >= 2, f"attempt {attempt}: no spare address needs two moves (best {moves})"
        addresses.remove(newcomer)
        before = await env.csr_read(CSR_CUCKOO_MOVES)
        record = env.send_command(route_add(COLLIDE_VRF, V4, 32, newcomer, index=5, tag=0x6C00 + attempt))
        await header_taken(env, record, "cuckoo insert")
        done = 0
        for _ in range(2_000):
            done = (await env.csr_read(CSR_CUCKOO_MOVES)) - before
            if done or record.done.is_set():
                break
        env.log.info("attempt %d: insert of %#x needs %d moves, %d seen done", attempt, newcomer, moves, done)
        if 0 < done < moves and not record.done.is_set():
            caught = (newcomer, moves, done)
            break
        await env.wait_event(record.done, 5_000, "completion of a missed cuckoo insert")
        assert record.completion.status == ST_OK, record.completion.status_name
        # Free the slot again for the next attempt
        removed = await env.command(route_del(COLLIDE_VRF, V4, 32, newcomer, tag=0x6C10 + attempt))
        assert removed.status == ST_OK, removed.status_name
    assert caught, "no insert was caught between its moves in four attempts"

    first_key = Key(tag=0x6D01, vrf=COLLIDE_VRF, dst_addr=caught[0], src_addr=rng.getrandbits(32), proto=6, pkt_len=64)
    record = await reset_and_check(env, "mid-move", baseline, first_key, counter, traffic)
    assert record.completion.status == ST_OK and record.completion.counter_value() == (0, 0), (
        f"mid-move: first-cycle COUNTER_READ gave {record.completion.status_name} {record.completion.counter_value()}"
    )
    slots = await read_buckets(env, shared, tag=0x6E00)
    assert not holders(slots) and all((word.data, word.check) == (0, 0) for word in slots.values()), "mid-move: host slots hold words after init"
    await check_empty(env, "mid-move", words, tables)
    again = await env.command(route_add(COLLIDE_VRF, V4, 32, caught[0], index=5, tag=0x6D02))
    assert again.status == ST_OK, f"mid-move: the interrupted insert sent again completed {again.status_name}"
    await reload_and_finish(env, rng)


@cocotb.test()
async def reset_mid_acl_switch(dut):
    """Load a rebuilt IPv4 ACL into version 1 under traffic and reset between the ACL_SWITCH's
    last beat and its completion."""
    env = new_env(dut, seed=4502)
    rng = env.rng
    baseline, tables, traffic = await start_loaded(env)
    rules = rebuilt_rules(rng, tables.rules4, added=6, next_hops=range(1, NEXT_HOPS + 1))
    rebuilt = tables.builder.build(1, 1, V4, rules, AclAction(qos=3, count=1))
    await tables.loader.run(rebuilt.commands())
    tables.trees.append(rebuilt)
    tables.maker.acl_sets[V4] = (tables.rules4 + rules, [0])
    await env.clocks(300)
    words = await written_words(env, tables)
    counter = await hit_counter(env)

    record = env.send_command(acl_switch(1, tag=0x6F00))
    await header_taken(env, record, "ACL_SWITCH")
    await env.clocks(rng.randint(0, 2))
    assert not record.done.is_set(), "the ACL_SWITCH completed before the reset, so the case was missed"
    first_key = Key(tag=0x6F01, dst_addr=ipv4(10, 1, 2, 7), src_addr=rng.getrandbits(32), proto=17, pkt_len=128)
    record = await reset_and_check(env, "mid-switch", baseline, first_key, mem_read(MEM_ACL_ROOT, 3, tag=0x6F02), traffic)
    assert read_back(record) == (0, 0), f"mid-switch: version 1 root of table 1 reads {read_back(record)}"
    await check_empty(env, "mid-switch", words, tables)
    await env.set_profile(0, ACL_PROFILE)
    switched = await env.command(acl_switch(1, tag=0x6F03))
    assert switched.status == ST_OK and switched.data & 1 == 1, f"mid-switch: first switch after reset gave {switched.status_name} {switched.data}"
    switched = await env.command(acl_switch(1, tag=0x6F04))
    assert switched.data & 1 == 0, f"mid-switch: second switch after reset gave {switched.data}"
    await env.set_profile(0, PROFILE_RESET)
    await reload_and_finish(env, rng)


@cocotb.test()
async def reset_mid_counter_read(dut):
    """Read a rule counter that traffic hits, then reset between the last beat of a COUNTER_READ
    with clear of the same counter and its completion."""
    env = new_env(dut, seed=4503)
    rng = env.rng
    baseline, tables, traffic = await start_loaded(env)
    counted = [rule for rule in tables.rules4 if rule.action.count]
    tables.maker.aim_at_rules(counted, 0.3, [0])
    await env.clocks(600)
    words = await written_words(env, tables)
    # Rules shadowed by an earlier rule never count, so the case takes the first that has.
    reads = await env.run_commands([counter_read(MEM_RULE_COUNTER, rule.rule_id, tag=0x7000 + n) for n, rule in enumerate(counted)])
    hit = [rule for rule, read in zip(counted, reads) if read.completion.counter_value()[0]]
    assert hit, f"none of the {len(counted)} counting rules counted before the reset"
    rule = hit[0]

    record = env.send_command(counter_read(MEM_RULE_COUNTER, rule.rule_id, clear=True, tag=0x7101))
    await header_taken(env, record, "COUNTER_READ")
    # A read waits for the next bubble to pass stage 53, so the reset falls within the shortest
    # span seen above.
    span = min(read.completion_cycle - read.last_beat_cycle for read in reads)
    await env.clocks(rng.randint(0, span // 2))
    env.log.info("COUNTER_READ with clear: reset after its last beat, shortest read %d cycles", span)
    assert not record.done.is_set(), "the COUNTER_READ completed before the reset, so the case was missed"
    first_key = Key(tag=0x7102, dst_addr=ipv4(10, 1, 2, 9), src_addr=rng.getrandbits(32), proto=6, pkt_len=200)
    record = await reset_and_check(env, "mid-counter-read", baseline, first_key,
                                   counter_read(MEM_RULE_COUNTER, rule.rule_id, tag=0x7103), traffic)
    assert record.completion.status == ST_OK and record.completion.counter_value() == (0, 0), (
        f"mid-counter-read: first-cycle COUNTER_READ gave {record.completion.status_name} {record.completion.counter_value()}"
    )
    await check_empty(env, "mid-counter-read", words, tables)
    again = await env.command(counter_read(MEM_RULE_COUNTER, rule.rule_id, tag=0x7104))
    assert again.counter_value() == (0, 0), f"mid-counter-read: rule counter reads {again.counter_value()} with an empty ACL"
    await reload_and_finish(env, rng)
