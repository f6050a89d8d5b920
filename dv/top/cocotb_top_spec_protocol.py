import cocotb

from builder import Route, TableLoader, random_next_hop
from env import UaruEnv
from pin_access import EdgeLog, PinCsr
from review_support import (
    ALLOCATORS,
    AimedKeys,
    Traffic,
    alloc_free,
    check_counters,
    find_trie_node,
    flip_bits,
    ipv4,
    use_planted_model,
    write_word,
)
from uaru_model import nh_write, route_add, route_del, sync
from uaru_model.consts import (
    CSR_ALLOC_FREE_BASE,
    CSR_BUBBLES,
    CSR_SCRUB_CONTROL,
    CSR_SCRUB_INTERVAL,
    CSR_SCRUB_POSITION,
    FAMILY_IPV4,
    FAMILY_IPV6,
    KIND_NEXT_HOP,
    ST_ECC_ERROR,
    ST_OK,
    ST_OUT_OF_MEMORY,
)

NEXT_HOPS = 64
SEQUENCE_RANGE = 1 << 16
RECLAIM_LIMIT = 128  # clocks from the completion's tvalid to the last ALLOC_FREE change
SETTLE = 400


async def setup(dut, seed, **model_options):
    env = UaruEnv(dut, size="small", seed=seed, **model_options)
    log = EdgeLog(dut, env)
    await env.start()
    loader = TableLoader(env)
    await loader.next_hops({index: random_next_hop(env.rng) for index in range(1, NEXT_HOPS + 1)})
    return env, log, PinCsr(dut, env, log), loader


async def finish(env):
    await check_counters(env)
    env.finish()


def region(route):
    return (route.vrf, route.family, route.prefix, route.length)


def keys_between(env, low, high):
    """Checked keys numbered from low up to high (exclusive)."""
    return sum(1 for record in env.sb.records if low <= record.number < high and record.checked)


async def settled_alloc_free(env):
    await env.run_commands([sync(tag=0x7E0)])
    await env.clocks(SETTLE)
    return await alloc_free(env)


# DELETE THEN NEXT-HOP WRITE
# Each shape is a route whose delete commits at a different level, with the route that keys
# fall back to. The deleted route has a next hop of its own, which the write then changes.
def delete_shapes(vrf):
    return [
        ("root prefix", Route(vrf, FAMILY_IPV4, 4, ipv4(16, 0, 0, 0), KIND_NEXT_HOP, 40)),
        ("cascade to the root", Route(vrf, FAMILY_IPV4, 20, ipv4(96, 33, 16, 0), KIND_NEXT_HOP, 41)),
        ("level 4 sibling", Route(vrf, FAMILY_IPV4, 24, ipv4(10, 1, 7, 0), KIND_NEXT_HOP, 42)),
        ("level 2 prefix", Route(vrf, FAMILY_IPV4, 9, ipv4(172, 0, 0, 0), KIND_NEXT_HOP, 43)),
        ("IPv6 cascade", Route(vrf, FAMILY_IPV6, 40, 0x2001_0DB8_77 << 88, KIND_NEXT_HOP, 44)),
    ]


def cover_routes(vrf):
    return [
        Route(vrf, FAMILY_IPV4, 0, 0, KIND_NEXT_HOP, 1),
        Route(vrf, FAMILY_IPV4, 16, ipv4(10, 1, 0, 0), KIND_NEXT_HOP, 2),
        Route(vrf, FAMILY_IPV4, 24, ipv4(10, 1, 6, 0), KIND_NEXT_HOP, 3),
        Route(vrf, FAMILY_IPV4, 8, ipv4(172, 0, 0, 0), KIND_NEXT_HOP, 4),
        Route(vrf, FAMILY_IPV6, 0, 0, KIND_NEXT_HOP, 5),
    ]


class Bursts:
    """Keys in bursts of burst_min to burst_max with idle gaps of gap_min to gap_max cycles,
    so that bubbles fall between keys, until stop() is called."""

    def __init__(self, env, make_key, burst_min, burst_max, gap_min, gap_max):
        self.env = env
        self.make_key = make_key
        self.limits = (burst_min, burst_max, gap_min, gap_max)
        self.running = False

    def start(self):
        self.running = True
        cocotb.start_soon(self._run())
        return self

    async def _run(self):
        env = self.env
        burst_min, burst_max, gap_min, gap_max = self.limits
        while self.running:
            if env.keys_queued() < 8:
                env.send_keys([self.make_key() for _ in range(env.rng.randint(burst_min, burst_max))])
            await env.clocks(env.rng.randint(gap_min, gap_max))

    async def stop(self):
        self.running = False
        await self.env.clocks(1)
        await self.env.drain()


async def delete_then_write(env, route, gap, tag):
    """ROUTE_DEL of route and, gap cycles after its last beat (None: queued behind it at
    once), NH_WRITE of its next hop. Returns both records."""
    delete = env.send_command(route_del(route.vrf, route.family, route.length, route.prefix, tag=tag))
    if gap is not None:
        await env.wait_until(lambda: delete.last_beat_cycle is not None, 5_000, "last beat of the delete")
        await env.clocks(gap - (env.cycle - delete.last_beat_cycle))
    write = env.send_command(nh_write(route.index, random_next_hop(env.rng), tag=tag + 1))
    await env.wait_event(write.done, 20_000, "completion of the next-hop write")
    for record in (delete, write):
        assert record.completion.status == ST_OK, f"{record.command} completed {record.completion.status_name}"
    return delete, write


@cocotb.test()
async def delete_then_nh_write(dut):
    """Rule 3 of the update protocol. A route delete is followed at once by NH_WRITE of the
    deleted route's next hop, with no other command queued, and every key is checked against
    the commit points of both. The shapes commit at the root, at level 2 and at level 4, and
    the write follows the delete at gaps from 0 to past the delete's completion, under keys in
    every clock and under bursts with idle gaps."""
    env, _, _, loader = await setup(dut, seed=3101)
    vrf = 3
    rng = env.rng
    shapes = delete_shapes(vrf)
    await loader.routes(cover_routes(vrf) + [route for _, route in shapes])
    regions = [region(route) for _, route in shapes]
    regions += [(vrf, FAMILY_IPV4, ipv4(16, 0, 0, 0), 4), (vrf, FAMILY_IPV4, ipv4(10, 1, 6, 0), 23)]
    maker = AimedKeys(rng, regions, vrfs=[vrf])

    # service time of each delete, to aim the gaps at its commit
    traffic = Traffic(env, maker, depth=64).start()
    await env.clocks(200)
    service = {}
    for number, (name, route) in enumerate(shapes):
        delete, _ = await delete_then_write(env, route, None, 0x100 + 2 * number)
        service[name] = delete.presented_cycle - delete.last_beat_cycle
        (record,) = await env.run_commands([route.add(tag=0x180 + number)])
        assert record.completion.status == ST_OK
    env.log.info("delete service clocks under full traffic %s", service)

    rounds = []
    for phase in ("full", "bursts"):
        if phase == "bursts":
            await traffic.stop()
            traffic = Bursts(env, maker, 4, 40, 1, 24).start()
        for number in range(24):
            name, route = shapes[number % len(shapes)]
            choice = number % 4
            if choice == 0:
                gap = None
            elif choice == 1:
                gap = rng.randint(0, 8)
            else:
                gap = max(0, service[name] - rng.randint(-8, 72))
            tag = 0x200 + 4 * number + (0x100 if phase == "bursts" else 0)
            delete, write = await delete_then_write(env, route, gap, tag)
            rounds.append((phase, name, gap, delete, write))
            await env.clocks(rng.randint(0, 24))
            (record,) = await env.run_commands([route.add(tag=tag + 2)])
            assert record.completion.status == ST_OK, f"{record.command} completed {record.completion.status_name}"
            await env.clocks(rng.randint(0, 40))
    await traffic.stop()
    await finish(env)

    # Commit points in order, and the write in the delete's own bubble in some rounds
    same = 0
    for phase, name, gap, delete, write in rounds:
        low = env.model.key_index(delete.completion.commit_point)
        high = env.model.key_index(write.completion.commit_point)
        env.log.info("%s, %s, gap %s: delete at %d, write at %d", phase, name, gap, low, high)
        assert low <= high, f"{phase} {name} gap {gap}: write commit point {high} below the delete's {low}"
        same += low == high
    ahead = 0
    for _, _, _, delete, _ in rounds:
        point = env.model.key_index(delete.completion.commit_point)
        ahead += keys_between(env, point - env.latency, point)
    env.log.info("%d of %d writes at the delete's commit point, %d checked keys within L below a delete", same, len(rounds), ahead)
    assert same >= len(rounds) // 4, f"only {same} of {len(rounds)} writes committed at their delete's commit point"
    assert ahead > 200, f"only {ahead} keys within L below the delete commit points"


# BUBBLE SEQUENCE WRAP
def wrap_routes(vrf):
    return [
        Route(vrf, FAMILY_IPV4, 20, ipv4(44, 16, 32, 0), KIND_NEXT_HOP, 20),
        Route(vrf, FAMILY_IPV4, 26, ipv4(44, 16, 32, 64), KIND_NEXT_HOP, 21),
        Route(vrf, FAMILY_IPV6, 60, 0x2001_0DB8_1234_5670 << 64, KIND_NEXT_HOP, 22),
    ]


async def idle_bubbles(env, bubbles, keys=None):
    """Let at least bubbles bubbles pass with no command, either with no key at all or with
    sparse key bursts from keys. Returns the bubbles counted (cycles without a key)."""
    start_cycle = env.cycle
    start_keys = env.sb.keys_accepted
    if keys is None:
        await env.clocks(bubbles)
    else:
        traffic = Bursts(env, keys, 8, 48, 200, 900).start()
        await env.wait_until(
            lambda: (env.cycle - start_cycle) - (env.sb.keys_accepted - start_keys) >= bubbles, bubbles * 2, "bubbles", step=64
        )
        await traffic.stop()
    return (env.cycle - start_cycle) - (env.sb.keys_accepted - start_keys)


async def delete_and_reclaim(env, pins, route, expected, tag, settle=600):
    """ROUTE_DEL of route under keys in every clock. Every ALLOC_FREE read after the 128 clocks
    from its completion's tvalid must equal expected, and BUBBLES must have stopped."""
    record = env.send_command(route_del(route.vrf, route.family, route.length, route.prefix, tag=tag))
    await env.wait_event(record.done, 20_000, "completion of the delete")
    assert record.completion.status == ST_OK, f"delete of {route} completed {record.completion.status_name}"
    rise = record.presented_cycle
    if env.cycle < rise + RECLAIM_LIMIT + 1:
        bubbles_early, _, _ = await pins.read(CSR_BUBBLES, at=rise + RECLAIM_LIMIT + 1)
    else:
        bubbles_early, _, _ = await pins.read(CSR_BUBBLES)
    free = [(await pins.read(CSR_ALLOC_FREE_BASE + 4 * index))[0] for index in range(ALLOCATORS)]
    await env.clocks(settle)
    bubbles_late, _, _ = await pins.read(CSR_BUBBLES)
    assert free == expected, f"ALLOC_FREE {free} after the delete of {route}, {expected} before its add"
    assert bubbles_early == bubbles_late, f"BUBBLES rose from {bubbles_early} to {bubbles_late} after {RECLAIM_LIMIT} clocks"
    return record


@cocotb.test()
async def bubble_wrap_delete(dut):
    """Rule 6 of the update protocol. Routes are added, then more than 2^16 bubbles pass with no
    command (idle cycles with no key, sparse key bursts, and the scrubber at SCRUB_INTERVAL 0),
    and a delete follows. Its blocks must be back in their allocators within 128 clocks of its
    completion, keys must match the model throughout, and the add that follows must take the
    same words again. The idle spans are offset so that the deletes fall at different points
    of the 16-bit sequence."""
    env, _, pins, loader = await setup(dut, seed=3102)
    vrf = 6
    rng = env.rng
    routes = wrap_routes(vrf)
    await loader.routes([Route(vrf, FAMILY_IPV4, 0, 0, KIND_NEXT_HOP, 1), Route(vrf, FAMILY_IPV6, 0, 0, KIND_NEXT_HOP, 2)])
    maker = AimedKeys(rng, [region(route) for route in routes], vrfs=[vrf])

    # ALLOC_FREE before each add, in the order the deletes will restore it
    levels = [await settled_alloc_free(env)]
    for route in routes:
        await loader.routes([route])
        levels.append(await settled_alloc_free(env))
    assert levels[-1] != levels[0], f"ALLOC_FREE {levels[0]} did not move with the routes added"

    spans = [
        ("no keys", SEQUENCE_RANGE + 1, False, False),
        ("key bursts", SEQUENCE_RANGE + (SEQUENCE_RANGE >> 1) + rng.randint(0, 64), True, False),
        ("scrubber", SEQUENCE_RANGE + rng.randint(1, 4_000), False, True),
        ("no keys", 2 * SEQUENCE_RANGE + rng.randint(0, 64), False, False),
    ]
    for number, (name, bubbles, with_keys, scrub) in enumerate(spans):
        if scrub:
            assert await env.csr_write(CSR_SCRUB_INTERVAL, 0) == 0
            assert await env.csr_write(CSR_SCRUB_CONTROL, 1) == 0
            position = await env.csr_read(CSR_SCRUB_POSITION)
        bubbles_before = await env.csr_read(CSR_BUBBLES)
        counted = await idle_bubbles(env, bubbles, maker if with_keys else None)
        bubbles_after = await env.csr_read(CSR_BUBBLES)
        if scrub:
            moved = await env.csr_read(CSR_SCRUB_POSITION)
            assert moved != position, "the scrubber did not move in the idle span"
        env.log.info("span %d (%s): %d bubbles counted, BUBBLES %d then %d", number, name, counted, bubbles_before, bubbles_after)
        assert counted > SEQUENCE_RANGE, f"only {counted} bubbles in span {number}"
        assert bubbles_after == bubbles_before, f"BUBBLES rose from {bubbles_before} to {bubbles_after} with no command"

        # delete under keys, then the add takes the space again
        traffic = Traffic(env, maker, depth=64).start()
        await env.clocks(rng.randint(40, 120))
        for index in reversed(range(len(routes))):
            await delete_and_reclaim(env, pins, routes[index], levels[index], 0x400 + 16 * number + index)
        for index, route in enumerate(routes):
            (record,) = await env.run_commands([route.add(tag=0x500 + 16 * number + index)])
            assert record.completion.status == ST_OK, f"{record.command} completed {record.completion.status_name}"
        await traffic.stop()
        if scrub:
            assert await env.csr_write(CSR_SCRUB_CONTROL, 0) == 0
        again = await settled_alloc_free(env)
        assert again == levels[-1], f"ALLOC_FREE {again} after the routes were added again, {levels[-1]} after the first adds"

    # The start of the sequence is not visible at the ports. Counting every slot without a key
    # since the release of reset, or also the slots of init, puts the wrap at most 2,112
    # bubbles apart, so the deletes below cover both, about one per 50 bubbles.
    last = len(routes) - 1
    counted = bubbles_since_reset(env)
    start = (-counted - 2_600) % SEQUENCE_RANGE
    await idle_bubbles(env, start)
    first = bubbles_since_reset(env)
    traffic = Traffic(env, maker, depth=64).start()
    await env.clocks(64)
    deletes = 0
    while bubbles_since_reset(env) < first + 3_200:
        record = await delete_and_reclaim(env, pins, routes[last], levels[last], 0x600 + deletes, settle=0)
        env.log.info("delete %d across the wrap: %d bubbles from reset at its completion", deletes, bubbles_since_reset(env, record.presented_cycle))
        (added,) = await env.run_commands([routes[last].add(tag=0x680 + deletes)])
        assert added.completion.status == ST_OK, f"{added.command} completed {added.completion.status_name}"
        deletes += 1
    await traffic.stop()
    env.log.info("%d deletes from %d to %d bubbles after reset", deletes, first, bubbles_since_reset(env))
    assert deletes >= 24, f"only {deletes} deletes across the wrap"
    again = await settled_alloc_free(env)
    assert again == levels[-1], f"ALLOC_FREE {again} after the deletes across the wrap, {levels[-1]} expected"
    await finish(env)


def bubbles_since_reset(env, cycle=None):
    """Slots without a key from the release of reset up to cycle (now if None)."""
    cycle = env.cycle if cycle is None else cycle
    return (cycle - env.release_cycle) - env.sb.keys_before_cycle(cycle)


# ABORTED INSERT AND THE RECLAIM QUEUE
LEVEL_TWO, RESULTS = 0, ALLOCATORS - 1
DONOR_VRFS = range(200, 208)


class AllocatorWatch:
    """ALLOC_FREE[number] read on the pins back to back, as (AR edge, value) pairs."""

    def __init__(self, env, pins, number):
        self.env = env
        self.pins = pins
        self.address = CSR_ALLOC_FREE_BASE + 4 * number
        self.samples = []
        self.running = False

    def start(self):
        self.running = True
        self.samples = []
        self.task = cocotb.start_soon(self._run())
        return self

    async def _run(self):
        while self.running:
            value, _, edge = await self.pins.read(self.address)
            self.samples.append((edge, value))

    async def stop(self):
        self.running = False
        await self.task

    def values_between(self, first, last):
        return [value for edge, value in self.samples if first <= edge <= last]


async def add_until_full(env, routes, batch=16):
    """ROUTE_ADD of routes in batches until one completes OUT_OF_MEMORY. Returns the routes
    added."""
    added = []
    for start in range(0, len(routes), batch):
        chunk = routes[start : start + batch]
        records = await env.run_commands([route.add(tag=0x800 + (start + n) % 0x400) for n, route in enumerate(chunk)])
        full = False
        for record, route in zip(records, chunk):
            if record.completion.status == ST_OK:
                added.append(route)
            elif record.completion.status == ST_OUT_OF_MEMORY:
                full = True
            else:
                raise AssertionError(f"{record.command} completed {record.completion.status_name}")
        if full:
            return added
    raise AssertionError(f"{len(added)} routes added with no OUT_OF_MEMORY")


@cocotb.test()
async def aborted_insert_reclaim(dut):
    """Rule 8 of the update protocol. Level 2 and the route results are exhausted. A delete
    copies a two-word result block into the delete reserve, so its old block comes back
    through the reclaim queue and leaves one free result word. An insert that needs a result
    word and a level 2 word is queued right behind it and must complete OUT_OF_MEMORY, taking
    and returning that word if it allocates the result block first. An insert that needs only
    that word must then complete OK. ALLOC_FREE of the result memory is read on the pins
    throughout, so a word taken and given back by the aborted insert is seen."""
    env, _, pins, loader = await setup(dut, seed=3103, allow_out_of_memory=True)
    rng = env.rng
    traffic = None

    # Level 2 full: a root child block of 64 nodes, then single IPv6 nodes
    wide = [Route(0, FAMILY_IPV4, 12, ipv4(chunk << 2, 0, 0, 0), KIND_NEXT_HOP, 1 + chunk % NEXT_HOPS) for chunk in range(64)]
    await loader.routes(wide)
    single = [Route(vrf, FAMILY_IPV6, 12, 0x2A0 << 116, KIND_NEXT_HOP, 1 + vrf % NEXT_HOPS) for vrf in range(1, 160)]
    nodes = wide + await add_until_full(env, single, batch=4)

    # Donors of five root prefixes, a two-word result block each
    donors = []
    for vrf in DONOR_VRFS:
        own = [Route(vrf, FAMILY_IPV4, 6, value << 26, KIND_NEXT_HOP, 1 + (vrf + value) % NEXT_HOPS) for value in range(5)]
        await loader.routes(own)
        donors.append(own)

    # Route results full: one root prefix per VRF and family
    taken = {(route.vrf, route.family) for route in nodes} | {(vrf, FAMILY_IPV4) for vrf in DONOR_VRFS}
    spare = [(vrf, family) for family in (FAMILY_IPV4, FAMILY_IPV6) for vrf in range(1, 256) if (vrf, family) not in taken]
    fillers = [Route(vrf, family, 1, 0, KIND_NEXT_HOP, 1 + vrf % NEXT_HOPS) for vrf, family in spare]
    filled = await add_until_full(env, fillers)
    free = await settled_alloc_free(env)
    env.log.info("%d level 2 routes, %d result fillers, ALLOC_FREE %s", len(nodes), len(filled), free)
    assert free[LEVEL_TWO] == 0 and free[RESULTS] == 0, f"ALLOC_FREE {free} with level 2 and the route results full"
    unused = [(route.vrf, route.family) for route in fillers[len(filled) + 1 :]]
    assert len(unused) >= len(donors), f"only {len(unused)} unused roots left"
    regions = [region(route) for route in nodes[:8] + filled[:8] + [route for own in donors for route in own]]
    maker = AimedKeys(rng, regions, vrfs=[0, 1, 40])

    seen_dip = 0
    for number, own in enumerate(donors):
        if number % 3 == 1:
            traffic = Traffic(env, maker, depth=64).start()
        elif number % 3 == 2:
            traffic = Bursts(env, maker, 4, 40, 1, 24).start()
        victim = own[rng.randrange(len(own))]
        own.remove(victim)
        insert = Route(filled[number].vrf, filled[number].family, 12, 0x5 << (20 if filled[number].family == FAMILY_IPV4 else 116), KIND_NEXT_HOP, 7)
        vrf, family = unused[number]
        needs_word = Route(vrf, family, 2, 0, KIND_NEXT_HOP, 9)
        gap = None if number % 2 == 0 else rng.randint(0, 120)

        watch = AllocatorWatch(env, pins, RESULTS).start()
        delete = env.send_command(route_del(victim.vrf, victim.family, victim.length, victim.prefix, tag=0x900 + 4 * number))
        if gap is not None:
            await env.wait_until(lambda: delete.last_beat_cycle is not None, 5_000, "last beat of the delete")
            await env.clocks(gap)
        aborted = env.send_command(insert.add(tag=0x901 + 4 * number))
        await env.wait_event(aborted.done, 20_000, "completion of the insert")
        await env.clocks(RECLAIM_LIMIT + 8)
        after_abort = watch.samples[-1][1]
        later = env.send_command(needs_word.add(tag=0x902 + 4 * number))
        await env.wait_event(later.done, 20_000, "completion of the insert that needs the word")
        await env.clocks(RECLAIM_LIMIT + 8)
        await watch.stop()
        if traffic is not None:
            await traffic.stop()
            traffic = None

        assert delete.completion.status == ST_OK, f"{delete.command} completed {delete.completion.status_name}"
        assert aborted.completion.status == ST_OUT_OF_MEMORY, f"{aborted.command} completed {aborted.completion.status_name}"
        assert after_abort == 1, f"ALLOC_FREE[{RESULTS}] {after_abort} after the aborted insert, 1 expected"
        assert later.completion.status == ST_OK, f"{later.command} completed {later.completion.status_name}, the word was not back"
        values = watch.values_between(aborted.first_beat_cycle or delete.last_beat_cycle, aborted.presented_cycle + RECLAIM_LIMIT)
        dip = any(values[n] == 0 and 1 in values[:n] and 1 in values[n + 1 :] for n in range(len(values)))
        seen_dip += dip
        env.log.info(
            "round %d, gap %s: ALLOC_FREE[%d] during the insert %s, word taken and returned %s",
            number, gap, RESULTS, values, dip,
        )
        assert watch.samples[-1][1] == 0, f"ALLOC_FREE[{RESULTS}] {watch.samples[-1][1]} after the insert that took the word"
        env.send_keys([maker() for _ in range(200)])
        await env.drain()

    env.log.info("%d of %d aborted inserts took and returned the result word", seen_dip, len(donors))
    assert seen_dip, "no aborted insert was seen to take the result word and give it back"
    settled = await settled_alloc_free(env)
    assert settled == free, f"ALLOC_FREE {settled} after the rounds, {free} before them"
    await finish(env)


@cocotb.test()
async def ecc_abort_reclaim(dut):
    """Rules 6 and 8 where the reclaim queue does hold a due block. An insert that aborts
    with ECC_ERROR after taking its blocks does not wait for the reclaim queue. It builds three
    nodes below the root, so it takes its blocks early and reads the root's child block last,
    where a level 2 node holds an uncorrectable word. It is queued right behind a delete at
    the root whose old two-word result block is in its grace period, and both must come back.
    The insert builds one, two or three nodes (a /12, /18 or /24), which moves its abort
    across the release of the delete's block.
    ALLOC_FREE of the route results is read on the pins throughout: the delete takes a word
    (B - 1), the insert takes one (B - 2), and the delete's block returning while the insert
    still holds its word reads B. The insert succeeds once the word is repaired, and the
    settled ALLOC_FREE must match after every round."""
    env = UaruEnv(dut, size="small", seed=3104, allow_ecc_error=True)
    await env.start()
    model = use_planted_model(env)
    loader = TableLoader(env)
    await loader.next_hops({index: random_next_hop(env.rng) for index in range(1, NEXT_HOPS + 1)})
    pins = PinCsr(dut, env, EdgeLog(dut, env))
    rng = env.rng

    # Insert of a new path beside a level 2 node that holds an uncorrectable word
    vrf = 5
    node_prefix, inserted = ipv4(8, 0, 0, 0), ipv4(20, 5, 5, 0)
    await loader.routes(
        [
            Route(vrf, FAMILY_IPV4, 0, 0, KIND_NEXT_HOP, 8),
            Route(vrf, FAMILY_IPV4, 8, ipv4(10, 0, 0, 0), KIND_NEXT_HOP, 9),
            Route(vrf, FAMILY_IPV4, 24, ipv4(10, 1, 1, 0), KIND_NEXT_HOP, 11),
        ]
    )
    node = await find_trie_node(env, vrf, FAMILY_IPV4, node_prefix, 2)
    model.watch_node(node.mem, node.addr, vrf, FAMILY_IPV4, node_prefix, 6)

    # Donor root of five /6 routes, a two-word result block
    donor_vrf = 7
    donors = [Route(donor_vrf, FAMILY_IPV4, 6, value << 26, KIND_NEXT_HOP, 20 + value) for value in range(5)]
    await loader.routes(donors)
    regions = [(vrf, FAMILY_IPV4, node_prefix, 6), (vrf, FAMILY_IPV4, inserted, 24)] + [region(route) for route in donors]
    maker = AimedKeys(rng, regions, vrfs=[vrf, donor_vrf])

    planted = await write_word(env, node.mem, node.addr, flip_bits(node.data, (130, 200)), check=node.check, encode=False, tag=0x700)
    assert planted.status == ST_OK
    before = await settled_alloc_free(env)
    interleaved = 0
    for number in range(18):
        length = (24, 18, 12)[number % 3]
        traffic = None
        if number // 3 % 3 == 1:
            traffic = Bursts(env, maker, 4, 40, 1, 24).start()
        elif number // 3 % 3 == 2:
            traffic = Traffic(env, maker, depth=64).start()
        victim = donors[rng.randrange(len(donors))]
        gap = None if number % 2 == 0 else rng.randint(0, 12)

        watch = AllocatorWatch(env, pins, RESULTS).start()
        await env.clocks(24)
        base = watch.samples[-1][1]
        delete = env.send_command(route_del(victim.vrf, victim.family, victim.length, victim.prefix, tag=0x710 + 4 * number))
        if gap is not None:
            await env.wait_until(lambda: delete.last_beat_cycle is not None, 5_000, "last beat of the delete")
            await env.clocks(gap)
        insert = env.send_command(route_add(vrf, FAMILY_IPV4, length, inserted, index=13, tag=0x711 + 4 * number))
        await env.wait_event(insert.done, 20_000, "completion of the insert")
        await env.clocks(RECLAIM_LIMIT + 8)
        await watch.stop()
        if traffic is not None:
            await traffic.stop()

        assert delete.completion.status == ST_OK, f"{delete.command} completed {delete.completion.status_name}"
        assert insert.completion.status == ST_ECC_ERROR, f"{insert.command} completed {insert.completion.status_name}"
        values = []
        for _, value in watch.samples:
            if not values or values[-1] != value - base:
                values.append(value - base)
        met = any(values[n : n + 2] == [-2, 0] for n in range(len(values)))
        interleaved += met
        env.log.info(
            "round %d, /%d, gap %s: ALLOC_FREE[%d] - %d steps %s, delete's block back while the insert held its word %s",
            number, length, gap, RESULTS, base, values, met,
        )
        assert values[-1] == 1, f"ALLOC_FREE[{RESULTS}] {base + values[-1]} after the round, {base + 1} expected"

        (added,) = await env.run_commands([victim.add(tag=0x712 + 4 * number)])
        assert added.completion.status == ST_OK, f"{added.command} completed {added.completion.status_name}"
        settled = await settled_alloc_free(env)
        assert settled == before, f"ALLOC_FREE {settled} after round {number}, {before} before it"

    repaired = await write_word(env, node.mem, node.addr, node.data, encode=True, tag=0x7F0)
    assert repaired.status == ST_OK
    for length in (24, 18, 12):
        (record,) = await env.run_commands([route_add(vrf, FAMILY_IPV4, length, inserted, index=13, tag=0x7F1 + length)])
        assert record.completion.status == ST_OK, f"insert after the repair completed {record.completion.status_name}"
    env.log.info("%d of 18 rounds returned the delete's block while the aborted insert held its word", interleaved)
    assert interleaved, "the delete's block never came back while the aborted insert held its word"
    await finish(env)
