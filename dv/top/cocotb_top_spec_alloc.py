import cocotb

from builder import Route, TableLoader, random_next_hop
from env import UaruEnv
from pin_access import EdgeLog, PinCsr
from review_support import ALLOCATORS, AimedKeys, add_batch, alloc_free, ipv4, key_to
from uaru_model import ecmp_group_raw, ecmp_member, mem_read, nh_write, route_del, secded, sync
from uaru_model.consts import (
    CSR_ALLOC_FREE_BASE,
    FAMILY_IPV4,
    KIND_ECMP,
    KIND_NEXT_HOP,
    MEM_ECMP_GROUP,
    MEM_NEXT_HOP,
    MEM_ROUTE_RESULT,
    MEM_TRIE_ROOT,
    RES_FORWARD,
    RES_NO_ROUTE,
    ST_OK,
    ST_OUT_OF_MEMORY,
)

OKAY = 0
RESERVE_WORDS = 127
LEVEL_TWO = 0  # allocator and memory id 1
WIDE_CHILDREN = 64
NEXT_HOPS = 32
SETTLE = 400  # clocks for detached blocks to come back


async def setup(dut, seed):
    env = UaruEnv(dut, size="small", seed=seed, allow_out_of_memory=True)
    log = EdgeLog(dut, env)
    await env.start()
    loader = TableLoader(env)
    await loader.next_hops({index: random_next_hop(env.rng) for index in range(1, NEXT_HOPS + 1)})
    return env, log, PinCsr(dut, env, log), loader


async def settled_alloc_free(env):
    await env.run_commands([sync(tag=0x7E0)])
    await env.clocks(SETTLE)
    return await alloc_free(env)


def level_two_route(vrf, chunk, index):
    """A /12 below root chunk chunk, so its node sits in the level 2 bank."""
    return Route(vrf, FAMILY_IPV4, 12, ipv4(chunk << 2, 0, 0, 0), KIND_NEXT_HOP, index)


# FILL
class Filler:
    """ROUTE_ADD in batches until a batch sees OUT_OF_MEMORY."""

    def __init__(self, env):
        self.env = env
        self.tag = 0x1000
        self.added = []
        self.refused = []

    async def add(self, routes, batch=16):
        for start in range(0, len(routes), batch):
            chunk = routes[start : start + batch]
            commands = []
            for route in chunk:
                commands.append(route.add(tag=self.tag & 0xFFFF))
                self.tag += 1
            if await add_batch(self.env, commands, chunk, self.added, self.refused):
                return True
        return False

    async def wide(self, vrfs):
        """Root child blocks of 64 level 2 nodes, one VRF after another."""
        routes = [level_two_route(vrf, chunk, 1 + chunk % NEXT_HOPS) for vrf in vrfs for chunk in range(WIDE_CHILDREN)]
        return await self.add(routes)

    async def root(self, vrfs):
        """Every prefix of lengths 1 to 6, which the root node holds, one VRF after another."""
        routes = []
        for vrf in vrfs:
            own = [Route(vrf, FAMILY_IPV4, length, value << (32 - length), KIND_NEXT_HOP, 1 + (vrf + value) % NEXT_HOPS) for length in range(1, 7) for value in range(1 << length)]
            self.env.rng.shuffle(own)
            routes += own
        return await self.add(routes)

    async def single(self, vrfs):
        """One level 2 node in each VRF, one block word each."""
        return await self.add([level_two_route(vrf, 5, 1 + vrf % NEXT_HOPS) for vrf in vrfs], batch=4)

    def regions(self):
        return [(route.vrf, route.family, route.prefix, route.length) for route in self.added + self.refused]


async def check_keys(env, filler, count=600):
    """Keys aimed at every route added or refused, checked by the scoreboard."""
    maker = AimedKeys(env.rng, filler.regions(), tag_base=0x4000, vrfs=sorted({route.vrf for route in filler.added}))
    env.send_keys([maker() for _ in range(count)])
    await env.drain()


async def snapshot(env, words):
    """(data, check) of every (memory, address) by MEM_READ."""
    seen = {}
    for start in range(0, len(words), 64):
        chunk = words[start : start + 64]
        records = await env.run_commands([mem_read(mem, addr, tag=0x7000 + n) for n, (mem, addr) in enumerate(chunk)])
        for (mem, addr), record in zip(chunk, records):
            assert record.completion.status == ST_OK
            seen[mem, addr] = (record.completion.extra, record.completion.mem_read_fields()[0])
    return seen


def trie_words(env, vrfs):
    words = [(MEM_TRIE_ROOT, FAMILY_IPV4 << 8 | vrf) for vrf in vrfs]
    words += [(1 + LEVEL_TWO, addr) for addr in range(env.model.depth(1 + LEVEL_TWO))]
    words += [(MEM_ROUTE_RESULT, addr) for addr in range(env.model.depth(MEM_ROUTE_RESULT))]
    return words


async def delete_at_completion(env, pins, log, route, tag):
    """ROUTE_DEL of route, with ALLOC_FREE[0] read in the cycle in which its completion
    tvalid rises. The delete must complete OK."""
    dut = env.dut
    record = env.send_command(route_del(route.vrf, route.family, route.length, route.prefix, tag=tag))
    value, response, handshake = await pins.read(CSR_ALLOC_FREE_BASE + 4 * LEVEL_TWO, when=lambda: str(dut.m_cpl_axis_tvalid.value) == "1")
    await env.wait_event(record.done, 20_000, "completion of the delete")
    assert record.completion.status == ST_OK, f"delete of {route} at exhaustion completed {record.completion.status_name}"
    assert handshake == log.edges["cpl"][-1], f"AR handshake at {handshake}, completion handed over at {log.edges['cpl'][-1]}"
    assert response == OKAY
    return value


# ALLOC_FREE AT AN OUT_OF_MEMORY COMPLETION
async def refused_at_completion(env, log, pins, filler, vrfs):
    """Repeat the first refused insert once per allocator, with ALLOC_FREE[i] read in the
    cycle in which its completion tvalid rises, then check words and keys."""
    dut = env.dut
    refused = filler.refused[0]
    env.log.info("%d routes added, %d refused, first %s", len(filler.added), len(filler.refused), refused)
    before = await settled_alloc_free(env)
    env.log.info("ALLOC_FREE at exhaustion %s", before)
    words = await snapshot(env, trie_words(env, vrfs))

    wrong = []
    for number in range(ALLOCATORS):
        record = env.send_command(refused.add(tag=0x7100 + number))
        value, response, handshake = await pins.read(
            CSR_ALLOC_FREE_BASE + 4 * number, when=lambda: str(dut.m_cpl_axis_tvalid.value) == "1"
        )
        await env.wait_event(record.done, 20_000, "completion of the refused insert")
        assert record.completion.status == ST_OUT_OF_MEMORY, f"repeated insert {refused} completed {record.completion.status_name}"
        assert handshake == log.edges["cpl"][-1], f"AR handshake at {handshake}, completion handed over at {log.edges['cpl'][-1]}"
        if (value, response) != (before[number], OKAY):
            wrong.append(f"ALLOC_FREE[{number}] read {value} response {response} at the completion, {before[number]} before")
    assert not wrong, "ALLOC_FREE moved at OUT_OF_MEMORY completions:\n" + "\n".join(wrong)
    assert await settled_alloc_free(env) == before, "ALLOC_FREE moved after the OUT_OF_MEMORY completions"

    after = await snapshot(env, list(words))
    changed = [f"memory {mem} word {addr}" for (mem, addr), value in words.items() if after[mem, addr] != value]
    assert not changed, f"{len(changed)} trie or result words changed by refused inserts, first {changed[:8]}"
    await check_keys(env, filler)
    await env.check_counters()
    env.finish()


@cocotb.test()
async def alloc_free_out_of_memory_edge(dut):
    """With level 2 exhausted, a ROUTE_ADD that completes OUT_OF_MEMORY is repeated once per
    allocator, and each ALLOC_FREE read whose AR handshake falls in the cycle in which the
    completion tvalid rises returns the value from before the command. The root, level 2 and
    route result words read the same before and after, and keys see the table unchanged."""
    env, log, pins, _ = await setup(dut, seed=4501)
    filler = Filler(env)
    vrfs = list(range(1, 8))
    assert await filler.wide(vrfs), f"level 2 never ran out after {len(filler.added)} routes"
    await refused_at_completion(env, log, pins, filler, vrfs)


@cocotb.test()
async def alloc_free_result_memory_edge(dut):
    """As above with the route result memory exhausted by routes of lengths 1 to 6, which
    take result words and no trie bank."""
    env, log, pins, _ = await setup(dut, seed=4504)
    filler = Filler(env)
    vrfs = list(range(1, 40))
    assert await filler.root(vrfs), f"the result memory never ran out after {len(filler.added)} routes"
    assert filler.refused[0].length <= 6
    await refused_at_completion(env, log, pins, filler, vrfs)


# DELETE RESERVE
@cocotb.test()
async def alloc_delete_reserve(dut):
    """Every allocator reads its depth less 127 after init. Level 2 is filled until an insert
    that needs a block of 64 is refused. A delete from a block of 64 nodes then takes the
    reserve's block of 64, and ALLOC_FREE[0] holds its value at the completion and after the
    detached block refills the reserve, while the insert of the same route is refused. The same
    holds with level 2 filled until an insert of one word is refused, which leaves ALLOC_FREE[0]
    at 0. Inserts that fit the words given back by emptied VRFs complete OK, and deletes at
    exhaustion never run out."""
    env, log, pins, loader = await setup(dut, seed=4502)
    depths = [env.model.depth(mem) for mem in range(1, 1 + ALLOCATORS)]
    reset = await alloc_free(env)
    want = [depth - RESERVE_WORDS for depth in depths]
    env.log.info("ALLOC_FREE after init and next hops %s", reset)
    assert reset == want, f"ALLOC_FREE after init {reset}, expected bank depths less 127 {want}"

    # A block of 64 with no free block of 64
    filler = Filler(env)
    assert await filler.wide([1, 2, 3]), "level 2 never refused a block of 64"
    wide_refused = filler.refused[0]
    short = await settled_alloc_free(env)
    env.log.info("ALLOC_FREE with a block of 64 refused %s", short)
    assert 0 < short[LEVEL_TWO] < WIDE_CHILDREN, f"ALLOC_FREE[0] {short[LEVEL_TWO]} after an insert that needs a block of 64 was refused"
    wide = [route for route in filler.added if route.vrf == 1]
    assert len(wide) == WIDE_CHILDREN, f"VRF 1 holds {len(wide)} level 2 nodes"
    first_victim = wide.pop(40)
    value = await delete_at_completion(env, pins, log, first_victim, 0x7210)
    assert value == short[LEVEL_TWO], f"ALLOC_FREE[0] read {value} at the completion of a delete served by the reserve, {short[LEVEL_TWO]} before"
    filler.added.remove(first_victim)
    after = await settled_alloc_free(env)
    assert after[LEVEL_TWO] == short[LEVEL_TWO], f"ALLOC_FREE[0] {after[LEVEL_TWO]} once the block of 64 came back, {short[LEVEL_TWO]} before"
    completion = await env.command(first_victim.add(tag=0x7211))
    assert completion.status == ST_OUT_OF_MEMORY, f"insert that needs a block of 64 with ALLOC_FREE[0] {after[LEVEL_TWO]} completed {completion.status_name}"

    # Level 2 without a free word
    assert await filler.single(range(10, 250)), f"level 2 never refused a single word after {len(filler.added)} routes"
    free = await settled_alloc_free(env)
    env.log.info("ALLOC_FREE at exhaustion %s, %d routes", free, len(filler.added))
    assert free[LEVEL_TWO] == 0, f"ALLOC_FREE[0] {free[LEVEL_TWO]} after an insert of one level 2 word was refused"

    # Delete from a block of 64 at ALLOC_FREE[0] 0
    victim = wide.pop(17)
    value = await delete_at_completion(env, pins, log, victim, 0x7200)
    assert value == 0, f"ALLOC_FREE[0] read {value} at the completion of a delete served by the reserve"
    filler.added.remove(victim)
    refilled = await settled_alloc_free(env)
    env.log.info("ALLOC_FREE after the delete %s", refilled)
    assert refilled[LEVEL_TWO] == 0, f"ALLOC_FREE[0] {refilled[LEVEL_TWO]} once the block of 64 came back, expected 0 with the reserve refilled"
    assert refilled[MEM_ROUTE_RESULT - 1] > free[MEM_ROUTE_RESULT - 1], "the deleted node's result block did not come back"

    # Inserts after the delete
    records = await env.run_commands([victim.add(tag=0x7201), first_victim.add(tag=0x7203), wide_refused.add(tag=0x7202)])
    statuses = [record.completion.status_name for record in records]
    assert statuses == ["OUT_OF_MEMORY"] * 3, f"inserts that need a block of 64 with ALLOC_FREE[0] at 0 completed {statuses}"
    assert await settled_alloc_free(env) == refilled, "refused inserts moved ALLOC_FREE"

    singles = [route for route in filler.added if route.vrf >= 10][:6]
    await loader.run([route_del(route.vrf, route.family, route.length, route.prefix) for route in singles])
    for route in singles:
        filler.added.remove(route)
    freed = await settled_alloc_free(env)
    env.log.info("ALLOC_FREE after %d single deletes %s", len(singles), freed)
    assert 0 < freed[LEVEL_TWO] <= len(singles), f"ALLOC_FREE[0] {freed[LEVEL_TWO]} after emptying {len(singles)} VRFs of one node each"
    fresh = [level_two_route(vrf, 9, 3) for vrf in range(250, 250 + freed[LEVEL_TWO])]
    records = await env.run_commands([route.add(tag=0x7300 + n) for n, route in enumerate(fresh)])
    statuses = [record.completion.status_name for record in records]
    assert statuses == ["OK"] * len(fresh), f"inserts of one word each with ALLOC_FREE[0] {freed[LEVEL_TWO]} completed {statuses}"
    filler.added += fresh
    assert (await settled_alloc_free(env))[LEVEL_TWO] == 0

    # Deletes at exhaustion never run out
    for n, route in enumerate(wide[:8] + [route for route in filler.added if route.vrf == 2][:8]):
        completion = await env.command(route_del(route.vrf, route.family, route.length, route.prefix, tag=0x7400 + n))
        assert completion.status == ST_OK, f"delete of {route} at exhaustion completed {completion.status_name}"
        filler.added.remove(route)
    await check_keys(env, filler)
    await env.check_counters()
    env.finish()


# RESERVED BITS OF NEXT-HOP AND GROUP ENTRIES
@cocotb.test()
async def entry_reserved_bits(dut):
    """NH_WRITE with next-hop bits 31:26 set and ECMP_GROUP with group bits 31:29 set complete
    OK, MEM_READ returns each entry as written under its check bits, and keys through them get
    the results of the fields alone."""
    env = UaruEnv(dut, size="small", seed=4503)
    await env.start()
    rng = env.rng
    loader = TableLoader(env)

    next_hops = {}
    for index in range(1, 17):
        reserved = 0x3F if index == 1 else rng.randrange(1, 0x40)
        next_hops[index] = random_next_hop(rng) | reserved << 26
    groups = {
        1: (0, 5, 0b111),
        2: (8, 1, 0b001),
        3: (16, 0, 0b100),
        4: (24, 7, 0b010),
    }
    members = [ecmp_member(base + offset, 1 + (base + offset) % 16) for base, count, _ in groups.values() for offset in range(count)]
    records = await loader.run(
        [nh_write(index, entry) for index, entry in next_hops.items()]
        + members
        + [ecmp_group_raw(index, base | count << 16 | reserved << 29) for index, (base, count, reserved) in groups.items()]
    )
    assert all(record.completion.status == ST_OK for record in records)

    # Stored words
    stored = {(MEM_NEXT_HOP, index): entry for index, entry in next_hops.items()}
    stored.update({(MEM_ECMP_GROUP, index): base | count << 16 | reserved << 29 for index, (base, count, reserved) in groups.items()})
    seen = await snapshot(env, list(stored))
    wrong = [
        f"memory {mem} word {addr}: data {seen[mem, addr][0]:#010x} check {seen[mem, addr][1]:#x}, written {entry:#010x}"
        for (mem, addr), entry in stored.items()
        if seen[mem, addr] != (entry, secded.encode(entry, 32))
    ]
    assert not wrong, "entries not stored as written:\n" + "\n".join(wrong)

    # Keys through every entry
    routes = [Route(0, FAMILY_IPV4, 16, ipv4(10, index, 0, 0), KIND_NEXT_HOP, index) for index in next_hops]
    routes += [Route(0, FAMILY_IPV4, 16, ipv4(20, index, 0, 0), KIND_ECMP, index) for index in groups]
    await loader.routes(routes)
    first = env.sb.keys_accepted
    keys = [key_to(n, 0, FAMILY_IPV4, route.prefix | rng.getrandbits(16), rng) for n in range(400) for route in [rng.choice(routes)]]
    env.send_keys(keys)
    await env.drain()
    statuses = {record.result.status for record in env.sb.records if record.number >= first}
    assert statuses == {RES_FORWARD, RES_NO_ROUTE}, f"key results {statuses}, expected FORWARD and NO_ROUTE of the empty group"
    await env.check_counters()
    env.finish()
