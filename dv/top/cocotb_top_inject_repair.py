"""MEM_INJECT commands while a long-prefix repair runs, at the top level."""

import cocotb

from builder import Route, TableLoader, random_next_hop
from env import UaruEnv
from review_support import Traffic, errlog_entry, read_word
from uaru_model import Key, mem_inject, secded
from uaru_model.consts import (
    CSR_CONTROL,
    CSR_ECC_CORRECTED,
    CSR_ECC_UNCORRECTABLE,
    CSR_ERRLOG_ENTRY0,
    CSR_ERRLOG_ENTRY1,
    CSR_ERRLOG_POP,
    CSR_ERRLOG_STATUS,
    FAMILY_IPV6,
    KIND_NEXT_HOP,
    MEM_NEXT_HOP,
    RES_LOOKUP_ERROR,
    SIZES,
    ST_OK,
    mem_data_bits,
)
from uaru_model.hostlp import MEM_LP_ARRAY, MEM_LP_GOLDEN, lp_entry
from uaru_model.model import prefix_top

NEXT_HOPS = 40
ROUTE_LENGTH = 80
BASE = 0x2001_0DB8_0C00 << 80
ROUNDS = 8
NEXT_HOP_INJECTS = 4
ROUND_KEYS = 1200
SOURCE_KEY_LOOKUP = 0
SOURCE_COMMAND = 1

# Queued injects of compare entries
GAPS = range(12)
LEAD_CYCLES = 200  # keys at full rate before the first inject, plus 0 to 7 for the bubble phase
TAIL_CYCLES = 1000  # keys after the second completion, for the repairs to finish
INJECT_LIMIT = 5000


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


# QUEUED INJECTS OF COMPARE ENTRIES
async def trie_setup(dut, seed):
    """IPv6 trie routes of VRF 0, the /0 route among them, and no long-prefix route, so
    every compare entry and its golden word stay the all-zero codeword."""
    env = UaruEnv(dut, seed=seed)
    await env.start()
    loader = TableLoader(env)
    await loader.next_hops({index: random_next_hop(env.rng) for index in range(1, 5)})
    routes = [Route(0, FAMILY_IPV6, 0, 0, KIND_NEXT_HOP, 1)]
    for number in range(3):
        prefix = (0x2001_0DB8_0000 + 0x100 * number + env.rng.getrandbits(8)) << 80
        routes.append(Route(0, FAMILY_IPV6, 48, prefix, KIND_NEXT_HOP, 2 + number))
    await loader.routes(routes)
    return env, routes[1:]


def trie_key(env, routes):
    rng = env.rng
    address = rng.getrandbits(128)
    if rng.random() < 0.7:
        route = rng.choice(routes)
        address = route.prefix | (address & ((1 << (128 - route.length)) - 1))
    return Key(tag=rng.getrandbits(16), family=FAMILY_IPV6, vrf=0, dst_addr=address, src_addr=rng.getrandbits(128),
               src_port=rng.getrandbits(16), dst_port=rng.getrandbits(16), pkt_len=rng.randint(64, 1500))


async def assert_empty_entry(env, mem, entry, when):
    stored = await read_word(env, mem, entry)
    assert (stored.data, stored.check, stored.syndrome) == (0, 0, 0), (
        f"{when}: memory {mem} entry {entry} reads data {stored.data:#x} check {stored.check:#x} "
        f"syndrome {stored.syndrome:#x}, expected the all-zero codeword"
    )


async def queued_injects(env, routes, gap, same):
    """One MEM_INJECT of a compare entry under full key rate and a second one, of the same
    entry or another, queued gap cycles later while keys that meet the first start its repair."""
    entries = SIZES[env.size]["long_prefix"]
    codeword = mem_data_bits(MEM_LP_ARRAY) + secded.check_bits(mem_data_bits(MEM_LP_ARRAY))
    first = env.rng.randrange(entries)
    second = first if same else env.rng.choice([entry for entry in range(entries) if entry != first])
    bit_a = env.rng.randrange(codeword)
    bit_b = env.rng.choice([bit for bit in range(codeword) if bit != bit_a])
    lead = LEAD_CYCLES + env.rng.randrange(8)
    label = f"gap {gap}, lead {lead}, entry {first} bit {bit_a} then entry {second} bit {bit_b}"
    for entry in sorted({first, second}):
        await assert_empty_entry(env, MEM_LP_ARRAY, entry, f"{label}, before the injects")
    assert await env.csr_write(CSR_CONTROL, 1) == 0
    counted = [await env.csr_read(CSR_ECC_CORRECTED), await env.csr_read(CSR_ECC_UNCORRECTABLE)]

    # Injects behind keys in every cycle
    first_key = env.sb.keys_accepted
    traffic = Traffic(env, lambda: trie_key(env, routes), depth=64).start()
    await env.clocks(lead)
    records = [env.send_command(mem_inject(MEM_LP_ARRAY, first, bit_a))]
    await env.clocks(gap)
    records.append(env.send_command(mem_inject(MEM_LP_ARRAY, second, bit_b)))
    await env.wait_event(records[-1].done, INJECT_LIMIT, f"{label}: completion of the second inject")
    await env.clocks(TAIL_CYCLES)
    await traffic.stop()
    for record in records:
        assert record.completion.status == ST_OK, f"{label}: {record.command} completed {record.completion}"
    lookup_errors = sum(1 for record in env.sb.records[first_key:] if record.result.status == RES_LOOKUP_ERROR)
    corrected = await env.csr_read(CSR_ECC_CORRECTED) - counted[0]
    uncorrectable = await env.csr_read(CSR_ECC_UNCORRECTABLE) - counted[1]
    points = [env.model.key_index(record.completion.commit_point) for record in records]
    env.log.info(
        "%s: commit points %s, %d keys, %d LOOKUP_ERROR, ECC_CORRECTED +%d, ECC_UNCORRECTABLE +%d",
        label,
        points,
        env.sb.keys_accepted - first_key,
        lookup_errors,
        corrected,
        uncorrectable,
    )

    # Every key that met a double-bit word counted one uncorrectable event
    assert uncorrectable == lookup_errors, (
        f"{label}: ECC_UNCORRECTABLE rose by {uncorrectable} over {lookup_errors} LOOKUP_ERROR results"
    )

    # A double-bit word means the second inject read the first flip, so no repair changed the
    # entry before that read, none may write between the read and the write, and every key
    # from the first commit point to the second met the single flip
    if lookup_errors:
        assert same, f"{label}: {lookup_errors} LOOKUP_ERROR results with one flip per entry"
        assert corrected >= points[1] - points[0], (
            f"{label}: ECC_CORRECTED rose by {corrected}, fewer than the {points[1] - points[0]} keys "
            "between the commit points, so the entry was clean for some of them"
        )

    # Only the injected entries were met, each of them by keys
    logged = [item for item in await log_entries(env) if item["mem"] == MEM_LP_ARRAY]
    assert all(item["addr"] in (first, second) for item in logged), f"{label}: compare-array log entries {logged}"
    assert all(item["source"] in (SOURCE_KEY_LOOKUP, SOURCE_COMMAND) for item in logged), (
        f"{label}: compare-array log entries {logged}"
    )
    for entry in (first, second):
        assert any(item["addr"] == entry for item in logged), f"{label}: no log entry of entry {entry}: {logged}"
    if not same:
        assert not any(item["uncorrectable"] for item in logged), f"{label}: an uncorrectable entry was logged: {logged}"

    # Repairs restored the golden word, which no inject touched
    for entry in sorted({first, second}):
        await assert_empty_entry(env, MEM_LP_ARRAY, entry, f"{label}, after the keys")
        await assert_empty_entry(env, MEM_LP_GOLDEN, entry, f"{label}, after the keys")


async def queued_inject_sweep(dut, seed, same):
    env, routes = await trie_setup(dut, seed)
    for gap in GAPS:
        await queued_injects(env, routes, gap, same)
    env.finish()


@cocotb.test()
async def test_queued_injects_same_entry(dut):
    """A single-bit MEM_INJECT of a compare entry while IPv6 keys arrive in every cycle, and a
    second one of another bit of the same entry queued 0 to 11 cycles behind it. The repair
    that the keys start must not write between the second inject's read and write, so it lands
    before the read or changes nothing, and a double-bit word gives LOOKUP_ERROR until a later
    repair. The keys must match the model, and the entry must end as its golden word."""
    await queued_inject_sweep(dut, 5151, same=True)


@cocotb.test()
async def test_queued_injects_other_entry(dut):
    """As above, with the second inject on another compare entry."""
    await queued_inject_sweep(dut, 5252, same=False)
