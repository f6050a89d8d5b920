from dataclasses import dataclass

import cocotb

from builder import Route, TableLoader, random_next_hop
from env import UaruEnv, ready_random
from pin_access import EdgeLog
from review_support import AimedKeys, CompletionHold, Traffic, check_counters, double_error, errlog_head, ipv4, key_to, read_word, stall_phases
from uaru_model import (
    Key,
    acl_node,
    acl_root,
    acl_rule,
    counter_read,
    ecmp_group,
    ecmp_group_entry,
    ecmp_member,
    host_buckets,
    mem_read,
    nh_write,
    profile_word,
    route_add,
    route_del,
    route_mod,
    sync,
)
from uaru_model.acl import F_DST_ADDR, F_SRC_ADDR, AclAction, AclRoot, AclRule, acl_internal, acl_leaf
from uaru_model.consts import (
    ADDR_BITS,
    CSR_ECC_CORRECTED,
    CSR_ECC_UNCORRECTABLE,
    CSR_ERRLOG_POP,
    CSR_STATUS,
    FAMILY_IPV4,
    FAMILY_IPV6,
    KIND_ECMP,
    KIND_NEXT_HOP,
    LATENCY,
    MEM_ECMP_GROUP,
    MEM_ECMP_MEMBER,
    MEM_HOST_SLOT0,
    MEM_LP_ARRAY,
    MEM_LP_GOLDEN,
    MEM_NEXT_HOP,
    MEM_NH_COUNTER,
    RES_BYPASS,
    RES_DENY,
    RES_FORWARD,
    RES_LOOKUP_ERROR,
    RES_NO_ROUTE,
    SIZES,
    SRC_HOST,
    SRC_LONG_PREFIX,
    SRC_REDIRECT,
    ST_EXISTS,
    ST_NOT_FOUND,
    ST_OK,
    STATUS_CMD_BUSY,
    STATUS_CPL_STALLED,
)
from uaru_model.hostlp import host_slot

HOST_BUCKETS = SIZES["small"]["host_buckets"]
STALL = 2_000  # clocks the completion port is held in the read buffer cases


async def setup(dut, seed):
    env = UaruEnv(dut, size="small", seed=seed)
    log = EdgeLog(dut, env)
    await env.start()
    return env, log, TableLoader(env)


async def finish(env):
    await env.drain()
    await check_counters(env)
    env.finish()


def forwarded(env, predicate):
    """Checked results of FORWARD whose key and result satisfy predicate."""
    return sum(
        1
        for record in env.sb.records
        if record.checked and record.result.status == RES_FORWARD and predicate(record.key, record.result)
    )


async def held_commands(env, log, commands, stall=STALL):
    """Send commands against a completion port held from idle for stall clocks, then release
    it with random backpressure. Returns the records, the last beats accepted during the hold
    and the edge of the first completion beat after it."""
    env.set_completion_backpressure(stall_phases(1 << 40, 0))
    await env.clocks(4)
    lasts_before = len(log.edges["cmd_last"])
    records = [env.send_command(command) for command in commands]
    await env.clocks(stall)
    lasts = log.edges["cmd_last"][lasts_before:]
    status = await env.csr_read(CSR_STATUS)
    assert status & STATUS_CPL_STALLED and not status & STATUS_CMD_BUSY, f"STATUS {status:#x} while the port is held"
    assert not any(record.done.is_set() for record in records), "a completion left through a held port"
    release = env.cycle
    env.set_completion_backpressure(ready_random(env.rng, 0.5))
    await env.wait_until(lambda: all(record.done.is_set() for record in records), 30_000, "completions after the hold")
    env.set_completion_backpressure(None)
    moved = min(edge for edge in log.edges["cpl"] if edge > release)
    return records, len(lasts), moved


def check_started(env, records, moved, before, after, what):
    """Commands of before must have executed while the port was held, and those of after
    only once it moved, by their commit points against the keys of L cycles before that."""
    floor = env.sb.keys_before_cycle(moved - LATENCY)
    points = [record.completion.commit_point for record in records]
    env.log.info("%s: commit points %s, %d keys accepted L cycles before the port moved", what, points, floor)
    for number in before:
        assert points[number] < floor, f"{what}: {records[number].command} executed only after the port moved"
    for number in after:
        assert points[number] >= floor, (
            f"{what}: {records[number].command} executed at commit point {points[number]} while the port was held"
        )


@cocotb.test()
async def spec_read_buffer(dut):
    """MEM_READ and COUNTER_READ behind an earlier read completion that waits on a held
    completion port, under traffic that counts on the read counter."""
    env, log, loader = await setup(dut, seed=3101)
    rng = env.rng
    hold = CompletionHold(dut, env)
    entries = {}
    while len(entries) < 8:
        entry = random_next_hop(rng)
        if entry not in entries.values():
            entries[len(entries) + 1] = entry
    await loader.next_hops(entries)
    await loader.routes([Route(0, FAMILY_IPV4, 8, ipv4(10, 0, 0, 0), KIND_NEXT_HOP, 1)])
    traffic = Traffic(env, AimedKeys(rng, [(0, FAMILY_IPV4, ipv4(10, 0, 0, 0), 8)]), depth=64).start()
    await env.clocks(300)

    # Read behind a read
    commands = [
        mem_read(MEM_NEXT_HOP, 2, tag=0x3100),
        mem_read(MEM_NEXT_HOP, 3, tag=0x3101),
        nh_write(4, random_next_hop(rng), tag=0x3102),
        mem_read(MEM_NEXT_HOP, 4, tag=0x3103),
    ]
    records, accepted, moved = await held_commands(env, log, commands)
    assert accepted == 2, f"{accepted} commands accepted behind a held MEM_READ completion, expected 2"
    check_started(env, records, moved, [0], [1, 2, 3], "read behind a read")

    # Counter reads, one with clear, and a MEM_READ behind them
    commands = [
        counter_read(MEM_NH_COUNTER, 1, clear=True, tag=0x3110),
        counter_read(MEM_NH_COUNTER, 1, tag=0x3111),
        mem_read(MEM_NEXT_HOP, 5, tag=0x3112),
        counter_read(MEM_NH_COUNTER, 1, clear=True, tag=0x3113),
        sync(tag=0x3114),
    ]
    records, accepted, moved = await held_commands(env, log, commands)
    assert accepted == 2, f"{accepted} commands accepted behind a held COUNTER_READ completion, expected 2"
    check_started(env, records, moved, [0], [1, 2, 3, 4], "counter reads")
    first = records[0].completion
    assert first.status == ST_OK and first.counter_value()[0] > STALL // 2, (
        f"COUNTER_READ with clear returned {first.counter_value()} after the key flow"
    )

    # Writes pass a held read, the next read waits
    commands = [
        mem_read(MEM_NEXT_HOP, 6, tag=0x3120),
        nh_write(5, random_next_hop(rng), tag=0x3121),
        nh_write(6, random_next_hop(rng), tag=0x3122),
        mem_read(MEM_NEXT_HOP, 5, tag=0x3123),
        nh_write(7, random_next_hop(rng), tag=0x3124),
        mem_read(MEM_NEXT_HOP, 6, tag=0x3125),
    ]
    records, accepted, moved = await held_commands(env, log, commands)
    assert accepted == 4, f"{accepted} commands accepted with two writes behind a held MEM_READ, expected 4"
    check_started(env, records, moved, [0, 1, 2], [3, 4, 5], "writes behind a read")

    await traffic.stop()
    await finish(env)
    env.log.info("completion port: %d stalled edges, %d inside a completion", hold.stalls, hold.inner_stalls)
    assert not hold.errors, f"{len(hold.errors)} completion port errors, first: {hold.errors[0]}"
    assert hold.inner_stalls > 0, "no stall fell inside a completion of more than one beat"
    assert env.model.counter_reads_checked == 3, f"{env.model.counter_reads_checked} of 3 counter reads checked"


# ROUTE COMMAND BITS
ADDRESS4 = ipv4(10, 20, 30, 40)
ADDRESS6 = 0x2001_0DB8_1234_5678_9ABC_DEF0_1357_9BDF
ROUTE_VRF = 7
LENGTHS4 = [0, 7, 13, 20, 24, 31, 32]
LENGTHS6 = [0, 17, 48, 63, 65, 90, 127, 128]
RESERVED_ROUTE_PAYLOAD = [(15, 9), (95, 42)]
RESERVED_PAYLOAD = {
    "nh_write": [(95, 48)],
    "ecmp_group": [(95, 48)],
    "ecmp_member": [(95, 32)],
    "mem_read": [(7, 6), (95, 32)],
    "counter_read": [(7, 6), (95, 33)],
    "sync": [(95, 0)],
}


def top_bits(family, address, length):
    width = ADDR_BITS[family]
    return (address >> (width - length)) << (width - length) if length else 0


def spec_routes():
    """Nested routes of every table along one IPv4 and one IPv6 address, each to its own next
    hop, and the /20 to ECMP group 3."""
    routes = []
    index = 1
    for family, address, lengths in ((FAMILY_IPV4, ADDRESS4, LENGTHS4), (FAMILY_IPV6, ADDRESS6, LENGTHS6)):
        for length in lengths:
            kind = KIND_ECMP if (family, length) == (FAMILY_IPV4, 20) else KIND_NEXT_HOP
            routes.append(Route(ROUTE_VRF, family, length, top_bits(family, address, length), kind, 3 if kind else index))
            index += 1
    return routes


def with_reserved(rng, command, ranges):
    """The command with random ones in its reserved header bits and in the given payload bit
    ranges, which the block must ignore."""
    for high, low in ranges:
        command.payload |= rng.getrandbits(high - low + 1) << low
    command.reserved_header = rng.randint(1, 15)
    return command


def junk_prefix(rng, route):
    """The route's prefix with random bits beyond its length and, for IPv4, above bit 31."""
    width = ADDR_BITS[route.family]
    prefix = route.prefix | (rng.getrandbits(width - route.length) if route.length < width else 0)
    if route.family == FAMILY_IPV4:
        prefix |= rng.getrandbits(96) << 32
    return prefix


def noisy(rng, command_of_prefix, route):
    return with_reserved(rng, command_of_prefix(junk_prefix(rng, route)), RESERVED_ROUTE_PAYLOAD)


def route_regions(routes):
    """Address regions in which each route is the longest match: its prefix with the next
    bit flipped, so that the next longer route of the chain does not cover it."""
    regions = []
    for route in routes:
        width = ADDR_BITS[route.family]
        if route.length == width:
            regions.append((route.vrf, route.family, route.prefix, width))
            continue
        flipped = top_bits(route.family, ADDRESS4 if route.family == FAMILY_IPV4 else ADDRESS6, route.length + 1)
        flipped ^= 1 << (width - route.length - 1)
        regions.append((route.vrf, route.family, flipped, route.length + 1))
    return regions


async def expect_statuses(env, commands, status):
    records = await env.run_commands(commands)
    for record in records:
        assert record.completion.status == status, (
            f"{record.command} completed {record.completion.status_name}, expected the status of the clean command"
        )
    return records


@cocotb.test()
async def spec_route_bits_ignored(dut):
    """Route commands with random bits beyond the prefix length, above bit 31 of IPv4
    prefixes, and in reserved header and payload bits, and other commands with reserved
    bits set. Every command must act as its clean form."""
    env, log, loader = await setup(dut, seed=3102)
    rng = env.rng
    await loader.next_hops({index: random_next_hop(rng) for index in range(1, 41)})
    routes = spec_routes()
    traffic = Traffic(env, AimedKeys(rng, route_regions(routes), vrfs=(ROUTE_VRF,), miss_share=0.02), depth=64).start()

    # Group 3 and its members, written with reserved bits
    commands = [with_reserved(rng, ecmp_member(40 + slot, 36 + slot), RESERVED_PAYLOAD["ecmp_member"]) for slot in range(4)]
    commands.append(with_reserved(rng, ecmp_group(3, 40, 4), RESERVED_PAYLOAD["ecmp_group"]))
    commands.append(with_reserved(rng, nh_write(39, random_next_hop(rng)), RESERVED_PAYLOAD["nh_write"]))
    commands.append(with_reserved(rng, sync(), RESERVED_PAYLOAD["sync"]))
    await expect_statuses(env, commands, ST_OK)

    # Adds with junk, then the same routes again with other junk
    def add(route):
        return lambda prefix: route_add(route.vrf, route.family, route.length, prefix, route.kind, route.index)

    await expect_statuses(env, [noisy(rng, add(route), route) for route in routes], ST_OK)
    await env.clocks(1_500)
    await expect_statuses(env, [noisy(rng, add(route), route) for route in routes], ST_EXISTS)

    # Stored host slots and long-prefix entries hold the clean route
    for route in routes:
        width = ADDR_BITS[route.family]
        if route.length == width:
            want = host_slot(route.family, route.vrf, route.prefix, (route.kind << 16) | route.index)
            found = []
            for way, bucket in enumerate(host_buckets(route.vrf, route.family, route.prefix, HOST_BUCKETS)):
                for slot in range(4):
                    word = await read_word(env, MEM_HOST_SLOT0 + 4 * way + slot, bucket)
                    found.append(word.data)
            assert want in found, f"no host slot of the buckets of /{route.length} holds the clean route {want:#x}"
    lp_entries = sorted(index for index in env.model.head.lp_used)
    assert len(lp_entries) == 3, f"the model holds long-prefix entries {lp_entries}"
    for index in lp_entries:
        for mem in (MEM_LP_GOLDEN, MEM_LP_ARRAY):
            word = await read_word(env, mem, index)
            data, check = env.model.head.word(mem, index)
            assert (word.data, word.check) == (data, check), (
                f"long-prefix memory {mem} entry {index} holds {word.data:#x} check {word.check:#x}, "
                f"expected the clean entry {data:#x} check {check:#x}"
            )
    await env.clocks(1_000)

    # Modify with junk, each route to a new next hop
    def modify(route):
        return lambda prefix: route_mod(route.vrf, route.family, route.length, prefix, KIND_NEXT_HOP, route.index)

    for route in routes:
        route.kind, route.index = KIND_NEXT_HOP, 20 + (route.index % 20)
    await expect_statuses(env, [noisy(rng, modify(route), route) for route in routes], ST_OK)
    await env.clocks(1_500)

    # Reads with reserved bits
    commands = [with_reserved(rng, mem_read(MEM_NEXT_HOP, 39), RESERVED_PAYLOAD["mem_read"])]
    commands.append(with_reserved(rng, counter_read(MEM_NH_COUNTER, 22), RESERVED_PAYLOAD["counter_read"]))
    await expect_statuses(env, commands, ST_OK)

    # Delete every other route with junk, twice
    def delete(route):
        return lambda prefix: route_del(route.vrf, route.family, route.length, prefix)

    gone = routes[1::2]
    await expect_statuses(env, [noisy(rng, delete(route), route) for route in gone], ST_OK)
    await env.clocks(1_500)
    await expect_statuses(env, [noisy(rng, delete(route), route) for route in gone], ST_NOT_FOUND)
    await expect_statuses(env, [noisy(rng, modify(route), route) for route in gone], ST_NOT_FOUND)
    await env.clocks(1_000)
    await traffic.stop()

    # Each route decided keys while present
    missed = []
    for route in routes:
        def hit(key, result, route=route):
            return key.family == route.family and result.match_len == route.length and result.next_hop == route.index
        if not forwarded(env, hit):
            missed.append(f"/{route.length} family {route.family}")
    assert not missed, f"no key was forwarded by the modified routes {missed}"
    hosts = forwarded(env, lambda key, result: result.source == SRC_HOST)
    long_prefixes = forwarded(env, lambda key, result: result.source == SRC_LONG_PREFIX)
    group = forwarded(env, lambda key, result: result.match_len == 20 and 36 <= result.next_hop <= 39)
    env.log.info("route bits: %d host, %d long-prefix and %d group results forwarded", hosts, long_prefixes, group)
    assert hosts and long_prefixes and group, "a host, long-prefix or group route never forwarded a key"
    await finish(env)


# KEY BITS
ACL_TABLE = 5
ACL_ROW = 3
ACL_CHILD_BASE = 16
DENY_RULE = AclRule(
    family=FAMILY_IPV4,
    rule_id=11,
    rank=0,
    action=AclAction(deny=1, count=1, qos=2),
    dst_prefix=ipv4(10, 1, 0, 0),
    dst_len=16,
)
CATCH_ALL_RULE = AclRule(family=FAMILY_IPV4, rule_id=12, rank=5, action=AclAction(count=1, qos=5))


@dataclass
class NoisyKey(Key):
    """A key whose beat also carries ones in the reserved bits 23 and 511:358."""

    reserved: int = 0

    def encode(self):
        return super().encode() | ((self.reserved & 1) << 23) | ((self.reserved >> 1) << 358)


def acl_cut_tree():
    """An IPv4 table whose root cuts source address bits 33:32 and destination bit 40, which
    an IPv4 key reads as zero. Child 0 is a leaf with both rules, and the other seven children
    are empty, so a key that reads its upper address bits gets the root's default instead."""
    root_node = acl_internal(ACL_CHILD_BASE, [(F_SRC_ADDR, 32, 2), (F_DST_ADDR, 40, 1)])
    lane = DENY_RULE.encode() | (CATCH_ALL_RULE.encode() << 256)
    commands = [acl_rule(0, ACL_ROW, FAMILY_IPV4, lane)]
    commands += [acl_node(2, ACL_CHILD_BASE + child, acl_leaf(ACL_ROW, 0b11) if child == 0 else 0) for child in range(8)]
    root = AclRoot(valid=1, family=FAMILY_IPV4, default_action=AclAction(qos=3), node=root_node).encode()
    commands.append(acl_root(ACL_TABLE, 0, root, rules=(DENY_RULE, CATCH_ALL_RULE)))
    return commands


class NoisyKeys:
    """Keys aimed at regions, with random reserved bits and random IPv4 address bits 127:32,
    sent in frames of one to six beats so that tlast is low on most keys."""

    def __init__(self, env, regions, classes):
        self.env = env
        self.aimed = AimedKeys(env.rng, regions, miss_share=0.05)
        self.classes = classes
        self.frames = 0
        self.open_beats = 0

    def make(self):
        rng = self.env.rng
        base = self.aimed()
        key = NoisyKey(**{name: getattr(base, name) for name in Key.__dataclass_fields__})
        key.ingress_class = rng.choice(self.classes)
        if rng.random() < 0.9:
            key.reserved = rng.getrandbits(155)
        if key.family == FAMILY_IPV4 and rng.random() < 0.8:
            key.src_addr |= rng.getrandbits(96) << 32
            key.dst_addr |= rng.getrandbits(96) << 32
        return key

    def send(self, count):
        env = self.env
        sent = 0
        while sent < count:
            size = min(count - sent, env.rng.randint(1, 6))
            keys = [self.make() for _ in range(size)]
            for key in keys:
                env.sb.key_queued(key)
            env.key_source.send_nowait([key.encode() for key in keys])
            self.frames += 1
            self.open_beats += size - 1
            sent += size
        env.wake_event.set()

    async def stream(self, stop, depth=64):
        while not stop():
            if self.env.keys_queued() < depth:
                self.send(depth)
            await self.env.clocks(16)


@cocotb.test()
async def spec_key_bits_ignored(dut):
    """Keys with ones in their reserved bits, in IPv4 address bits 127:32 and with tlast low
    on most beats, over every route kind, an ECMP group and an IPv4 ACL that cuts above
    bit 31. Every result must equal the model's for the clean key."""
    env, log, loader = await setup(dut, seed=3103)
    rng = env.rng
    await loader.next_hops({index: random_next_hop(rng) for index in range(1, 17)})
    await loader.groups({0: [2, 3, 4, 5, 5, 4]}, {0: 0})
    host4 = ipv4(10, 2, 3, 4)
    host6 = 0x2001_0DB8_0000_0042_0000_0000_0000_0001
    long6 = 0x2001_0DB8_0000_0042_ABCD << 48
    routes = [
        Route(0, FAMILY_IPV4, 0, 0, KIND_NEXT_HOP, 10),
        Route(0, FAMILY_IPV4, 8, ipv4(10, 0, 0, 0), KIND_NEXT_HOP, 1),
        Route(0, FAMILY_IPV4, 16, ipv4(10, 1, 0, 0), KIND_ECMP, 0),
        Route(0, FAMILY_IPV4, 32, host4, KIND_NEXT_HOP, 6),
        Route(0, FAMILY_IPV6, 32, 0x2001_0DB8 << 96, KIND_NEXT_HOP, 7),
        Route(0, FAMILY_IPV6, 80, long6, KIND_NEXT_HOP, 8),
        Route(0, FAMILY_IPV6, 128, host6, KIND_NEXT_HOP, 9),
    ]
    await loader.routes(routes)
    await loader.run(acl_cut_tree())
    await env.set_profile(0, profile_word(acl4_enable=1, acl4_table=ACL_TABLE))
    regions = [(route.vrf, route.family, route.prefix, route.length) for route in routes[1:]]
    regions += [(0, FAMILY_IPV6, 0x2001_0DB8_0000_0042 << 64, 64)]
    maker = NoisyKeys(env, regions, classes=[0, 0, 1])

    running = [True]
    cocotb.start_soon(maker.stream(lambda: not running[0]))
    await env.wait_until(lambda: env.sb.keys_accepted >= 6_000, 40_000, "6,000 keys")
    running[0] = False
    await env.drain()

    # Keys whose dropped bits would have changed each decision
    records = [record for record in env.sb.records if record.checked]

    def upper(record):
        return record.key.family == FAMILY_IPV4 and (record.key.src_addr >> 32 or record.key.dst_addr >> 32)

    def cut_junk(record):
        return (record.key.src_addr >> 32) & 3 or (record.key.dst_addr >> 40) & 1

    acl = [r for r in records if upper(r) and r.key.ingress_class == 0 and cut_junk(r) and r.result.acl_hit]
    denied = [r for r in records if upper(r) and r.result.status == RES_DENY]
    hosts = [r for r in records if upper(r) and r.result.source == SRC_HOST]
    group = [r for r in records if upper(r) and r.result.status == RES_FORWARD and r.result.match_len == 16]
    reserved = [r for r in records if r.key.reserved and r.result.status == RES_FORWARD]
    ipv6 = [r for r in records if r.key.family == FAMILY_IPV6 and r.key.reserved and r.result.source == SRC_LONG_PREFIX]
    env.log.info(
        "key bits: %d keys in %d frames (%d with tlast low), %d ACL hits past the cut, %d denied, %d host, "
        "%d group, %d forwarded with reserved bits, %d long-prefix",
        len(records), maker.frames, maker.open_beats, len(acl), len(denied), len(hosts), len(group), len(reserved), len(ipv6),
    )
    assert maker.open_beats > len(records) // 2, "too few keys were sent with tlast low"
    checks = (("ACL", acl), ("deny", denied), ("host", hosts), ("group", group), ("reserved", reserved), ("long-prefix", ipv6))
    for name, found in checks:
        assert len(found) >= 20, f"only {len(found)} {name} results from keys with ignored bits set"
    await check_counters(env)
    env.finish()


# WORDS A KEY DOES NOT READ
BAD_NEXT_HOP = 7
BAD_GROUP = 2
BAD_SLOT = 16
REGIONS = {
    "bad next hop": ipv4(10, 7, 0, 0),
    "bad group": ipv4(10, 2, 0, 0),
    "bad member": ipv4(10, 3, 0, 0),
    "clean": ipv4(10, 1, 0, 0),
    "no route": ipv4(11, 0, 0, 0),
}
CLASS_ROUTE, CLASS_BYPASS, CLASS_DENY, CLASS_BAD_REDIRECT, CLASS_REDIRECT = range(5)
TCP, UDP = 6, 17


def leaf_table(table, rules):
    """An IPv4 table whose root is a leaf of row 2 holding up to two rules in lane 0."""
    lane = 0
    for half, rule in enumerate(rules):
        lane |= rule.encode() << (256 * half)
    root = AclRoot(valid=1, family=FAMILY_IPV4, node=acl_leaf(2, (1 << len(rules)) - 1)).encode()
    return [acl_rule(0, 2, FAMILY_IPV4, lane), acl_root(table, 0, root, rules=tuple(rules))]


def redirect_table(table, target):
    """An IPv4 table with an empty root node and a default action that redirects."""
    action = AclAction(redirect=1, qos=7, target=target)
    return [acl_root(table, 0, AclRoot(valid=1, family=FAMILY_IPV4, default_action=action).encode())]


@cocotb.test()
async def spec_unread_words(dut):
    """Uncorrectable next-hop, group and member words, and the words at index 0, met by keys
    that must not read them: denied, bypassed without a redirect and unrouted keys, and keys
    that already met an error. Every key that reads a broken word gets LOOKUP_ERROR and adds
    exactly one uncorrectable event, and no other key adds one."""
    env, log, loader = await setup(dut, seed=3104)
    rng = env.rng
    entries = {index: random_next_hop(rng) for index in range(1, 9)}
    await loader.next_hops(entries)
    await loader.groups({1: [1, 2, 3, 4], 3: [5, 6]}, {1: 4, 3: BAD_SLOT})
    await loader.run([ecmp_group(BAD_GROUP, 8, 2)])
    routes = [
        Route(0, FAMILY_IPV4, 16, REGIONS["bad next hop"], KIND_NEXT_HOP, BAD_NEXT_HOP),
        Route(0, FAMILY_IPV4, 16, REGIONS["bad group"], KIND_ECMP, BAD_GROUP),
        Route(0, FAMILY_IPV4, 16, REGIONS["bad member"], KIND_ECMP, 3),
        Route(0, FAMILY_IPV4, 16, REGIONS["clean"], KIND_NEXT_HOP, 1),
    ]
    await loader.routes(routes)

    # ACL tables: deny TCP, redirect to the broken next hop, redirect to a clean one
    deny = AclRule(family=FAMILY_IPV4, rule_id=21, rank=0, action=AclAction(deny=1, count=1, qos=1), proto=TCP, proto_mask=0xFF)
    rest = AclRule(family=FAMILY_IPV4, rule_id=22, rank=5, action=AclAction(qos=4))
    await loader.run(leaf_table(1, [deny, rest]) + redirect_table(2, BAD_NEXT_HOP) + redirect_table(3, 1))
    await env.set_profile(CLASS_BYPASS, profile_word(route_enable=0))
    await env.set_profile(CLASS_DENY, profile_word(acl4_enable=1, acl4_table=1))
    await env.set_profile(CLASS_BAD_REDIRECT, profile_word(route_enable=0, acl4_enable=1, acl4_table=2))
    await env.set_profile(CLASS_REDIRECT, profile_word(route_enable=0, acl4_enable=1, acl4_table=3))

    # Broken words, and index 0 of each table, which no route names
    planted = [
        double_error(MEM_NEXT_HOP, BAD_NEXT_HOP, entries[BAD_NEXT_HOP]),
        double_error(MEM_NEXT_HOP, 0, 0),
        double_error(MEM_ECMP_GROUP, BAD_GROUP, ecmp_group_entry(8, 2)),
        double_error(MEM_ECMP_GROUP, 0, 0),
        double_error(MEM_ECMP_MEMBER, BAD_SLOT, 5),
        double_error(MEM_ECMP_MEMBER, 0, 0),
    ]
    await loader.run(planted)
    corrected_before = await env.csr_read(CSR_ECC_CORRECTED)
    uncorrectable_before = await env.csr_read(CSR_ECC_UNCORRECTABLE)

    def make_key():
        region = rng.choice(list(REGIONS.values()))
        key = key_to(0, 0, FAMILY_IPV4, region | rng.getrandbits(16), rng, ingress_class=rng.randrange(5))
        key.tag = rng.getrandbits(16)
        key.proto = rng.choice([TCP, UDP])
        return key

    traffic = Traffic(env, make_key, depth=64).start()
    await env.wait_until(lambda: env.sb.keys_accepted >= 5_000, 40_000, "5,000 keys")
    await traffic.stop()
    corrected = await env.csr_read(CSR_ECC_CORRECTED) - corrected_before
    uncorrectable = await env.csr_read(CSR_ECC_UNCORRECTABLE) - uncorrectable_before

    # Every LOOKUP_ERROR that the model expected is one read of a broken word
    records = [record for record in env.sb.records if record.checked]
    errors = sum(1 for record in records if record.result.status == RES_LOOKUP_ERROR)
    env.log.info("unread words: %d keys, %d LOOKUP_ERROR, ECC_UNCORRECTABLE +%d, ECC_CORRECTED +%d",
                 len(records), errors, uncorrectable, corrected)
    assert corrected == 0, f"ECC_CORRECTED rose by {corrected} with only double-bit errors planted"
    assert uncorrectable == errors, (
        f"ECC_UNCORRECTABLE rose by {uncorrectable}, but {errors} keys read a broken word"
    )

    # Log entries name only the broken words that keys reach
    reachable = {(MEM_NEXT_HOP, BAD_NEXT_HOP), (MEM_ECMP_GROUP, BAD_GROUP), (MEM_ECMP_MEMBER, BAD_SLOT)}
    logged = set()
    for _ in range(40):
        status, entry = await errlog_head(env)
        if not status & 0xFFFF:
            break
        assert (entry["mem"], entry["addr"]) in reachable and entry["uncorrectable"] and entry["source"] == 0, (
            f"error log entry {entry} names a word that no key reads"
        )
        logged.add((entry["mem"], entry["addr"]))
        assert await env.csr_write(CSR_ERRLOG_POP, 1) == 0
    env.log.info("unread words: error log entries of %s", sorted(logged))
    assert logged, "the error log held no entry after the broken words were read"

    # Each kind of key met the broken words
    def region_of(key):
        return next(name for name, base in REGIONS.items() if (key.dst_addr >> 16) == (base >> 16))

    def count(ingress_class, region, status, source=None):
        return sum(
            1
            for record in records
            if record.key.ingress_class == ingress_class
            and region_of(record.key) == region
            and record.result.status == status
            and (source is None or record.result.source == source)
        )

    reached = {
        "LOOKUP_ERROR from a broken next hop": count(CLASS_ROUTE, "bad next hop", RES_LOOKUP_ERROR),
        "LOOKUP_ERROR from a broken group": count(CLASS_ROUTE, "bad group", RES_LOOKUP_ERROR),
        "LOOKUP_ERROR from a broken member slot": count(CLASS_ROUTE, "bad member", RES_LOOKUP_ERROR),
        "FORWARD beside a broken member slot": count(CLASS_ROUTE, "bad member", RES_FORWARD),
        "NO_ROUTE": count(CLASS_ROUTE, "no route", RES_NO_ROUTE),
        "BYPASS to a broken next hop": count(CLASS_BYPASS, "bad next hop", RES_BYPASS),
        "DENY to a broken next hop": count(CLASS_DENY, "bad next hop", RES_DENY),
        "DENY to a broken group": count(CLASS_DENY, "bad group", RES_DENY),
        "DENY to a broken member slot": count(CLASS_DENY, "bad member", RES_DENY),
        "LOOKUP_ERROR from a redirect": count(CLASS_BAD_REDIRECT, "clean", RES_LOOKUP_ERROR),
        "FORWARD from a redirect": count(CLASS_REDIRECT, "bad next hop", RES_FORWARD, SRC_REDIRECT),
    }
    env.log.info("unread words: %s", reached)
    short = [name for name, number in reached.items() if number < 10]
    assert not short, f"fewer than 10 keys of {short}"
    await check_counters(env)
    env.finish()
