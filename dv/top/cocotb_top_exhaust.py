"""Route memory exhaustion and drain on the small build."""

import cocotb

from builder import TableLoader, random_next_hop
from env import UaruEnv
from review_support import AimedKeys, Traffic, add_batch, alloc_free, check_counters, ipv4
from uaru_model import prefix_from_top, route_add, route_del, sync
from uaru_model.consts import (
    CSR_CONFIG,
    FAMILY_IPV4,
    FAMILY_IPV6,
    ST_OK,
    ST_OUT_OF_MEMORY,
)

NEXT_HOPS = 64
BATCH = 16
IPV6_BASE = 0x2000 << 112


class Filler:
    """Sends ROUTE_ADD commands in batches under traffic and records what happened."""

    def __init__(self, env, maker):
        self.env = env
        self.maker = maker
        self.tag = 0x1000
        self.added = []
        self.refused = []

    async def add(self, routes):
        """Add routes in batches until a batch sees OUT_OF_MEMORY. Returns True if it did.
        Routes already in the table are skipped."""
        routes = [route for route in routes if not self.env.model.route_present(*route[:4])]
        for start in range(0, len(routes), BATCH):
            batch = routes[start : start + BATCH]
            commands = []
            for vrf, family, length, prefix, index in batch:
                commands.append(route_add(vrf, family, length, prefix, index=index, tag=self.tag & 0xFFFF))
                self.tag += 1
                self.maker.regions.append((vrf, family, prefix, length))
            if await add_batch(self.env, commands, batch, self.added, self.refused):
                return True
        return False


@cocotb.test()
async def fill_and_drain(dut):
    """Fill until OUT_OF_MEMORY, check the table, then delete every route under traffic."""
    env = UaruEnv(dut, seed=301, allow_out_of_memory=True)
    await env.start()
    config = await env.csr_read(CSR_CONFIG)
    assert (config >> 16) & 1, f"CONFIG {config:#x}: this test needs the small build"
    free_after_init = await alloc_free(env)
    env.log.info("ALLOC_FREE after init: %s", free_after_init)
    assert all(free_after_init), "an allocator reports no free words after init"

    loader = TableLoader(env)
    await loader.next_hops({index: random_next_hop(env.rng) for index in range(1, NEXT_HOPS + 1)})
    maker = AimedKeys(env.rng, [], vrfs=[0, 1, 2, 100, 255], miss_share=0.1)
    filler = Filler(env, maker)
    traffic = Traffic(env, maker).start()

    # Nodes whose deletes need fresh blocks
    shrinking = [(0, FAMILY_IPV4, length, ipv4(256 - (256 >> length), 0, 0, 0), length) for length in range(1, 6)]
    shrinking += [(0, FAMILY_IPV4, 12, ipv4(first, 0, 0, 0), 6 + n) for n, first in enumerate((10, 20, 30))]
    shrinking += [(0, FAMILY_IPV4, 24, ipv4(10, 1, third, 0), 10 + third) for third in range(5)]
    shrinking += [(0, FAMILY_IPV6, 48, IPV6_BASE | (0xDB8 << 96) | (n << 80), 20 + n) for n in range(5)]
    assert not await filler.add(shrinking), "OUT_OF_MEMORY while the table was nearly empty"

    # Trie bank 2 first, then the result memory
    level_two = []
    for family, base in ((FAMILY_IPV4, ipv4(10, 0, 0, 0)), (FAMILY_IPV6, IPV6_BASE)):
        for vrf in range(1, 256):
            level_two.append((vrf, family, 12, base, 1 + vrf % NEXT_HOPS))
    bank_full = await filler.add(level_two)
    env.log.info("trie bank phase: %d routes added, out of memory %s", len(filler.added), bank_full)
    roots = []
    for family in (FAMILY_IPV4, FAMILY_IPV6):
        for vrf in range(256):
            prefix = prefix_from_top(family, 1, 1)
            roots.append((vrf, family, 1, prefix, 1 + (vrf * 7) % NEXT_HOPS))
    results_full = await filler.add(roots)
    env.log.info("result phase: %d routes in the table, out of memory %s", len(filler.added), results_full)
    # The review case needs the result memory itself to run out, whatever trie bank 2 did
    assert results_full, f"the result memory never ran out after {len(filler.added)} routes in the small build"
    await env.run_commands([sync(tag=0x2000)])
    free_when_full = await alloc_free(env)
    env.log.info("ALLOC_FREE when full: %s", free_when_full)

    # Refused inserts leave no trace
    retries = list(filler.refused[:4])
    if results_full:
        retries.append((0, FAMILY_IPV4, 30, ipv4(10, 1, 200, 4), 5))
        retries.append((7, FAMILY_IPV6, 64, IPV6_BASE | (0x77 << 64), 6))
    records = await env.run_commands(
        [route_add(vrf, family, length, prefix, index=index, tag=0x2100 + n) for n, (vrf, family, length, prefix, index) in enumerate(retries)]
    )
    for record in records:
        assert record.completion.status == ST_OUT_OF_MEMORY, (
            f"{record.command} completed {record.completion.status_name} in a full table"
        )
    for vrf, family, length, prefix, _ in retries:
        maker.regions.append((vrf, family, prefix, length))
    await env.run_commands([sync(tag=0x2200)])
    free_after_refusals = await alloc_free(env)
    assert free_after_refusals == free_when_full, (
        f"ALLOC_FREE moved across refused inserts: {free_when_full} then {free_after_refusals}"
    )
    await env.clocks(2_000)

    # Delete everything, shrinking nodes first
    first_deletes = [route for route in shrinking if route in filler.added]
    rest = [route for route in filler.added if route not in first_deletes]
    env.rng.shuffle(rest)
    deletes = first_deletes + rest
    for start in range(0, len(deletes), BATCH):
        commands = [
            route_del(vrf, family, length, prefix, tag=(0x3000 + start + n) & 0xFFFF)
            for n, (vrf, family, length, prefix, _) in enumerate(deletes[start : start + BATCH])
        ]
        records = await env.run_commands(commands)
        for record in records:
            assert record.completion.status == ST_OK, f"{record.command} completed {record.completion.status_name}"
    assert not env.model.routes(), "the model still holds routes after the drain"
    await env.clocks(500)
    await traffic.stop()

    # Every block back
    await env.run_commands([sync(tag=0x2300)])
    free_now = await alloc_free(env)
    for _ in range(20):
        if free_now == free_after_init:
            break
        await env.clocks(200)
        free_now = await alloc_free(env)
    env.log.info("ALLOC_FREE after the drain: %s", free_now)
    assert free_now == free_after_init, f"ALLOC_FREE after the drain {free_now}, after init {free_after_init}"
    await check_counters(env)
    env.finish()
    env.log.info("%d routes added, %d refused, %s", len(filler.added), len(filler.refused), env.sb.summary())
