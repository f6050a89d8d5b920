"""Top-level cases for the scrubber, MEM_INJECT and memory faults on every built table memory."""

import cocotb

from builder import Route, TableLoader, random_next_hop
from cocotb_top_gaps import WordWatchModel, irq_clear, result_word_of, spec_syndrome
from env import UaruEnv
from review_support import (
    AimedKeys,
    Traffic,
    check_counters,
    errlog_entry,
    errlog_head,
    find_trie_node,
    ipv4,
    read_word,
    write_word,
)
from uaru_model import ecmp_group, ecmp_member, mem_inject, nh_write, route_add, route_del, route_mod, secded
from uaru_model.consts import (
    ALL_UNITS,
    CSR_BUBBLES,
    CSR_CONTROL,
    CSR_ECC_CORRECTED,
    CSR_ECC_UNCORRECTABLE,
    CSR_ERRLOG_ENTRY0,
    CSR_ERRLOG_ENTRY1,
    CSR_ERRLOG_POP,
    CSR_ERRLOG_STATUS,
    CSR_SCRUB_CONTROL,
    CSR_SCRUB_INTERVAL,
    CSR_SCRUB_PASSES,
    CSR_SCRUB_POSITION,
    CSR_SCRUB_TIMER,
    FAMILY_IPV4,
    FAMILY_IPV6,
    KIND_ECMP,
    KIND_NEXT_HOP,
    LATENCY,
    MEM_ECMP_GROUP,
    MEM_ECMP_MEMBER,
    MEM_NEXT_HOP,
    MEM_ROUTE_RESULT,
    MEM_TRIE_ROOT,
    NUM_BUILT_MEMS,
    NUM_MEMS,
    RES_LOOKUP_ERROR,
    ST_ECC_ERROR,
    ST_NOT_FOUND,
    ST_OK,
    mem_data_bits,
    mem_depth,
)

VRF = 5
NEXT_HOPS = 64
SLOT_BASE = 16
SLOT_COUNT = 8
GROUP = 3
IPV6_PREFIX = 0x2001_0DB8_1234_5678 << 64
IPV4_PREFIX = ipv4(10, 40, 0, 0)
SOURCE_LOOKUP, SOURCE_COMMAND, SOURCE_SCRUB = 0, 1, 2
REPEAT_MAX = 0x7FFF


# TABLE AND WORDS
class Table:
    """An IPv6 /64 route whose path crosses every trie level and an IPv4 /16 route to an
    ECMP group, so that keys read one word of every built memory."""

    def __init__(self):
        self.route6 = Route(VRF, FAMILY_IPV6, 64, IPV6_PREFIX, KIND_NEXT_HOP, 10)
        self.route4 = Route(VRF, FAMILY_IPV4, 16, IPV4_PREFIX, KIND_ECMP, GROUP)
        self.regions = [(VRF, FAMILY_IPV6, IPV6_PREFIX, 64), (VRF, FAMILY_IPV4, IPV4_PREFIX, 16)]
        self.words = []  # (mem, addr, prefix length of the keys that read it, family, prefix)

    async def load(self, env):
        loader = TableLoader(env)
        await loader.next_hops({index: random_next_hop(env.rng) for index in range(1, NEXT_HOPS + 1)})
        commands = [ecmp_member(SLOT_BASE + n, 40 + n) for n in range(SLOT_COUNT)]
        commands.append(ecmp_group(GROUP, SLOT_BASE, SLOT_COUNT))
        await loader.run(commands)
        await loader.routes([self.route6, self.route4])

    async def locate(self, env):
        """One word of every built memory on the keys' paths."""
        words = [(MEM_TRIE_ROOT, (FAMILY_IPV6 << 8) | VRF, 0, FAMILY_IPV6, IPV6_PREFIX)]
        for level in range(2, 12):
            node = await find_trie_node(env, VRF, FAMILY_IPV6, IPV6_PREFIX, level)
            words.append((node.mem, node.addr, 6 * (level - 1), FAMILY_IPV6, IPV6_PREFIX))
        addr, _ = await result_word_of(env, self.route6)
        words.append((MEM_ROUTE_RESULT, addr, 64, FAMILY_IPV6, IPV6_PREFIX))
        words.append((MEM_NEXT_HOP, self.route6.index, 64, FAMILY_IPV6, IPV6_PREFIX))
        words.append((MEM_ECMP_GROUP, GROUP, 16, FAMILY_IPV4, IPV4_PREFIX))
        words.append((MEM_ECMP_MEMBER, SLOT_BASE + 1, 16, FAMILY_IPV4, IPV4_PREFIX))
        assert sorted(mem for mem, *_ in words) == list(range(NUM_BUILT_MEMS))
        self.words = words
        return words

    def traffic(self, env, regions=None):
        return Traffic(env, AimedKeys(env.rng, regions or self.regions, vrfs=[VRF])).start()


async def setup(dut, seed, **model_options):
    env = UaruEnv(dut, seed=seed, **model_options)
    await env.start()
    model = WordWatchModel(env.size, **env.model_options)
    env.model = model
    env.sb.model = model
    table = Table()
    await table.load(env)
    await table.locate(env)
    return env, table


def code_bits(mem):
    width = mem_data_bits(mem)
    return width + secded.check_bits(width)


def flipped(word, bits):
    """(data, check) of a MEM_READ word with codeword bits flipped as MEM_INJECT numbers them."""
    data, check = word.data, word.check
    for bit in bits:
        if bit < word.width:
            data ^= 1 << bit
        else:
            check ^= 1 << (bit - word.width)
    return data, check


async def inject(env, mem, addr, bits, tag):
    completion = await env.command(mem_inject(mem, addr, *bits, tag=tag))
    assert completion.status == ST_OK, f"MEM_INJECT of memory {mem} word {addr} completed {completion.status_name}"
    return completion


async def scrub_on(env, interval=1, timer=0):
    assert await env.csr_write(CSR_SCRUB_INTERVAL, interval) == 0
    assert await env.csr_write(CSR_SCRUB_TIMER, timer) == 0
    assert await env.csr_write(CSR_SCRUB_CONTROL, 1) == 0


def walk_index(size, position):
    """Place of a SCRUB_POSITION value in the walk over the built memories."""
    mem, addr = position >> 24, position & 0xFFFFFF
    return sum(mem_depth(size, earlier, ALL_UNITS) for earlier in range(mem)) + addr


def walk_words(size):
    return sum(mem_depth(size, mem, ALL_UNITS) for mem in range(NUM_MEMS))


async def wait_passes(env, passes, limit):
    start = env.cycle
    while await env.csr_read(CSR_SCRUB_PASSES) < passes:
        if env.cycle - start > limit:
            raise AssertionError(f"SCRUB_PASSES below {passes} after {limit} cycles")
        await env.clocks(64)
    return env.cycle - start


async def corrected_log(env, limit=32):
    """Every corrected log entry, popped in order."""
    entries = []
    for _ in range(limit):
        status, head = await errlog_head(env)
        if not (status >> 8) & 0xFF:
            break
        assert status & 0xFF == 0, f"uncorrectable entries in ERRLOG_STATUS {status:#x}"
        entries.append(head)
        assert await env.csr_write(CSR_ERRLOG_POP, 1) == 0
    return entries


# DR-07: SCRUBBING COSTS NO KEY SLOT
@cocotb.test()
async def faults_scrub_line_rate(dut):
    """With the scrubber on, keys offered every clock are all accepted and the scrub makes
    no progress; it progresses once keys stop; a set timer forces one bubble per word."""
    env, table = await setup(dut, seed=601)
    size = env.size
    await scrub_on(env, interval=1)
    start = await env.csr_read(CSR_SCRUB_POSITION)
    await env.clocks(300)
    idle = await env.csr_read(CSR_SCRUB_POSITION)
    assert walk_index(size, idle) > walk_index(size, start), "no scrub progress while idle"

    # keys every clock
    bubbles = await env.csr_read(CSR_BUBBLES)
    traffic = table.traffic(env)
    await env.clocks(200)
    held = await env.csr_read(CSR_SCRUB_POSITION)
    window = env.start_window()
    await env.clocks(3000)
    env.stop_window()
    after = await env.csr_read(CSR_SCRUB_POSITION)
    await traffic.stop()
    env.log.info("scrub on, keys every clock: %d keys in %d clocks, position %#x then %#x",
                 sum(window.accepted), window.cycles, held, after)
    assert sum(window.offered) == window.cycles, "the testbench did not offer a key every clock"
    assert window.rate() == 1.0, f"{window.rate():.4f} keys per clock with the scrubber on"
    assert after == held, "the scrubber progressed with no idle cycle"
    assert await env.csr_read(CSR_BUBBLES) == bubbles, "a bubble took a key slot with SCRUB_TIMER 0"

    # progress once keys stop
    await env.clocks(300)
    moved = await env.csr_read(CSR_SCRUB_POSITION)
    assert walk_index(size, moved) > walk_index(size, after), "no scrub progress after keys stopped"

    # one pass at idle
    passes = await env.csr_read(CSR_SCRUB_PASSES)
    await wait_passes(env, passes + 1, 400_000)
    cycles = await wait_passes(env, passes + 2, 400_000)
    words = walk_words(size)
    env.log.info("one scrub pass at idle, SCRUB_INTERVAL 1: %d words in about %d cycles, %.2f per word",
                 words, cycles, cycles / words)

    # a timer forces one bubble per word, each within its bound
    timer = 100
    assert await env.csr_write(CSR_SCRUB_TIMER, timer) == 0
    bubbles = await env.csr_read(CSR_BUBBLES)
    traffic = table.traffic(env)
    await env.clocks(200)
    first = await env.csr_read(CSR_SCRUB_POSITION)
    forced_first = await env.csr_read(CSR_BUBBLES)
    window = env.start_window()
    await env.clocks(6000)
    env.stop_window()
    last = await env.csr_read(CSR_SCRUB_POSITION)
    forced = await env.csr_read(CSR_BUBBLES) - forced_first
    await traffic.stop()
    scrubbed = (walk_index(size, last) - walk_index(size, first)) % words
    lost = window.cycles - sum(window.accepted)
    env.log.info("SCRUB_TIMER %d, keys every clock: %d words scrubbed, %d forced bubbles, %d of %d slots lost, "
                 "fewest keys in 8 clocks %s", timer, scrubbed, forced, lost, window.cycles, window.min_accepts(8))
    assert forced > 0, "no forced bubble with SCRUB_TIMER set"
    assert abs(forced - scrubbed) <= 2, f"{forced} forced bubbles for {scrubbed} words"
    assert lost <= forced + 2, f"{lost} key slots lost, {forced} forced bubbles"
    bound = timer + 2 + LATENCY + 8
    assert scrubbed >= window.cycles // bound - 1, f"{scrubbed} words in {window.cycles} clocks, bound {bound} per word"
    assert window.min_accepts(8) >= 7
    await env.drain()
    await check_counters(env)
    env.finish()


# SINGLE-BIT ERRORS SCRUBBED
@cocotb.test()
async def faults_scrub_repairs(dut):
    """Single-bit errors planted in one word of every built memory are corrected for every
    key, and one scrub pass writes each back once, after which MEM_READ reads it clean."""
    env, table = await setup(dut, seed=602)
    corrected_before = await env.csr_read(CSR_ECC_CORRECTED)
    planted = []
    for number, (mem, addr, *_rest) in enumerate(table.words):
        word = await read_word(env, mem, addr, tag=0x700 + number)
        assert word.syndrome == 0
        bit = env.rng.randrange(code_bits(mem))
        data, check = flipped(word, [bit])
        completion = await write_word(env, mem, addr, data, check=check, encode=False, tag=0x720 + number)
        assert completion.status == ST_OK
        planted.append((mem, addr, word, spec_syndrome(data, check, word.width)))

    traffic = table.traffic(env)
    await env.clocks(2000)
    await traffic.stop()
    corrected = await env.csr_read(CSR_ECC_CORRECTED) - corrected_before
    assert corrected > 200, f"only {corrected} corrected reads under traffic"
    assert await env.csr_read(CSR_ECC_UNCORRECTABLE) == 0
    await irq_clear(env)

    # one pass writes every planted word back
    before = await env.csr_read(CSR_ECC_CORRECTED)
    passes = await env.csr_read(CSR_SCRUB_PASSES)
    await scrub_on(env, interval=1)
    await wait_passes(env, passes + 2, 800_000)
    assert await env.csr_write(CSR_SCRUB_CONTROL, 0) == 0
    await env.clocks(100)
    grown = await env.csr_read(CSR_ECC_CORRECTED) - before
    entries = await corrected_log(env)
    found = sorted((entry["mem"], entry["addr"], entry["source"], entry["syndrome"]) for entry in entries)
    want = sorted((mem, addr, SOURCE_SCRUB, syndrome) for mem, addr, _, syndrome in planted)
    env.log.info("two scrub passes: %d corrected reads, log %s", grown, found)
    assert grown == len(planted), f"ECC_CORRECTED grew by {grown} over two passes, {len(planted)} words planted"
    assert found == want, f"corrected log {found}, expected one scrub entry per planted word {want}"
    assert all(entry["repeat"] == 1 for entry in entries)
    for number, (mem, addr, word, _) in enumerate(planted):
        env.model.head.scrub(mem, addr)
        clean = await read_word(env, mem, addr, tag=0x740 + number)
        assert clean.syndrome == 0 and (clean.data, clean.check) == (word.data, word.check), (
            f"memory {mem} word {addr} after the scrub: data {clean.data:#x} check {clean.check:#x}")

    traffic = table.traffic(env)
    await env.clocks(800)
    await traffic.stop()
    assert await env.csr_read(CSR_ECC_CORRECTED) == before + grown, "corrected reads after the scrub"
    await check_counters(env)
    env.finish()


# MEM_INJECT, ONE BIT
@cocotb.test()
async def faults_inject_single(dut):
    """MEM_INJECT of one bit in one word of every built memory: MEM_READ shows the flipped
    codeword, every key is corrected, the error is logged once and merged, and a second
    MEM_INJECT of the same bit restores the word."""
    env, table = await setup(dut, seed=603)
    for number, (mem, addr, length, family, prefix) in enumerate(table.words):
        await irq_clear(env)
        before = await env.csr_read(CSR_ECC_CORRECTED)
        word = await read_word(env, mem, addr, tag=0x800 + 4 * number)
        width = word.width
        bit = (width + env.rng.randrange(secded.check_bits(width))) if number % 3 == 0 else env.rng.randrange(width)
        await inject(env, mem, addr, [bit], tag=0x801 + 4 * number)
        stored = await read_word(env, mem, addr, tag=0x802 + 4 * number)
        data, check = flipped(word, [bit])
        assert (stored.data, stored.check) == (data, check), f"memory {mem} word {addr} after MEM_INJECT of bit {bit}"
        assert stored.corrected and not stored.uncorrectable

        traffic = table.traffic(env, [(VRF, family, prefix, max(length, 16 if family == FAMILY_IPV4 else 64))])
        await env.clocks(600)
        await traffic.stop()
        grown = await env.csr_read(CSR_ECC_CORRECTED) - before
        entries = await corrected_log(env)
        env.log.info("memory %d word %d bit %d: %d corrected reads, log %s", mem, addr, bit, grown, entries)
        assert grown > 20, f"memory {mem}: only {grown} corrected reads"
        assert len(entries) == 1, f"memory {mem}: {len(entries)} corrected log entries, expected one merged entry"
        entry = entries[0]
        # the MEM_READ made the entry, and every key's read merged into it
        assert (entry["mem"], entry["addr"], entry["source"]) == (mem, addr, SOURCE_COMMAND), entry
        assert entry["repeat"] == min(grown, REPEAT_MAX), f"memory {mem}: repeat {entry['repeat']} for {grown} reads"

        assert entry["syndrome"] == spec_syndrome(data, check, width)
        await inject(env, mem, addr, [bit], tag=0x803 + 4 * number)
        restored = await read_word(env, mem, addr, tag=0x800 + 4 * number)
        assert restored.syndrome == 0 and (restored.data, restored.check) == (word.data, word.check)
    await check_counters(env)
    env.finish()


# MEM_INJECT, TWO BITS
@cocotb.test()
async def faults_inject_double(dut):
    """Two bits injected in each memory of the key path give LOOKUP_ERROR to every key that
    reads the word and an uncorrectable log entry, never a wrong next hop. A route command
    that reads an uncorrectable node aborts with ECC_ERROR and leaves the table unchanged."""
    env, table = await setup(dut, seed=604, allow_ecc_error=True)
    model = env.model
    for number, (mem, addr, length, family, prefix) in enumerate(table.words):
        await irq_clear(env)
        word = await read_word(env, mem, addr, tag=0x900 + 4 * number)
        bits = env.rng.sample(range(code_bits(mem)), 2)
        if mem <= 10:
            model.watch_node(mem, addr, VRF, family, prefix, length)
        elif mem == MEM_ROUTE_RESULT:
            model.watch_result_word(addr, [table.route6])
        uncorrectable = await env.csr_read(CSR_ECC_UNCORRECTABLE)
        await inject(env, mem, addr, bits, tag=0x901 + 4 * number)
        traffic = table.traffic(env)
        await env.clocks(600)
        await traffic.stop()
        errors = sum(1 for record in env.sb.records if record.checked and record.result is not None
                     and record.result.status == RES_LOOKUP_ERROR)
        grown = await env.csr_read(CSR_ECC_UNCORRECTABLE) - uncorrectable
        status, head = await errlog_head(env)
        env.log.info("memory %d word %d bits %s: %d LOOKUP_ERROR results so far, %d uncorrectable reads, head %s",
                     mem, addr, bits, errors, grown, head)
        assert grown > 20, f"memory {mem}: {grown} uncorrectable reads"
        assert status & 0xFF == 1, f"memory {mem}: ERRLOG_STATUS {status:#x}"
        assert (head["mem"], head["addr"], head["uncorrectable"], head["source"]) == (mem, addr, 1, SOURCE_LOOKUP)
        data, check = flipped(word, bits)
        assert head["syndrome"] == spec_syndrome(data, check, word.width)

        # a route add below a poisoned trie node aborts before its commit
        child = Route(VRF, FAMILY_IPV6, 64, IPV6_PREFIX ^ (1 << 64), KIND_NEXT_HOP, 11)
        if mem <= 10:
            completion = await env.command(child.add(tag=0x902 + 4 * number))
            assert completion.status == ST_ECC_ERROR, f"ROUTE_ADD through poisoned memory {mem}: {completion.status_name}"

        # restore with the same two bits; the aborted route is absent
        await inject(env, mem, addr, bits, tag=0x903 + 4 * number)
        clean = await read_word(env, mem, addr, tag=0x900 + 4 * number)
        assert clean.syndrome == 0 and clean.data == word.data
        if mem <= 10:
            completion = await env.command(route_del(VRF, FAMILY_IPV6, 64, child.prefix, tag=0x902 + 4 * number))
            assert completion.status == ST_NOT_FOUND, f"the aborted ROUTE_ADD left {child.ident()} behind"
    traffic = table.traffic(env)
    await env.clocks(400)
    await traffic.stop()
    await check_counters(env)
    env.finish()


# ERROR LOG SNAPSHOT
@cocotb.test()
async def faults_errlog_snapshot(dut):
    """With one corrected entry logged, software reads ERRLOG_ENTRY0, an uncorrectable error is
    then logged, and software reads ERRLOG_ENTRY1 and pops. Both halves belong to the corrected
    entry, and the pop removes it and leaves the uncorrectable entry, which software never read."""
    env = UaruEnv(dut, seed=611)
    await env.start()
    corrected_addr, uncorrectable_addr = 5, 9
    clean = await read_word(env, MEM_NEXT_HOP, corrected_addr, tag=0xA00)
    await inject(env, MEM_NEXT_HOP, corrected_addr, [3], tag=0xA01)
    await read_word(env, MEM_NEXT_HOP, corrected_addr, tag=0xA02)
    assert await env.csr_read(CSR_ERRLOG_STATUS) == 0x100
    low = await env.csr_read(CSR_ERRLOG_ENTRY0)

    await inject(env, MEM_NEXT_HOP, uncorrectable_addr, [1, 17], tag=0xA03)
    await read_word(env, MEM_NEXT_HOP, uncorrectable_addr, tag=0xA04)
    assert await env.csr_read(CSR_ERRLOG_STATUS) == 0x101
    entry = errlog_entry(low, await env.csr_read(CSR_ERRLOG_ENTRY1))
    data, check = flipped(clean, [3])
    assert (entry["mem"], entry["addr"], entry["uncorrectable"], entry["source"], entry["repeat"]) == \
        (MEM_NEXT_HOP, corrected_addr, 0, SOURCE_COMMAND, 1), f"torn entry {entry}"
    assert entry["syndrome"] == spec_syndrome(data, check, clean.width)

    assert await env.csr_write(CSR_ERRLOG_POP, 1) == 0
    status, head = await errlog_head(env)
    assert status == 0x001, f"ERRLOG_STATUS {status:#x} after the pop"
    assert (head["mem"], head["addr"], head["uncorrectable"], head["repeat"]) == \
        (MEM_NEXT_HOP, uncorrectable_addr, 1, 1), f"head {head}"
    assert await env.csr_write(CSR_ERRLOG_POP, 1) == 0
    assert await env.csr_read(CSR_ERRLOG_STATUS) == 0
    await inject(env, MEM_NEXT_HOP, corrected_addr, [3], tag=0xA05)
    await inject(env, MEM_NEXT_HOP, uncorrectable_addr, [1, 17], tag=0xA06)
    env.finish()


# DR-12: MEM_INJECT AMONG OTHER WRITES
@cocotb.test()
async def faults_inject_burst(dut):
    """Injects into next-hop words between rewrites of the same words and route changes, with
    keys flowing and the scrubber on: every result and every final codeword matches the model,
    so no inject reverted a newer write."""
    env, table = await setup(dut, seed=607)
    await scrub_on(env, interval=1)
    targets = [table.route6.index] + [40 + n for n in range(SLOT_COUNT)]
    extra = [Route(VRF, FAMILY_IPV4, 24, ipv4(10, 41, n, 0), KIND_NEXT_HOP, 1 + n) for n in range(16)]
    present = set()
    commands = []
    for number in range(160):
        choice = env.rng.random()
        target = env.rng.choice(targets)
        if choice < 0.4:
            # two bits at a time leave every word clean or uncorrectable, so the scrubber,
            # which runs throughout, never writes a target back behind the model
            bits = env.rng.sample(range(code_bits(MEM_NEXT_HOP)), 2)
            commands.append(mem_inject(MEM_NEXT_HOP, target, *bits, tag=0xB00 + number))
        elif choice < 0.7:
            commands.append(nh_write(target, random_next_hop(env.rng), tag=0xB00 + number))
        else:
            route = env.rng.choice(extra)
            if route.ident() in present:
                present.discard(route.ident())
                commands.append(route_del(route.vrf, route.family, route.length, route.prefix, tag=0xB00 + number))
            else:
                present.add(route.ident())
                commands.append(route.add(tag=0xB00 + number))
    regions = table.regions + [(VRF, FAMILY_IPV4, ipv4(10, 41, 0, 0), 20)]
    traffic = table.traffic(env, regions)
    await env.clocks(100)
    records = await env.run_commands(commands)
    await traffic.stop()
    statuses = [record.completion.status for record in records]
    assert statuses.count(ST_OK) == len(records), "a command of the burst did not complete OK"
    assert await env.csr_write(CSR_SCRUB_CONTROL, 0) == 0
    await env.clocks(200)

    for number, target in enumerate(targets):
        data, check = env.model.head.word(MEM_NEXT_HOP, target)
        assert not secded.decode(data, check, mem_data_bits(MEM_NEXT_HOP))[2]
        word = await read_word(env, MEM_NEXT_HOP, target, tag=0xC00 + number)
        assert (word.data, word.check) == (data, check), f"next hop {target} differs from the model"
    env.log.info("inject burst: %s", env.sb.summary())
    await check_counters(env)
    env.finish()


# DR-12: MEM_INJECT ON COMMIT WORDS
COMMIT_PREFIX = ipv4(10, 42, 0, 0)


@cocotb.test()
async def faults_inject_commit_words(dut):
    """Single-bit injects into the level-4 node word and the root word that route commands
    rewrite as their commits, back to back with those commands, under traffic and with the
    scrubber on. Every result matches the model by commit point, so no inject wrote an older
    copy of a word over a newer commit."""
    env, table = await setup(dut, seed=608)
    rng = env.rng
    await scrub_on(env, interval=1)
    kept = [Route(VRF, FAMILY_IPV4, 24, ipv4(10, 42, third, 0), KIND_NEXT_HOP, 1 + third) for third in range(4)]
    default = Route(VRF, FAMILY_IPV4, 0, 0, KIND_NEXT_HOP, 50)
    await TableLoader(env).routes(kept + [default])

    # The words that the commands below commit to
    node = await find_trie_node(env, VRF, FAMILY_IPV4, COMMIT_PREFIX, 4)
    root_addr = (FAMILY_IPV4 << 8) | VRF
    targets = {"node": (node.mem, node.addr), "root": (MEM_TRIE_ROOT, root_addr)}

    # One bit per word throughout, so a word never holds more than one flipped bit
    bits = {name: rng.randrange(mem_data_bits(mem)) for name, (mem, _) in targets.items()}

    spare = [(length, ipv4(10, 42, third, 0)) for length, third in ((24, 4), (24, 9), (24, 17), (24, 33),
                                                                     (22, 20), (21, 40), (20, 48))]
    present = set()
    default_present = True
    commands = []
    writes = []  # target each command commits to, None for other words
    for number in range(180):
        tag = 0xD00 + number
        choice = rng.random()
        if choice < 0.3:
            name = "node" if rng.random() < 0.7 else "root"
            mem, addr = targets[name]
            commands.append(mem_inject(mem, addr, bits[name], tag=tag))
            writes.append(("inject", name))
        elif choice < 0.7:
            length, prefix = rng.choice(spare)
            if (length, prefix) in present:
                present.discard((length, prefix))
                commands.append(route_del(VRF, FAMILY_IPV4, length, prefix, tag=tag))
            else:
                present.add((length, prefix))
                commands.append(route_add(VRF, FAMILY_IPV4, length, prefix, index=rng.randint(1, NEXT_HOPS), tag=tag))
            writes.append(("route", "node"))
        elif choice < 0.85:
            if default_present and rng.random() < 0.7:
                commands.append(route_mod(VRF, FAMILY_IPV4, 0, 0, index=rng.randint(1, NEXT_HOPS), tag=tag))
            elif default_present:
                commands.append(route_del(VRF, FAMILY_IPV4, 0, 0, tag=tag))
                default_present = False
            else:
                commands.append(default.add(tag=tag))
                default_present = True
            writes.append(("route", "root"))
        else:
            route = rng.choice(kept)
            commands.append(route_mod(VRF, FAMILY_IPV4, 24, route.prefix, index=rng.randint(1, NEXT_HOPS), tag=tag))
            writes.append(("route", None))
    adjacent = sum(
        1 for first, second in zip(writes, writes[1:])
        if first[1] is not None and first[1] == second[1] and {first[0], second[0]} == {"inject", "route"}
    )
    assert adjacent >= 20, f"only {adjacent} injects sit next to a command that commits to the same word"

    regions = [(VRF, FAMILY_IPV4, COMMIT_PREFIX, 18)] * 6 + [(VRF, FAMILY_IPV4, 0, 0)]
    traffic = table.traffic(env, regions)
    await env.clocks(100)
    first_key = env.sb.keys_accepted
    records = await env.run_commands(commands)
    await env.clocks(300)
    await traffic.stop()
    failed = [(record.command, record.completion.status_name) for record in records if record.completion.status != ST_OK]
    assert not failed, f"commands of the burst did not complete OK: {failed[:4]}"
    assert await env.csr_write(CSR_SCRUB_CONTROL, 0) == 0

    # At most the one chosen bit left flipped, which a last inject of that bit clears
    for name, (mem, addr) in targets.items():
        word = await read_word(env, mem, addr, tag=0xE00)
        assert not word.uncorrectable, f"the {name} word holds more than one flipped bit"
        if word.syndrome:
            await inject(env, mem, addr, [bits[name]], tag=0xE01)
            word = await read_word(env, mem, addr, tag=0xE02)
            assert not word.syndrome, f"the {name} word reads syndrome {word.syndrome:#x} after its bit was flipped back"

    # The injects went on hitting the words that the commands commit
    again = await find_trie_node(env, VRF, FAMILY_IPV4, COMMIT_PREFIX, 4)
    assert (again.mem, again.addr) == (node.mem, node.addr), (
        f"the level-4 node moved from word {node.addr} to {again.addr} of memory {node.mem}")
    crossing = sum(
        1 for record in env.sb.records
        if record.checked and record.number >= first_key and record.key.vrf == VRF
        and record.key.family == FAMILY_IPV4 and record.key.lookup_addr() >> 14 == COMMIT_PREFIX >> 14
    )
    env.log.info("inject on commit words: %d commands, %d injects beside a commit to the same word, "
                 "%d keys through the node; %s", len(records), adjacent, crossing, env.sb.summary())
    assert crossing > 2_000, f"only {crossing} keys crossed the node during the burst"
    await check_counters(env)
    env.finish()


# RESETS
@cocotb.test()
async def faults_reset_mid_scrub(dut):
    """Resets in the middle of a scrub walk, with keys flowing, and a CSR access in the first
    cycle after each reset."""
    env, table = await setup(dut, seed=605)
    for round_number, delay in enumerate((37, 211, 1500)):
        await scrub_on(env, interval=1, timer=50)
        traffic = table.traffic(env)
        await env.clocks(delay)
        traffic.running = False
        await env.reset(wait_init=False)
        position, response = await env.csr_read_response(CSR_SCRUB_POSITION)
        assert response == 0 and position == 0, f"SCRUB_POSITION {position:#x} right after reset"
        assert await env.csr_read(CSR_SCRUB_PASSES) == 0
        assert await env.csr_read(CSR_SCRUB_CONTROL) == 0
        assert await env.csr_read(CSR_SCRUB_TIMER) == 0
        await env.wait_init()
        model = WordWatchModel(env.size, **env.model_options)
        env.model = model
        env.sb.model = model
        await table.load(env)
        await table.locate(env)
        await scrub_on(env, interval=1)
        await env.clocks(500)
        assert walk_index(env.size, await env.csr_read(CSR_SCRUB_POSITION)) > 0, "no scrub progress after reset"
        traffic = table.traffic(env)
        await env.clocks(300)
        await traffic.stop()
        assert await env.csr_write(CSR_SCRUB_CONTROL, 0) == 0
        env.log.info("reset %d after %d cycles of scrubbing under traffic: %s", round_number, delay, env.sb.summary())
    await check_counters(env)
    env.finish()


@cocotb.test()
async def faults_reset_mid_inject(dut):
    """A reset while MEM_INJECT waits for its read, then a MEM_INJECT right after init."""
    env, table = await setup(dut, seed=606)
    mem, addr = MEM_NEXT_HOP, table.route6.index
    traffic = table.traffic(env)
    await env.clocks(100)
    record = env.send_command(mem_inject(mem, addr, 3, tag=0xA00))
    await env.wait_until(lambda: env.cmd_source.empty(), 2000, "inject sent")
    await env.clocks(env.rng.randrange(2, 30))
    assert not record.done.is_set(), "MEM_INJECT completed before the reset"
    traffic.running = False
    await env.reset(wait_init=False)
    assert await env.csr_read(CSR_CONTROL) == 0
    await env.wait_init()
    env.model = WordWatchModel(env.size, **env.model_options)
    env.sb.model = env.model
    first = await env.command(mem_inject(mem, addr, 3, tag=0xA01))
    assert first.status == ST_OK
    word = await read_word(env, mem, addr, tag=0xA02)
    assert word.corrected and word.data == 1 << 3, "a word of the fresh table after MEM_INJECT of data bit 3"
    await table.load(env)
    traffic = table.traffic(env)
    await env.clocks(400)
    await traffic.stop()
    await check_counters(env)
    env.finish()
