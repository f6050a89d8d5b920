"""Long-prefix repair against route commands, and the long-prefix error counts, at the top level."""

from collections import Counter

import cocotb

from builder import Route, TableLoader, random_next_hop
from env import UaruEnv
from review_support import errlog_entry, read_word, write_word
from uaru_model import Key, mem_write, route_mod, secded
from uaru_model.consts import (
    CSR_CONTROL,
    CSR_ECC_CORRECTED,
    CSR_ECC_UNCORRECTABLE,
    CSR_ERRLOG_ENTRY0,
    CSR_ERRLOG_ENTRY1,
    CSR_ERRLOG_POP,
    CSR_ERRLOG_STATUS,
    CSR_IRQ_STATUS,
    FAMILY_IPV4,
    FAMILY_IPV6,
    KIND_NEXT_HOP,
    RES_LOOKUP_ERROR,
    SRC_LONG_PREFIX,
    ST_OK,
)
from uaru_model.hostlp import LONG_PREFIX_BITS, MEM_LP_ARRAY, MEM_LP_GOLDEN, lp_entry
from uaru_model.model import prefix_top

NEXT_HOPS = 32
LONG_ROUTES = 8
BASE = 0x2001_0DB8_00AA << 80
SOURCE_KEY_LOOKUP = 0
KEY_LEAD = 48  # clocks by which the earliest keys lead the command
BURST_KEYS = 200
REWRITE_OFFSETS = 48
REWRITE_KEYS = 120
IRQ_UNCORRECTABLE = 1 << 1


# TABLE
class LongPrefixTable:
    """Long-prefix routes under one /48, a host route inside some of them, and /0 routes."""

    def __init__(self, rng):
        self.rng = rng
        self.long_routes = []
        tops = rng.sample(range(1 << 16), LONG_ROUTES)
        for number, top in enumerate(tops):
            length = rng.randint(65, 127)
            prefix = (BASE | (top << 64) | rng.getrandbits(64)) >> (128 - length) << (128 - length)
            self.long_routes.append(Route(0, FAMILY_IPV6, length, prefix, KIND_NEXT_HOP, 3 + number))
        self.hosts = []
        for route in self.long_routes[::2]:
            address = route.prefix | rng.getrandbits(128 - route.length)
            self.hosts.append(Route(0, FAMILY_IPV6, 128, address, KIND_NEXT_HOP, 20 + len(self.hosts)))
        self.defaults = [Route(0, FAMILY_IPV6, 0, 0, KIND_NEXT_HOP, 1), Route(0, FAMILY_IPV4, 0, 0, KIND_NEXT_HOP, 2)]

    def routes(self):
        return self.defaults + self.long_routes + self.hosts

    def inside(self, route):
        """An address of the long-prefix route that no host route holds."""
        host_addresses = {host.prefix for host in self.hosts}
        while True:
            address = route.prefix | self.rng.getrandbits(128 - route.length)
            if address not in host_addresses:
                return address

    def key(self, family, address):
        rng = self.rng
        return Key(tag=rng.getrandbits(16), family=family, vrf=0, dst_addr=address, src_addr=rng.getrandbits(128),
                   src_port=rng.getrandbits(16), dst_port=rng.getrandbits(16), pkt_len=rng.randint(64, 1500))

    def exposed_key(self, route=None):
        """An IPv6 key without a host route, inside a long prefix or beside them."""
        if route is None and self.rng.random() < 0.2:
            return self.key(FAMILY_IPV6, BASE | (self.rng.getrandbits(16) << 64) | self.rng.getrandbits(64))
        return self.key(FAMILY_IPV6, self.inside(route or self.rng.choice(self.long_routes)))

    def host_key(self):
        return self.key(FAMILY_IPV6, self.rng.choice(self.hosts).prefix)

    def ipv4_key(self):
        return self.key(FAMILY_IPV4, self.rng.getrandbits(32))


async def setup(dut, seed):
    env = UaruEnv(dut, seed=seed)
    await env.start()
    loader = TableLoader(env)
    await loader.next_hops({index: random_next_hop(env.rng) for index in range(1, NEXT_HOPS + 1)})
    table = LongPrefixTable(env.rng)
    await loader.routes(table.routes())
    return env, table


def entry_of(env, route):
    return env.model.head.lp_index[(route.vrf, route.length, prefix_top(FAMILY_IPV6, route.length, route.prefix))]


async def plant(env, route, positions):
    """MEM_WRITE the route's compare entry with the given data bits flipped and the old
    check bits. Returns (entry, completion, syndrome)."""
    entry = entry_of(env, route)
    stored = await read_word(env, MEM_LP_ARRAY, entry)
    word = lp_entry(route.vrf, route.length, route.prefix, env.model.head.route_get(0, FAMILY_IPV6, route.length, route.prefix))
    assert (stored.data, stored.syndrome) == (word, 0), f"entry {entry} reads {stored.data:#x}, expected {word:#x}"
    data = stored.data
    for position in positions:
        data ^= 1 << position
    completion = await write_word(env, MEM_LP_ARRAY, entry, data, check=stored.check, encode=False)
    assert completion.status == ST_OK, completion
    syndrome = secded.decode(data, stored.check, LONG_PREFIX_BITS)[1]
    return entry, completion, syndrome


async def clear_logs(env):
    assert await env.csr_write(CSR_CONTROL, 1) == 0
    assert await env.csr_read(CSR_ERRLOG_STATUS) == 0


async def pop_logs(env):
    """Every log entry, uncorrectable ones first, and ERRLOG_STATUS before the pops."""
    status = await env.csr_read(CSR_ERRLOG_STATUS)
    entries = []
    for _ in range((status & 0xFF) + ((status >> 8) & 0xFF)):
        low = await env.csr_read(CSR_ERRLOG_ENTRY0)
        high = await env.csr_read(CSR_ERRLOG_ENTRY1)
        entries.append(errlog_entry(low, high))
        assert await env.csr_write(CSR_ERRLOG_POP, 1) == 0
    return entries, status


# COMMIT POINT OF A REPAIRED ENTRY
def outcome(record, old_hop, new_hop):
    """What a key inside the target route saw: the broken entry, its old or its new route."""
    result = record.result
    if result.status == RES_LOOKUP_ERROR:
        return "error"
    if result.source != SRC_LONG_PREFIX:
        return "other"
    return {old_hop: "old", new_hop: "new"}.get(result.next_hop, "other")


@cocotb.test()
async def test_lp_repair_commit_point(dut):
    """An uncorrectable compare entry meets a ROUTE_MOD of its route. IPv6 keys start at a
    sweep of offsets from before the command to after its completion, so that the first key
    that meets the error, which starts the repair, falls before, inside and after the window
    between the command's golden write and its array write. Keys below the commit point must
    see the broken entry or its old data, and keys at or above it the new route."""
    env, table = await setup(dut, seed=2718)
    target = table.long_routes[5]
    hops = [target.index]

    # Service time of an undisturbed ROUTE_MOD
    hops.append(hops[-1] % NEXT_HOPS + 1)
    record = env.send_command(route_mod(0, FAMILY_IPV6, target.length, target.prefix, index=hops[-1]))
    await env.wait_event(record.done, 20_000, "ROUTE_MOD completion")
    service = record.presented_cycle - record.last_beat_cycle
    step = max(1, service // 48)
    offsets = list(range(-KEY_LEAD, service + 24, step))
    env.log.info("ROUTE_MOD takes %d clocks, offsets %d to %d by %d", service, offsets[0], offsets[-1], step)

    def burst():
        keys = []
        for _ in range(BURST_KEYS):
            draw = env.rng.random()
            if draw < 0.7:
                keys.append(table.exposed_key(target))
            elif draw < 0.85:
                keys.append(table.host_key())
            else:
                keys.append(table.ipv4_key())
        return keys

    totals = Counter()
    for offset in offsets:
        await plant(env, target, (17, 133))
        hops.append(hops[-1] % NEXT_HOPS + 1)
        command = route_mod(0, FAMILY_IPV6, target.length, target.prefix, index=hops[-1])
        first_key = env.sb.keys_accepted
        if offset < 0:
            env.send_keys(burst())
            await env.clocks(-offset)
            record = env.send_command(command)
        else:
            record = env.send_command(command)
            await env.clocks(offset)
            env.send_keys(burst())
        await env.drain()
        assert record.completion.status == ST_OK, record.completion
        commit = record.completion.commit_point
        seen = Counter(outcome(item, hops[-2], hops[-1]) for item in env.sb.records[first_key:commit])
        totals.update(seen)
        totals["offsets below"] += commit > first_key
        totals["offsets above"] += commit <= first_key
        env.log.info("offset %d: keys %d to %d below the commit point saw %s", offset, first_key, commit - 1, dict(seen))
    env.log.info("over the sweep: %s", dict(totals))
    assert totals["offsets below"] and totals["offsets above"], "the offsets do not reach across the commit point"
    assert totals["error"], "no key below a commit point met the broken entry"
    assert totals["old"], "no repair landed ahead of a commit point, so no offset raced the command"
    env.finish()


@cocotb.test()
async def test_lp_repair_golden_rewrite(dut):
    """A MEM_WRITE of the golden word of a broken entry while keys that meet the entry flow,
    at a sweep of offsets, so that it falls before, between and after the repair's golden
    read and its array write. A repair that read the old golden word must not write it after
    the golden word changed, so keys at or above the MEM_WRITE's commit point see the broken
    entry or the new golden data, unless the old data was written back before it."""
    env, table = await setup(dut, seed=1618)
    target = table.long_routes[3]
    entry = entry_of(env, target)
    hops = [target.index]
    totals = Counter()
    for offset in range(REWRITE_OFFSETS):
        await plant(env, target, (29, 120))
        hops.append(hops[-1] % NEXT_HOPS + 1)
        golden = lp_entry(target.vrf, target.length, target.prefix, hops[-1])
        first_key = env.sb.keys_accepted
        env.send_keys([table.exposed_key(target) for _ in range(REWRITE_KEYS)])
        await env.clocks(offset)
        record = env.send_command(mem_write(MEM_LP_GOLDEN, entry, golden))
        await env.drain()
        assert record.completion.status == ST_OK, record.completion
        commit = record.completion.commit_point
        before = Counter(outcome(item, hops[-2], hops[-1]) for item in env.sb.records[first_key:commit])
        after = Counter(outcome(item, hops[-2], hops[-1]) for item in env.sb.records[max(first_key, commit) : env.sb.keys_accepted])
        totals.update({f"{name} below": count for name, count in before.items()})
        totals.update({f"{name} at or above": count for name, count in after.items()})
        env.log.info("offset %d: commit point %d, keys from %d saw %s below and %s at or above", offset, commit, first_key, dict(before), dict(after))

        # Both copies back in step with the route
        restore = await env.command(route_mod(0, FAMILY_IPV6, target.length, target.prefix, index=hops[-1]))
        assert restore.status == ST_OK, restore
    env.log.info("over the sweep: %s", dict(totals))
    assert totals["old below"], "no repair landed ahead of the golden write"
    assert totals["new at or above"], "no repair took the rewritten golden word"
    env.finish()


# ERROR COUNTS
async def count_events(env, planted, make_key, count):
    """Send count keys at full rate against the planted entries, given as {entry: (syndrome,
    uncorrectable)}, and check the error counters and both logs against the model's
    long-prefix events. Returns (fewest events, LOOKUP_ERROR results)."""
    await clear_logs(env)
    before = [await env.csr_read(CSR_ECC_CORRECTED), await env.csr_read(CSR_ECC_UNCORRECTABLE)]
    first_key = env.sb.keys_accepted
    env.send_keys([make_key() for _ in range(count)])
    await env.drain()
    fewest, most = env.model.long_prefix_event_bounds(first_key)
    corrected = await env.csr_read(CSR_ECC_CORRECTED) - before[0]
    uncorrectable = await env.csr_read(CSR_ECC_UNCORRECTABLE) - before[1]
    entries, status = await pop_logs(env)
    errors = sum(1 for record in env.sb.records[first_key:] if record.result.status == RES_LOOKUP_ERROR)
    env.log.info(
        "%d keys: %d LOOKUP_ERROR, ECC_CORRECTED +%d, ECC_UNCORRECTABLE +%d, model %d to %d events, log %s",
        count,
        errors,
        corrected,
        uncorrectable,
        fewest,
        most,
        [(entry["mem"], entry["addr"], entry["uncorrectable"], entry["repeat"]) for entry in entries],
    )
    assert errors, "no key met a planted entry"
    total = corrected + uncorrectable
    assert fewest <= total <= most, f"{total} error events counted, the model allows {fewest} to {most}"
    assert not status & (3 << 16), f"ERRLOG_STATUS {status:#x}: a log overflowed"

    # One log entry per planted entry, lowest first in each log
    for kind, counted in ((1, uncorrectable), (0, corrected)):
        want = [
            (MEM_LP_ARRAY, entry, kind, SOURCE_KEY_LOOKUP, syndrome)
            for entry, (syndrome, bad) in sorted(planted.items())
            if bad == kind
        ]
        logged = [entry for entry in entries if entry["uncorrectable"] == kind]
        got = [(entry["mem"], entry["addr"], entry["uncorrectable"], entry["source"], entry["syndrome"]) for entry in logged]
        assert got == want, f"log of kind {kind} holds {got}, expected {want}"
        repeats = sum(entry["repeat"] for entry in logged)
        assert repeats == counted, f"repeat counts of kind {kind} add up to {repeats} for {counted} events"
    if uncorrectable:
        assert await env.csr_read(CSR_IRQ_STATUS) & IRQ_UNCORRECTABLE
    for entry in planted:
        word = await read_word(env, MEM_LP_ARRAY, entry)
        assert word.syndrome == 0, f"entry {entry} not repaired"
    return fewest, errors


async def plant_all(env, plan):
    planted = {}
    for route, positions in plan:
        entry, _, syndrome = await plant(env, route, positions)
        planted[entry] = (syndrome, int(len(positions) == 2))
    return planted


@cocotb.test()
async def test_lp_error_counts(dut):
    """Broken compare entries, then IPv6 keys at full rate: every key compared while an entry
    holds an error is one event for the lowest such entry, of that entry's kind, so the error
    counts follow the keys and each log holds its entries lowest first. Host-route keys are
    compared too and count, and IPv4 keys do not."""
    env, table = await setup(dut, seed=3141)
    routes = table.long_routes

    # Three uncorrectable entries, keys without a host route only: every event shows as LOOKUP_ERROR
    planted = await plant_all(env, ((routes[6], (3, 90)), (routes[1], (0, 150)), (routes[4], (40, 41))))
    fewest, errors = await count_events(env, planted, table.exposed_key, 400)
    assert fewest == errors, f"the model counts {fewest} events for {errors} LOOKUP_ERROR results"

    # Host-route keys and IPv4 keys between them
    planted = await plant_all(env, ((routes[2], (5, 6)), (routes[7], (100, 161))))

    def mixed_key():
        draw = env.rng.random()
        if draw < 0.4:
            return table.host_key()
        if draw < 0.6:
            return table.ipv4_key()
        return table.exposed_key()

    fewest, errors = await count_events(env, planted, mixed_key, 400)
    assert fewest > errors, "no host-route key fell among the keys that surely met the error"

    # A corrected lowest entry below an uncorrectable one: the kind follows the lowest entry
    planted = await plant_all(env, ((routes[0], (77,)), (routes[3], (12, 140))))
    fewest, errors = await count_events(env, planted, table.exposed_key, 400)
    assert fewest == errors, f"the model counts {fewest} events for {errors} LOOKUP_ERROR results"
    env.finish()
