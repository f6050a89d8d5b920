"""MEM_INJECT commands while a long-prefix repair runs, at the top level."""

import cocotb

from builder import Route, TableLoader, random_next_hop
from env import UaruEnv
from review_support import errlog_entry, read_word
from uaru_model import Key, mem_inject, secded
from uaru_model.consts import (
    CSR_CONTROL,
    CSR_ERRLOG_ENTRY0,
    CSR_ERRLOG_ENTRY1,
    CSR_ERRLOG_POP,
    CSR_ERRLOG_STATUS,
    FAMILY_IPV6,
    KIND_NEXT_HOP,
    MEM_NEXT_HOP,
    ST_OK,
    mem_data_bits,
)
from uaru_model.hostlp import MEM_LP_ARRAY, lp_entry
from uaru_model.model import prefix_top

NEXT_HOPS = 40
ROUTE_LENGTH = 80
BASE = 0x2001_0DB8_0C00 << 80
ROUNDS = 8
NEXT_HOP_INJECTS = 4
ROUND_KEYS = 1200
SOURCE_KEY_LOOKUP = 0


async def setup(dut, seed):
    env = UaruEnv(dut, seed=seed)
    await env.start()
    loader = TableLoader(env)
    await loader.next_hops({index: random_next_hop(env.rng) for index in range(1, NEXT_HOPS + 1)})
    routes = []
    for number in range(4):
        prefix = BASE | (env.rng.getrandbits(16) << 48) | (number << 64)
        prefix &= ((1 << 128) - 1) ^ ((1 << (128 - ROUTE_LENGTH)) - 1)
        routes.append(Route(0, FAMILY_IPV6, ROUTE_LENGTH, prefix, KIND_NEXT_HOP, 1 + number))
    await loader.routes(routes)
    return env, routes


def route_key(env, route):
    rng = env.rng
    address = route.prefix | rng.getrandbits(128 - route.length)
    return Key(tag=rng.getrandbits(16), family=FAMILY_IPV6, vrf=0, dst_addr=address, src_addr=rng.getrandbits(128),
               src_port=rng.getrandbits(16), dst_port=rng.getrandbits(16), pkt_len=rng.randint(64, 1500))


def entry_of(env, route):
    return env.model.head.lp_index[(route.vrf, route.length, prefix_top(FAMILY_IPV6, route.length, route.prefix))]


def expected_entry(env, route):
    return lp_entry(route.vrf, route.length, route.prefix, env.model.head.route_get(0, FAMILY_IPV6, route.length, route.prefix))


def random_bit(env, mem):
    width = mem_data_bits(mem)
    return env.rng.randrange(width + secded.check_bits(width))


def flipped(word, bit):
    """(data, check) of a MEM_READ word with one codeword bit flipped."""
    if bit < word.width:
        return word.data ^ (1 << bit), word.check
    return word.data, word.check ^ (1 << (bit - word.width))


async def log_entries(env):
    status = await env.csr_read(CSR_ERRLOG_STATUS)
    entries = []
    for _ in range((status & 0xFF) + ((status >> 8) & 0xFF)):
        low = await env.csr_read(CSR_ERRLOG_ENTRY0)
        high = await env.csr_read(CSR_ERRLOG_ENTRY1)
        entries.append(errlog_entry(low, high))
        assert await env.csr_write(CSR_ERRLOG_POP, 1) == 0
    return entries


@cocotb.test()
async def test_inject_beside_repair(dut):
    """Four IPv6 /80 routes and keys inside them at full rate, with the scrubber off. Each
    round plants a single-bit error in one route's compare entry by MEM_INJECT, then sends
    four MEM_INJECTs of next-hop words while the keys that meet the planted error start a
    repair of the entry. No write may come between an inject's read and its write, so every
    next-hop word must hold its old codeword with exactly the one flipped bit, and the
    compare entry, met by keys after the inject, must be repaired from its golden word."""
    env, routes = await setup(dut, seed=4242)
    # Next hops that no route uses, so that no key meets their planted errors
    next_hops = iter(range(len(routes) + 1, NEXT_HOPS + 1))
    for round_number in range(ROUNDS):
        target = routes[round_number % len(routes)]
        entry = entry_of(env, target)
        stored = await read_word(env, MEM_LP_ARRAY, entry)
        assert (stored.data, stored.syndrome) == (expected_entry(env, target), 0), (
            f"round {round_number}: entry {entry} reads {stored.data:#x} syndrome {stored.syndrome:#x} before its inject"
        )
        words = [next(next_hops) for _ in range(NEXT_HOP_INJECTS)]
        before = {index: await read_word(env, MEM_NEXT_HOP, index) for index in words}
        assert await env.csr_write(CSR_CONTROL, 1) == 0

        # Keys ahead of the injects, mostly into the target route
        keys = [route_key(env, target if env.rng.random() < 0.7 else env.rng.choice(routes)) for _ in range(ROUND_KEYS)]
        env.send_keys(keys)
        await env.clocks(8 * round_number)
        entry_bit = random_bit(env, MEM_LP_ARRAY)
        records = [env.send_command(mem_inject(MEM_LP_ARRAY, entry, entry_bit))]
        bits = {index: random_bit(env, MEM_NEXT_HOP) for index in words}
        records += [env.send_command(mem_inject(MEM_NEXT_HOP, index, bits[index])) for index in words]
        await env.drain()
        for record in records:
            assert record.completion.status == ST_OK, f"round {round_number}: {record.command} completed {record.completion}"
        env.log.info("round %d: entry %d bit %d, next hops %s", round_number, entry, entry_bit, bits)

        # The planted entry was met and repaired
        entries = await log_entries(env)
        met = [item for item in entries if item["mem"] == MEM_LP_ARRAY and item["addr"] == entry]
        assert met and all(item["source"] == SOURCE_KEY_LOOKUP for item in met), (
            f"round {round_number}: no key-lookup log entry of compare entry {entry}: {entries}"
        )
        stored = await read_word(env, MEM_LP_ARRAY, entry)
        assert (stored.data, stored.syndrome) == (expected_entry(env, target), 0), (
            f"round {round_number}: entry {entry} reads {stored.data:#x} syndrome {stored.syndrome:#x} after the keys"
        )

        # Each next-hop word holds its own flip and nothing else
        for index in words:
            after = await read_word(env, MEM_NEXT_HOP, index)
            want = flipped(before[index], bits[index])
            assert (after.data, after.check) == want and after.corrected and not after.uncorrectable, (
                f"round {round_number}: next hop {index} reads data {after.data:#x} check {after.check:#x}, "
                f"expected data {want[0]:#x} check {want[1]:#x} after bit {bits[index]}"
            )
    env.finish()
