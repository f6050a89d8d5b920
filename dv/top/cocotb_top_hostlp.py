"""Host and long-prefix routes planted with MEM_WRITE, beside routes of the update engine."""

from collections import Counter

import cocotb

from builder import KeyMaker, Route, TableLoader, random_next_hop, random_prefix
from env import UaruEnv, ready_random
from review_support import errlog_head, read_word, write_word
from uaru_model import Key, ecmp_group, ecmp_member, mem_write, secded
from uaru_model.consts import (
    CSR_ECC_UNCORRECTABLE,
    FAMILY_IPV4,
    FAMILY_IPV6,
    KIND_ECMP,
    KIND_NEXT_HOP,
    RES_LOOKUP_ERROR,
    ST_OK,
)
from uaru_model.hostlp import (
    LONG_PREFIX_BITS,
    MEM_LP_ARRAY,
    MEM_LP_GOLDEN,
    SIZES,
    host_buckets,
    host_slot,
    host_slot_mem,
    lp_entry,
)

SRC_LONG_PREFIX = 3
SRC_HOST = 4
SRC_TRIE = 2
NEXT_HOPS = 64
VRFS = (0, 4)


async def setup(dut, seed):
    env = UaruEnv(dut, seed=seed)
    await env.start()
    model = env.model
    loader = TableLoader(env)
    await loader.next_hops({index: random_next_hop(env.rng) for index in range(1, NEXT_HOPS + 1)})
    return env, loader, model


def lp_prefixes(rng, count):
    """Nested IPv6 /65 to /127 prefixes under a few /64s of the test VRFs."""
    bases = [(rng.choice(VRFS), rng.getrandbits(64) << 64) for _ in range(3)]
    out = []
    while len(out) < count:
        vrf, base = rng.choice(bases)
        length = rng.randint(65, 127)
        prefix = base | (rng.getrandbits(64) & ~((1 << (128 - length)) - 1))
        if out and rng.random() < 0.5:
            other = rng.choice(out)
            if other[0] == vrf and other[1] < 127:
                length = rng.randint(other[1] + 1, 127)
                prefix = other[2] | (rng.getrandbits(128 - other[1]) & ~((1 << (128 - length)) - 1))
        prefix &= (1 << 128) - 1
        if (vrf, length, prefix) not in out:
            out.append((vrf, length, prefix))
    return out


async def plant_tables(env, model, loader, hosts, lp_count):
    """Host routes in free slots of their buckets and long-prefix entries in both copies,
    all by MEM_WRITE with encode set. Returns (host routes, long-prefix entries)."""
    rng = env.rng
    taken = set()
    host_routes = []
    commands = []
    while len(host_routes) < hosts:
        family = rng.choice((FAMILY_IPV4, FAMILY_IPV6))
        vrf = rng.choice(VRFS)
        addr = rng.getrandbits(32 if family == FAMILY_IPV4 else 128)
        buckets = host_buckets(family, vrf, addr, SIZES[model.size]["host_buckets"])
        places = [(host_slot_mem(way, slot), buckets[way]) for way in range(2) for slot in range(4)]
        free = [place for place in places if place not in taken]
        if not free:
            continue
        place = rng.choice(free)
        taken.add(place)
        if rng.random() < 0.8:
            route = (KIND_NEXT_HOP << 16) | rng.randint(1, NEXT_HOPS)
        else:
            route = (KIND_ECMP << 16) | rng.choice((2, 3))
        host_routes.append((family, vrf, addr))
        commands.append(_mem_write(place[0], place[1], host_slot(family, vrf, addr, route)))
    entries = []
    for index, (vrf, length, prefix) in enumerate(lp_prefixes(rng, lp_count)):
        word = lp_entry(vrf, length, prefix, rng.randint(1, NEXT_HOPS))
        entries.append((vrf, length, prefix))
        commands.append(_mem_write(MEM_LP_GOLDEN, index, word))
        commands.append(_mem_write(MEM_LP_ARRAY, index, word))
    await loader.run(commands)
    return host_routes, entries


def _mem_write(mem, addr, data):
    return mem_write(mem, addr, data, encode=True)


class HostLpKeys:
    """Keys at host routes, inside and beside long-prefix entries, at trie routes and at
    random addresses."""

    def __init__(self, rng, host_routes, entries, trie_keys):
        self.rng = rng
        self.host_routes = host_routes
        self.entries = entries
        self.trie_keys = trie_keys

    def __call__(self):
        rng = self.rng
        draw = rng.random()
        if draw < 0.35:
            family, vrf, addr = rng.choice(self.host_routes)
        elif draw < 0.7:
            vrf, length, prefix = rng.choice(self.entries)
            family = FAMILY_IPV6
            addr = prefix | rng.getrandbits(128 - length)
            if rng.random() < 0.2:
                addr ^= 1 << rng.randrange(128 - length, 128)
        elif draw < 0.9:
            return self.trie_keys()
        else:
            family = rng.choice((FAMILY_IPV4, FAMILY_IPV6))
            vrf = rng.choice(VRFS)
            addr = rng.getrandbits(32 if family == FAMILY_IPV4 else 128)
        if family == FAMILY_IPV4:
            addr |= rng.getrandbits(96) << 32
        return Key(tag=rng.getrandbits(16), family=family, vrf=vrf, dst_addr=addr, src_addr=rng.getrandbits(128),
                   src_port=rng.getrandbits(16), dst_port=rng.getrandbits(16), pkt_len=rng.randint(64, 1500))


async def trie_table(env, loader):
    rng = env.rng
    routes = []
    for vrf in VRFS:
        routes.append(Route(vrf, FAMILY_IPV4, 0, 0, KIND_NEXT_HOP, 1))
        routes.append(Route(vrf, FAMILY_IPV6, 0, 0, KIND_NEXT_HOP, 2))
        for _ in range(6):
            for family, length in ((FAMILY_IPV4, rng.randint(8, 31)), (FAMILY_IPV6, rng.randint(16, 64))):
                prefix = random_prefix(rng, family, length)
                routes.append(Route(vrf, family, length, prefix, KIND_NEXT_HOP, rng.randint(1, NEXT_HOPS)))
    unique = {}
    for route in routes:
        unique[route.ident()] = route
    routes = list(unique.values())
    await loader.routes(routes)
    return KeyMaker(rng, routes, list(VRFS))


async def hostlp_lookups(dut):
    """Host and long-prefix routes planted by MEM_WRITE beside trie routes and /0 routes,
    then keys under random result backpressure, every result checked by the model."""
    env, loader, model = await setup(dut, seed=4711)
    trie_keys = await trie_table(env, loader)
    await loader.run(_ecmp(0) + _ecmp(1))
    host_routes, entries = await plant_tables(env, model, loader, 120, SIZES[model.size]["long_prefix"])
    make_key = HostLpKeys(env.rng, host_routes, entries, trie_keys)
    env.set_result_backpressure(ready_random(env.rng, 0.8))
    env.send_keys([make_key() for _ in range(3000)])
    await env.drain()
    sources = source_counts(env)
    env.log.info("result counts %s, sources %s", env.sb.result_counts, dict(sources))
    assert sources[SRC_HOST] > 300, "too few host routes decided"
    assert sources[SRC_LONG_PREFIX] > 300, "too few long-prefix routes decided"
    assert sources[SRC_TRIE] > 100, "too few trie routes decided"
    env.finish()


def source_counts(env):
    return Counter(record.result.source for record in env.sb.records if record.checked and record.result)


def _ecmp(index):
    base = 8 * index
    return [ecmp_member(base + slot, 1 + (slot + index) % NEXT_HOPS) for slot in range(4)] + [
        ecmp_group(2 + index, base, 4)
    ]


@cocotb.test()
async def test_hostlp_lookups(dut):
    await hostlp_lookups(dut)


@cocotb.test()
async def test_hostlp_repair(dut):
    """A double-bit error planted in a long-prefix entry under traffic: IPv6 keys without a
    host route get LOOKUP_ERROR until the block reloads the entry from its golden copy, the
    error is counted and logged with the entry, and MEM_READ then finds a clean word."""
    env, loader, model = await setup(dut, seed=1789)
    trie_keys = await trie_table(env, loader)
    host_routes, entries = await plant_tables(env, model, loader, 40, SIZES[model.size]["long_prefix"])
    index = 3
    vrf, length, prefix = entries[index]
    word = (await read_word(env, MEM_LP_ARRAY, index)).data
    assert word == lp_entry(vrf, length, prefix, word >> 128 & 0x3FFFF), "entry reads back changed"
    uncorrectable_before = await env.csr_read(CSR_ECC_UNCORRECTABLE)
    check = secded.encode(word, LONG_PREFIX_BITS)
    planted = await write_word(env, MEM_LP_ARRAY, index, word ^ (1 << 10) ^ (1 << 100), check=check, encode=False)
    assert planted.status == ST_OK
    make_key = HostLpKeys(env.rng, host_routes, [entries[index]], trie_keys)
    env.send_keys([make_key() for _ in range(1500)])
    await env.drain()
    errors = env.sb.result_counts.get(RES_LOOKUP_ERROR, 0)
    uncorrectable = await env.csr_read(CSR_ECC_UNCORRECTABLE) - uncorrectable_before
    after = await read_word(env, MEM_LP_ARRAY, index)
    status, head = await errlog_head(env)
    env.log.info("%d LOOKUP_ERROR results, %d uncorrectable events, log head %s", errors, uncorrectable, head)
    fewest, most = model.long_prefix_event_bounds(planted.commit_point)
    env.log.info("the model allows %d to %d long-prefix events", fewest, most)
    assert after.data == word and after.syndrome == 0, "entry not reloaded from the golden copy"
    assert errors > 0, "no key met the planted entry before its reload"
    assert fewest <= uncorrectable <= most, f"{uncorrectable} uncorrectable events, the model allows {fewest} to {most}"
    assert status & 0xFF == 1, f"ERRLOG_STATUS {status:#x}, expected one uncorrectable entry"
    assert (head["mem"], head["addr"], head["uncorrectable"], head["source"]) == (MEM_LP_ARRAY, index, 1, 0), head
    assert head["repeat"] == uncorrectable, f"repeat count {head['repeat']} for {uncorrectable} events"
    # After the reload every key is served again
    env.sb.result_counts.clear()
    env.send_keys([make_key() for _ in range(500)])
    await env.drain()
    assert env.sb.result_counts.get(RES_LOOKUP_ERROR, 0) == 0, "LOOKUP_ERROR after the reload"
    env.finish()
