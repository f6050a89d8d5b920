"""Top-level cases for memory errors, IPv6 under updates, reset of a CSR write and key ready."""

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer

from builder import Route, TableLoader, random_next_hop
from env import UaruEnv, ready_bursts
from review_support import (
    AimedKeys,
    PlantedModel,
    Traffic,
    check_counters,
    errlog_head,
    find_trie_node,
    internal_bit,
    ipv4,
    key_to,
    node_fields,
    read_word,
    stride_value,
    write_word,
)
from uaru_model import Expectation, Result, ecmp_group, ecmp_member, flow_hash, route_add, route_del, route_mod, secded
from uaru_model.consts import (
    ADDR_BITS,
    CSR_CONTROL,
    CSR_ECC_CORRECTED,
    CSR_ECC_UNCORRECTABLE,
    CSR_ERRLOG_POP,
    CSR_ERRLOG_STATUS,
    CSR_IRQ_ENABLE,
    CSR_IRQ_STATUS,
    CSR_MOVE_LIMIT,
    CSR_PROFILE_BASE,
    FAMILY_IPV4,
    FAMILY_IPV6,
    KIND_ECMP,
    KIND_NEXT_HOP,
    MEM_ECMP_MEMBER,
    MEM_NEXT_HOP,
    MEM_ROUTE_RESULT,
    PROFILE_RESET,
    RES_FORWARD,
    RES_LOOKUP_ERROR,
    ST_ECC_ERROR,
    ST_OK,
    mem_data_bits,
)

NEXT_HOPS = 64
STRIDE = 6
RESULT_BITS = 18
REPEAT_MAX = 0x7FFF
IRQ_CORRECTED = 1 << 0
IRQ_UNCORRECTABLE = 1 << 1


# SECDED AS SPECIFIED
def spec_syndrome(data, check, width):
    """Syndrome as the specification defines it, from the model's decoder."""
    return secded.decode(data, check, width)[1]


def data_position(bit):
    """Codeword position of data bit bit."""
    return secded._positions(bit + 1)[bit]


def odd_weight_bit(value, low, high, want_set=True):
    """A data bit in low..high whose codeword position has an odd number of ones, set in
    value if there is one. A single error there leaves the recomputed c_r equal to the
    stored one, so only a syndrome bit r taken over every stored bit reports it."""
    fallback = None
    for bit in range(low, high + 1):
        if bin(data_position(bit)).count("1") % 2 == 0:
            continue
        if not want_set or (value >> bit) & 1:
            return bit
        if fallback is None:
            fallback = bit
    return fallback


# MODEL WITH WATCHED RESULT WORDS
class WordWatchModel(PlantedModel):
    """PlantedModel that also knows which routes keep their result in a watched route
    result word. A key whose longest trie match is one of those routes reads the word, so
    while the word holds an uncorrectable codeword the key expects LOOKUP_ERROR with zero
    next-hop fields and a zero match_len."""

    def __init__(self, *args, **kwargs):
        super().__init__(*args, **kwargs)
        self.result_words = []

    def watch_result_word(self, addr, routes):
        self.result_words.append((addr, {route.ident() for route in routes}))

    def route_of(self, key, state):
        match = state.longest_match(key.vrf, key.family, key.lookup_addr())
        if match is None:
            return None
        length, _ = match
        width = ADDR_BITS[key.family]
        top = (key.lookup_addr() & ((1 << width) - 1)) >> (width - length) if length else 0
        return (key.vrf, key.family, length, top << (width - length) if length else 0)

    def candidates(self, key, key_num):
        self._move_view(key_num)
        if self.result_words and key.ingress_class == 0:
            ident = self.route_of(key, self.view)
            for addr, idents in self.result_words:
                if ident is None or ident[2] == 0 or ident not in idents:
                    continue
                data, check = self.view.word(MEM_ROUTE_RESULT, addr)
                if secded.decode(data, check, mem_data_bits(MEM_ROUTE_RESULT))[3]:
                    result = Result(tag=key.tag & 0xFFFF, flow_hash=flow_hash(key), status=RES_LOOKUP_ERROR)
                    return [Expectation(result, note=f"planted error in route result word {addr}")]
        return super().candidates(key, key_num)


async def setup(dut, seed, **model_options):
    """Reset, init, the watching model and next hops 1 to NEXT_HOPS."""
    env = UaruEnv(dut, seed=seed, **model_options)
    await env.start()
    model = WordWatchModel(env.size, **env.model_options)
    env.model = model
    env.sb.model = model
    loader = TableLoader(env)
    await loader.next_hops({index: random_next_hop(env.rng) for index in range(1, NEXT_HOPS + 1)})
    return env, loader


async def finish(env):
    await check_counters(env)
    env.finish()


# LOCATING WORDS
async def result_word_of(env, route):
    """(address, lane) of the route's result in the route result memory, from the trie
    word that holds the route. The lane is read back and must hold the route's result."""
    level = (route.length + STRIDE - 1) // STRIDE
    node = await find_trie_node(env, route.vrf, route.family, route.prefix, level)
    fields = node_fields(node.data)
    relative = route.length - STRIDE * (level - 1)
    chunk = stride_value(route.family, route.prefix, level)
    index = internal_bit(relative, chunk >> (STRIDE - relative))
    assert (fields["int_bitmap"] >> index) & 1, f"trie node of {route.ident()} lacks its internal bit {index}"
    rank = bin(fields["int_bitmap"] & ((1 << index) - 1)).count("1")
    addr = fields["result_base"] + rank // 4
    lane = rank % 4
    word = await read_word(env, MEM_ROUTE_RESULT, addr)
    stored = (word.data >> (RESULT_BITS * lane)) & ((1 << RESULT_BITS) - 1)
    want = (route.kind << 16) | route.index
    assert stored == want, f"result word {addr} lane {lane} holds {stored:#x}, route {route.ident()} has {want:#x}"
    return addr, word


def in_region(key, vrf, family, prefix, length):
    width = ADDR_BITS[family]
    if key.vrf != vrf or key.family != family or key.ingress_class != 0:
        return False
    return (key.lookup_addr() >> (width - length)) == (prefix >> (width - length))


def count_keys(env, first, last, predicate):
    """Checked keys numbered first to last - 1 that satisfy predicate(key)."""
    return sum(
        1
        for record in env.sb.records
        if record.key is not None and record.checked and first <= record.number < last and predicate(record.key)
    )


def matched_route(env, key):
    """(vrf, family, length, prefix) of the key's longest match in the current table."""
    return env.model.route_of(key, env.model.head)


async def irq_clear(env):
    assert await env.csr_write(CSR_IRQ_STATUS, 0xF) == 0
    assert await env.csr_write(CSR_CONTROL, 1) == 0
    status = await env.csr_read(CSR_ERRLOG_STATUS)
    assert status == 0, f"ERRLOG_STATUS {status:#x} after ERRLOG_CLEAR"
    irq_status = await env.csr_read(CSR_IRQ_STATUS)
    assert irq_status == 0, f"IRQ_STATUS {irq_status:#x} after W1C of every bit"
    await env.clocks(2)
    assert int(env.dut.irq.value) == 0, "irq high with IRQ_STATUS clear"


# SINGLE-BIT ERRORS
def error_table(vrf):
    """/16 routes sharing one level-3 node, /24 routes below one of them, and an ECMP route."""
    routes = [Route(vrf, FAMILY_IPV4, 16, ipv4(10, 16 + n, 0, 0), KIND_NEXT_HOP, 1 + n) for n in range(6)]
    routes += [Route(vrf, FAMILY_IPV4, 24, ipv4(10, 16, third, 0), KIND_NEXT_HOP, 20 + third) for third in range(4)]
    routes.append(Route(vrf, FAMILY_IPV4, 16, ipv4(10, 40, 0, 0), KIND_ECMP, 3))
    routes.append(Route(vrf, FAMILY_IPV4, 8, ipv4(10, 0, 0, 0), KIND_NEXT_HOP, 30))
    return routes


async def load_error_table(env, loader, vrf):
    members = [40 + n for n in range(8)]
    base = 16
    commands = [ecmp_member(base + n, member) for n, member in enumerate(members)]
    commands.append(ecmp_group(3, base, len(members)))
    await loader.run(commands)
    routes = error_table(vrf)
    await loader.routes(routes)
    return routes, base, len(members)


async def planted_phase(env, traffic_cycles, mem, addr, data, width, bit, tag):
    """Plant a single-bit error at data bit bit of a correctly encoded word under traffic,
    leave it for traffic_cycles, repair it, and return (plant commit, repair commit,
    syndrome)."""
    check = secded.encode(data, width)
    bad = data ^ (1 << bit)
    decoded = secded.decode(bad, check, width)
    assert decoded[2] == 1 and decoded[0] == data, "the planted word is not a correctable single-bit error"
    planted = await write_word(env, mem, addr, bad, check=check, encode=False, tag=tag)
    assert planted.status == ST_OK, f"MEM_WRITE of memory {mem} word {addr} completed {planted.status_name}"
    await env.clocks(traffic_cycles)
    repaired = await write_word(env, mem, addr, data, encode=True, tag=tag + 1)
    assert repaired.status == ST_OK, f"repair of memory {mem} word {addr} completed {repaired.status_name}"
    return planted.commit_point, repaired.commit_point, spec_syndrome(bad, check, width)


async def check_corrected(env, name, mem, addr, syndrome, reads, corrected_before):
    """Counter, log, IRQ_STATUS and irq after one planted single-bit error."""
    corrected = await env.csr_read(CSR_ECC_CORRECTED)
    uncorrectable = await env.csr_read(CSR_ECC_UNCORRECTABLE)
    grown = corrected - corrected_before
    env.log.info("%s: %d keys read the planted word, ECC_CORRECTED grew by %d", name, reads, grown)
    assert reads > 50, f"{name}: only {reads} keys read the planted word"
    assert grown == reads, f"{name}: ECC_CORRECTED grew by {grown}, {reads} keys read the planted word"
    assert uncorrectable == 0, f"{name}: ECC_UNCORRECTABLE {uncorrectable} with only single-bit errors planted"
    status, head = await errlog_head(env)
    env.log.info("%s: ERRLOG_STATUS %#x, head %s", name, status, head)
    assert status & 0xFF == 0, f"{name}: {status & 0xFF} uncorrectable log entries"
    assert (status >> 8) & 0xFF == 1, f"{name}: {(status >> 8) & 0xFF} corrected log entries, expected 1"
    assert not (status >> 16) & 3, f"{name}: overflow flags in ERRLOG_STATUS {status:#x}"
    assert (head["mem"], head["addr"], head["uncorrectable"], head["source"]) == (mem, addr, 0, 0), (
        f"{name}: head entry {head}, expected memory {mem} word {addr}, corrected, found by keys"
    )
    assert head["repeat"] >= 1, f"{name}: repeat count {head['repeat']}"
    assert head["repeat"] == min(reads, REPEAT_MAX), f"{name}: repeat count {head['repeat']} for {reads} reads"
    assert head["syndrome"] == syndrome, f"{name}: syndrome {head['syndrome']:#x}, expected {syndrome:#x}"
    irq_status = await env.csr_read(CSR_IRQ_STATUS)
    assert irq_status & 0x7 == IRQ_CORRECTED, f"{name}: IRQ_STATUS {irq_status:#x}, expected bit 0 alone"
    await env.clocks(2)
    assert int(env.dut.irq.value) == 1, f"{name}: irq low with IRQ_STATUS bit 0 set and enabled"
    return corrected


@cocotb.test()
async def gap_single_bit_errors(dut):
    """Single-bit errors in a hot trie node, a route result word and an ECMP member word."""
    env, loader = await setup(dut, seed=301)
    vrf = 7
    routes, slot_base, slot_count = await load_error_table(env, loader, vrf)
    assert await env.csr_write(CSR_IRQ_ENABLE, IRQ_CORRECTED) == 0
    await irq_clear(env)
    regions = [(vrf, FAMILY_IPV4, route.prefix, route.length) for route in routes if route.length >= 16]
    regions += [(vrf, FAMILY_IPV4, ipv4(10, 16, 0, 0), 12)] * 2
    traffic = Traffic(env, AimedKeys(env.rng, regions, vrfs=[vrf])).start()
    await env.clocks(200)
    corrected = await env.csr_read(CSR_ECC_CORRECTED)
    assert corrected == 0, f"ECC_CORRECTED {corrected} before any error was planted"

    # Trie node of 10.16.0.0/12
    level = 3
    node = await find_trie_node(env, vrf, FAMILY_IPV4, ipv4(10, 16, 0, 0), level)
    width = mem_data_bits(node.mem)
    assert node.check == secded.encode(node.data, width), "stored check bits of the level-3 node differ from SECDED"
    bit = odd_weight_bit(node.data, 1, 126)
    first, last, syndrome = await planted_phase(env, 1_500, node.mem, node.addr, node.data, width, bit, 0x100)
    await traffic.stop()
    reads = count_keys(env, first, last, lambda key: in_region(key, vrf, FAMILY_IPV4, ipv4(10, 16, 0, 0), 12))
    corrected = await check_corrected(env, "trie node", node.mem, node.addr, syndrome, reads, corrected)
    await irq_clear(env)

    # Route result word of 10.16/16 to 10.19/16
    addr, word = await result_word_of(env, routes[0])
    shared = [route for route in routes if route.length == 16 and route.kind == KIND_NEXT_HOP and route.index <= 4]
    traffic = Traffic(env, AimedKeys(env.rng, regions, vrfs=[vrf])).start()
    width = mem_data_bits(MEM_ROUTE_RESULT)
    bit = odd_weight_bit(word.data, 0, 15)
    first, last, syndrome = await planted_phase(env, 1_500, MEM_ROUTE_RESULT, addr, word.data, width, bit, 0x110)
    await traffic.stop()
    idents = {route.ident() for route in shared}
    reads = count_keys(env, first, last, lambda key: matched_route(env, key) in idents)
    corrected = await check_corrected(env, "route result word", MEM_ROUTE_RESULT, addr, syndrome, reads, corrected)
    await irq_clear(env)

    # ECMP member slot
    ecmp_route = [route for route in routes if route.kind == KIND_ECMP][0]
    slot = slot_base + 5
    member = await read_word(env, MEM_ECMP_MEMBER, slot)
    width = mem_data_bits(MEM_ECMP_MEMBER)
    traffic = Traffic(env, AimedKeys(env.rng, [(vrf, FAMILY_IPV4, ecmp_route.prefix, 16)], vrfs=[vrf])).start()
    bit = odd_weight_bit(member.data, 0, 15)
    first, last, syndrome = await planted_phase(env, 1_500, MEM_ECMP_MEMBER, slot, member.data, width, bit, 0x120)
    await traffic.stop()

    def reads_slot(key):
        if matched_route(env, key) != ecmp_route.ident():
            return False
        return slot_base + (((flow_hash(key) & 0xFFFF) * slot_count) >> 16) == slot

    reads = count_keys(env, first, last, reads_slot)
    await check_corrected(env, "ECMP member word", MEM_ECMP_MEMBER, slot, syndrome, reads, corrected)
    await irq_clear(env)
    await finish(env)


# DOUBLE-BIT ERROR IN A ROUTE RESULT WORD
@cocotb.test()
async def gap_double_bit_result_word(dut):
    """Uncorrectable route result word: LOOKUP_ERROR for its routes, ECC_ERROR for a
    ROUTE_MOD that reads it, and a repair by MEM_WRITE with encode set."""
    env, loader = await setup(dut, seed=302, allow_ecc_error=True)
    model = env.model
    vrf = 7
    routes, _, _ = await load_error_table(env, loader, vrf)
    addr, word = await result_word_of(env, routes[0])
    shared = [route for route in routes if route.length == 16 and route.kind == KIND_NEXT_HOP and route.index <= 4]
    for route in shared:
        await result_word_of(env, route)
    model.watch_result_word(addr, shared)
    assert await env.csr_write(CSR_IRQ_ENABLE, IRQ_UNCORRECTABLE) == 0
    await irq_clear(env)

    regions = [(vrf, FAMILY_IPV4, route.prefix, route.length) for route in routes if route.length >= 16]
    traffic = Traffic(env, AimedKeys(env.rng, regions, vrfs=[vrf])).start()
    await env.clocks(200)
    uncorrectable_before = await env.csr_read(CSR_ECC_UNCORRECTABLE)

    # Plant
    width = mem_data_bits(MEM_ROUTE_RESULT)
    check = secded.encode(word.data, width)
    bad = word.data ^ (1 << 3) ^ (1 << 40)
    assert secded.decode(bad, check, width)[3] == 1
    planted = await write_word(env, MEM_ROUTE_RESULT, addr, bad, check=check, encode=False, tag=0x200)
    assert planted.status == ST_OK
    await env.clocks(800)

    # ROUTE_MOD that must read the word
    target = shared[1]
    completion = await env.command(route_mod(vrf, FAMILY_IPV4, 16, target.prefix, index=50, tag=0x201))
    assert completion.status == ST_ECC_ERROR, f"ROUTE_MOD through the planted word completed {completion.status_name}"
    await env.clocks(800)

    # Repair
    repaired = await write_word(env, MEM_ROUTE_RESULT, addr, word.data, encode=True, tag=0x202)
    assert repaired.status == ST_OK
    await env.clocks(800)
    await traffic.stop()

    idents = {route.ident() for route in shared}
    poisoned = (planted.commit_point, repaired.commit_point)
    errors = count_keys(env, *poisoned, lambda key: matched_route(env, key) in idents)
    error_results = sum(
        1 for record in env.sb.records if record.checked and record.result.status == RES_LOOKUP_ERROR
    )
    unaffected = count_keys(env, *poisoned, lambda key: matched_route(env, key) not in idents)
    after = count_keys(env, repaired.commit_point, env.sb.keys_accepted, lambda key: matched_route(env, key) in idents)
    env.log.info(
        "double-bit: %d keys read the planted word (%d LOOKUP_ERROR results), %d other keys meanwhile, %d after repair",
        errors,
        error_results,
        unaffected,
        after,
    )
    assert errors > 50 and unaffected > 50 and after > 50, "too few keys in one of the three groups"
    assert error_results == errors, f"{error_results} LOOKUP_ERROR results, {errors} keys read the planted word"

    uncorrectable = await env.csr_read(CSR_ECC_UNCORRECTABLE) - uncorrectable_before
    assert uncorrectable >= errors + 1, (
        f"ECC_UNCORRECTABLE grew by {uncorrectable}, keys and the ROUTE_MOD read the word {errors + 1} times"
    )
    status, head = await errlog_head(env)
    env.log.info("double-bit: ERRLOG_STATUS %#x, head %s", status, head)
    assert status & 0xFF == 1, f"{status & 0xFF} uncorrectable log entries, expected 1"
    assert (head["mem"], head["addr"], head["uncorrectable"]) == (MEM_ROUTE_RESULT, addr, 1), f"head {head}"
    assert head["repeat"] >= errors + 1, f"repeat count {head['repeat']}, {errors + 1} reads"
    want = spec_syndrome(bad, check, width)
    assert head["syndrome"] == want, f"syndrome {head['syndrome']:#x}, expected {want:#x}"
    irq_status = await env.csr_read(CSR_IRQ_STATUS)
    assert irq_status & IRQ_UNCORRECTABLE, f"IRQ_STATUS {irq_status:#x}"
    assert int(dut.irq.value) == 1, "irq low with IRQ_STATUS bit 1 set and enabled"
    assert await env.csr_write(CSR_ERRLOG_POP, 1) == 0
    status = await env.csr_read(CSR_ERRLOG_STATUS)
    assert status & 0xFF == 0, f"ERRLOG_STATUS {status:#x} after popping the one uncorrectable entry"

    # Repaired word and the unchanged route
    clean = await read_word(env, MEM_ROUTE_RESULT, addr, tag=0x203)
    assert not clean.syndrome and clean.data == word.data, "repaired word differs from the word before the plant"
    completion = await env.command(route_mod(vrf, FAMILY_IPV4, 16, target.prefix, index=51, tag=0x204))
    assert completion.status == ST_OK, f"ROUTE_MOD after repair completed {completion.status_name}"
    traffic = Traffic(env, AimedKeys(env.rng, regions, vrfs=[vrf])).start()
    await env.clocks(400)
    await traffic.stop()
    await irq_clear(env)
    await finish(env)


# IPV6 UNDER TRAFFIC
IPV6_BASES = [0x2001_0DB8 << 96, 0x2A00_1450 << 96]


def ipv6_routes(rng, vrfs, count):
    """count distinct IPv6 routes: one of every length 1 to 64, the rest random lengths,
    mostly under two /32 aggregates so that paths share nodes."""
    lengths = list(range(1, 65)) + [rng.randint(1, 64) for _ in range(count - 64)]
    rng.shuffle(lengths)
    seen = set()
    routes = []
    for length in lengths:
        while True:
            value = rng.getrandbits(128)
            if length > 32 and rng.random() < 0.8:
                value = rng.choice(IPV6_BASES) | (value & ((1 << 96) - 1))
            prefix = (value >> (128 - length)) << (128 - length)
            vrf = rng.choice(vrfs)
            if (vrf, length, prefix) not in seen:
                break
        seen.add((vrf, length, prefix))
        routes.append(Route(vrf, FAMILY_IPV6, length, prefix, KIND_NEXT_HOP, rng.randint(1, NEXT_HOPS)))
    return routes


class Ipv6Keys:
    """IPv6 keys into the routes, some random in the same VRFs."""

    def __init__(self, rng, routes, vrfs):
        self.rng = rng
        self.routes = routes
        self.vrfs = vrfs
        self.tag = 0

    def __call__(self):
        rng = self.rng
        if rng.random() < 0.85:
            route = rng.choice(self.routes)
            low = 128 - route.length
            vrf, address = route.vrf, route.prefix | rng.getrandbits(low)
        else:
            vrf, address = rng.choice(self.vrfs), rng.getrandbits(128)
        key = key_to(self.tag, vrf, FAMILY_IPV6, address, rng)
        self.tag += 1
        return key


@cocotb.test()
async def gap_ipv6_traffic(dut):
    """100 IPv6 routes of /1 to /64 in two VRFs, inserted and deleted at full key rate."""
    env, loader = await setup(dut, seed=303)
    vrfs = [2, 9]
    routes = ipv6_routes(env.rng, vrfs, 100)
    initial, later = routes[:60], routes[60:]
    await loader.routes(initial)
    traffic = Traffic(env, Ipv6Keys(env.rng, routes, vrfs)).start()
    await env.clocks(200)
    window = env.start_window()
    first_key = env.sb.keys_accepted

    present = list(initial)
    absent = list(later)
    commands = 0
    for round_number in range(10):
        batch = []
        for _ in range(env.rng.randint(2, 6)):
            if absent and (not present or env.rng.random() < 0.6):
                route = absent.pop(env.rng.randrange(len(absent)))
                present.append(route)
                batch.append(route.add())
            else:
                route = present.pop(env.rng.randrange(len(present)))
                absent.append(route)
                batch.append(route_del(route.vrf, route.family, route.length, route.prefix))
        for position, command in enumerate(batch):
            command.tag = 0x300 + 8 * round_number + position
        records = await env.run_commands(batch)
        for record in records:
            assert record.completion.status == ST_OK, f"{record.command} completed {record.completion.status_name}"
        commands += len(batch)
        await env.clocks(env.rng.randint(0, 80))

    # The rest of the routes go in, every one at once
    batch = [route.add(tag=0x380 + n) for n, route in enumerate(absent)]
    records = await env.run_commands(batch)
    for record in records:
        assert record.completion.status == ST_OK, f"{record.command} completed {record.completion.status_name}"
    commands += len(batch)
    await env.clocks(300)
    env.stop_window()
    await traffic.stop()

    ipv6_checked = count_keys(env, first_key, env.sb.keys_accepted, lambda key: key.family == FAMILY_IPV6)
    lengths = {
        record.result.match_len
        for record in env.sb.records
        if record.checked and record.number >= first_key and record.result.status == RES_FORWARD
    }
    worst = window.min_accepts(8)
    env.log.info(
        "IPv6: %d route commands, %d IPv6 keys checked, %d match lengths seen, fewest keys in 8 clocks %s",
        commands,
        ipv6_checked,
        len(lengths),
        worst,
    )
    assert commands >= 40, f"only {commands} route commands ran under traffic"
    assert ipv6_checked > 3000, f"only {ipv6_checked} IPv6 keys were checked while routes changed"
    assert len(lengths) >= 40, f"only {len(lengths)} prefix lengths matched"
    assert worst is not None and worst >= 7, f"{worst} keys accepted in 8 clocks while commands ran, need 7"
    await finish(env)


# RESET WITH A CSR WRITE IN FLIGHT
async def first_of(env, coroutine, limit, what):
    """Result of coroutine, failing after limit clock cycles."""
    task = cocotb.start_soon(coroutine)
    for _ in range(limit):
        if task.done():
            return task.result()
        await RisingEdge(env.dut.clk)
    if task.done():
        return task.result()
    task.cancel()
    raise AssertionError(f"watchdog: {what} not seen within {limit} cycles")


class CsrWatch:
    """Per rising edge record of the CSR write channels."""

    def __init__(self, dut):
        self.dut = dut
        self.samples = []
        self.running = True

    async def run(self):
        dut = self.dut
        while self.running:
            await RisingEdge(dut.clk)
            await ReadOnly()
            self.samples.append(
                {
                    name: str(getattr(dut, f"s_csr_axil_{name}").value) == "1"
                    for name in ("awvalid", "awready", "wvalid", "wready", "bvalid")
                }
            )


@cocotb.test()
async def gap_reset_csr_write(dut):
    """Reset asserted while a CSR write waits for its response: the register reads its
    reset value, and a read presented in the first cycle after reset is served."""
    env = UaruEnv(dut, seed=304)
    await env.start()
    watch = CsrWatch(dut)
    cocotb.start_soon(watch.run())
    cases = [
        (CSR_IRQ_ENABLE, 0xF, 0),
        (CSR_MOVE_LIMIT, 0x3, 8),
        (CSR_PROFILE_BASE + 4 * 5, 0x1A5, PROFILE_RESET),
    ]
    in_flight = 0
    accepted_unanswered = 0
    for delay in range(4):
        for address, value, reset_value in cases:
            await RisingEdge(dut.clk)
            start = len(watch.samples)
            write = cocotb.start_soon(env.csr.write(address, value.to_bytes(4, "little")))
            for _ in range(delay + 1):
                await RisingEdge(dut.clk)
            await ReadOnly()
            await Timer(600, "ps")
            seen = watch.samples[start:]
            presented = any(sample["awvalid"] and sample["wvalid"] for sample in seen)
            answered = any(sample["bvalid"] for sample in seen) or str(dut.s_csr_axil_bvalid.value) == "1"
            # A sample shows the values after its edge, so a handshake it shows happens at
            # the next edge, and the last one falls after the reset.
            aw_taken = any(sample["awvalid"] and sample["awready"] for sample in seen[:-1])
            w_taken = any(sample["wvalid"] and sample["wready"] for sample in seen[:-1])
            dut.rst_n.value = 0
            env.in_reset = True
            if presented and not answered:
                in_flight += 1
                if aw_taken and w_taken:
                    accepted_unanswered += 1
            await env.clocks(3)
            await write

            # A read presented in the first cycle after reset, driven on the pins because the
            # master's channels restart only at the clock edge after the release.
            await RisingEdge(dut.clk)
            env.new_scoreboard()
            dut.s_csr_axil_araddr.value = address
            dut.s_csr_axil_arprot.value = 0
            dut.s_csr_axil_arvalid.value = 1
            dut.rst_n.value = 1
            env.in_reset = False
            accepted = None
            for cycle in range(1, 9):
                await FallingEdge(dut.clk)
                if str(dut.s_csr_axil_arready.value) == "1":
                    accepted = cycle
                    break
            await RisingEdge(dut.clk)
            dut.s_csr_axil_arvalid.value = 0
            assert accepted is not None, f"read of {address:#05x} presented at reset release not accepted in 8 cycles"
            response = await first_of(env, env.csr.read_if.r_channel.recv(), 16, "read response after reset")
            got = int(response.rdata)
            env.log.info(
                "reset %d cycles after the write started (aw and w %s, answered %s): %#05x reads %#x, "
                "read presented at release accepted at clock edge %d",
                delay + 1,
                "taken" if aw_taken and w_taken else ("presented" if presented else "not presented"),
                answered,
                address,
                got,
                accepted,
            )
            assert int(response.rresp) == 0, f"read of {address:#05x} after reset answered {response.rresp}"
            assert got == reset_value, f"{address:#05x} reads {got:#x} after reset, reset value {reset_value:#x}"
            assert accepted <= 4, f"read presented at reset release accepted at clock edge {accepted}, limit 4"
            readback = await env.csr_read(address)
            assert readback == reset_value, f"{address:#05x} reads {readback:#x} through the master after reset"
            assert await env.csr_write(address, value) == 0
            readback = await env.csr_read(address)
            assert readback == value, f"{address:#05x} reads {readback:#x} after writing {value:#x} following reset"
    watch.running = False
    env.log.info("%d writes in flight at reset, %d of them accepted and unanswered", in_flight, accepted_unanswered)
    assert in_flight >= 4 and accepted_unanswered >= 1, "no reset met a write that was presented and not answered"
    await env.wait_init()
    env.finish()


# KEY READY INDEPENDENCE
@cocotb.test()
async def gap_key_ready_independent(dut):
    """s_key_axis_tready must not follow tvalid or m_result_axis_tready within a cycle."""
    env, loader = await setup(dut, seed=305)
    vrf = 0
    base = [Route(vrf, FAMILY_IPV4, 16, ipv4(10, second, 0, 0), KIND_NEXT_HOP, 1 + second) for second in range(8)]
    await loader.routes(base)
    rng = env.rng
    maker = AimedKeys(rng, [(vrf, FAMILY_IPV4, ipv4(10, 0, 0, 0), 12)])
    stats = {"cycles": 0, "ready_low": 0, "valid_low": 0, "held": 0, "mismatch": []}
    running = [True]

    async def key_gaps():
        """Random tvalid: a burst of keys whenever the source has run dry, after a gap."""
        while running[0]:
            if not env.sb.sent_keys:
                await env.clocks(rng.randint(0, 12))
                env.send_keys([maker() for _ in range(rng.randint(1, 24))])
            await env.clocks(1)

    async def probe():
        key_valid = dut.s_key_axis_tvalid
        key_data = dut.s_key_axis_tdata
        result_ready = dut.m_result_axis_tready
        cmd_valid = dut.s_cmd_axis_tvalid
        key_ready = dut.s_key_axis_tready
        while running[0]:
            await FallingEdge(dut.clk)
            if not running[0]:
                break
            before = str(key_ready.value)
            valid, ready, command, data = key_valid.value, result_ready.value, cmd_valid.value, key_data.value
            key_valid.value = 1 - int(valid)
            result_ready.value = 1 - int(ready)
            cmd_valid.value = 1 - int(command)
            key_data.value = rng.getrandbits(512)
            await Timer(1, "ps")
            toggled = str(key_ready.value)
            applied = int(key_valid.value) != int(valid) and int(result_ready.value) != int(ready)
            assert applied, "input toggle not applied"
            key_valid.value = valid
            result_ready.value = ready
            cmd_valid.value = command
            key_data.value = data
            await Timer(1, "ps")
            restored = str(key_ready.value)
            stats["cycles"] += 1
            stats["ready_low"] += before == "0"
            stats["valid_low"] += str(valid) == "0"
            stats["held"] += before == "0" and str(valid) == "1"
            if not before == toggled == restored:
                stats["mismatch"].append((env.cycle, before, toggled, restored, str(valid), str(ready)))

    env.set_result_backpressure(ready_bursts(rng, 0.3, 150, 150))
    cocotb.start_soon(key_gaps())
    probe_task = cocotb.start_soon(probe())
    for round_number in range(12):
        second = rng.randint(0, 15)
        length = rng.choice([20, 24])
        prefix = ipv4(10, second, rng.getrandbits(8), 0) >> (32 - length) << (32 - length)
        if env.model.route_present(vrf, FAMILY_IPV4, length, prefix):
            command = route_del(vrf, FAMILY_IPV4, length, prefix, tag=0x500 + round_number)
        else:
            index = rng.randint(1, NEXT_HOPS)
            command = route_add(vrf, FAMILY_IPV4, length, prefix, index=index, tag=0x500 + round_number)
        assert (await env.command(command)).status == ST_OK
        await env.clocks(rng.randint(20, 200))
    running[0] = False
    await probe_task
    env.set_result_backpressure(None)
    await env.drain()

    env.log.info(
        "key ready: %d cycles probed, tready low in %d (%d with a key waiting), tvalid low in %d, "
        "%d cycles where tready followed an input",
        stats["cycles"],
        stats["ready_low"],
        stats["held"],
        stats["valid_low"],
        len(stats["mismatch"]),
    )
    assert not stats["mismatch"], f"tready changed with the inputs in the same cycle, first {stats['mismatch'][0]}"
    assert stats["cycles"] > 2000 and stats["held"] > 50 and stats["valid_low"] > 200, f"weak coverage: {stats}"
    assert env.sb.latency_stalled > 0, "the result port never stalled a key"
    await finish(env)


# MEM_READ SYNDROME
@cocotb.test()
async def gap_mem_read_syndrome(dut):
    """MEM_READ of planted single-bit errors at codeword positions of odd and even weight
    and of a double-bit error: stored word, syndrome and flags as specified."""
    env, loader = await setup(dut, seed=306)
    width = mem_data_bits(MEM_NEXT_HOP)
    cases = [(5, (0,)), (6, (3,)), (7, (10,)), (8, (0, 3)), (9, (3, 10))]
    for number, (index, flipped) in enumerate(cases):
        word = await read_word(env, MEM_NEXT_HOP, index, tag=0x600 + 4 * number)
        check = secded.encode(word.data, width)
        assert word.check == check, f"next hop {index} stored check {word.check:#x}, SECDED gives {check:#x}"
        bad = word.data
        for bit in flipped:
            bad ^= 1 << bit
        planted = await write_word(env, MEM_NEXT_HOP, index, bad, check=check, encode=False, tag=0x601 + 4 * number)
        assert planted.status == ST_OK
        read = await read_word(env, MEM_NEXT_HOP, index, tag=0x602 + 4 * number)
        want = spec_syndrome(bad, check, width)
        single = len(flipped) == 1
        positions = [data_position(bit) for bit in flipped]
        env.log.info(
            "MEM_READ of next hop %d with data bits %s flipped (positions %s): syndrome %#x corrected %d "
            "uncorrectable %d, specified %#x",
            index,
            flipped,
            positions,
            read.syndrome,
            read.corrected,
            read.uncorrectable,
            want,
        )
        assert (read.data, read.check) == (bad, check), "MEM_READ does not return the stored codeword"
        assert read.syndrome == want, f"syndrome {read.syndrome:#x}, specified {want:#x}"
        assert (read.corrected, read.uncorrectable) == (int(single), int(not single)), "error flags"
        repaired = await write_word(env, MEM_NEXT_HOP, index, word.data, encode=True, tag=0x603 + 4 * number)
        assert repaired.status == ST_OK
    await finish(env)
