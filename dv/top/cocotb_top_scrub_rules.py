import cocotb

from builder import Route, TableLoader, random_next_hop
from env import UaruEnv
from pin_access import EdgeLog, PinCsr
from review_support import AimedKeys, Traffic, check_counters, errlog_entry, ipv4, read_word
from uaru_model import mem_inject, mem_read, mem_write, nh_write, secded
from uaru_model.consts import (
    ALL_UNITS,
    CSR_BUBBLES,
    CSR_ECC_CORRECTED,
    CSR_ECC_UNCORRECTABLE,
    CSR_ERRLOG_ENTRY0,
    CSR_ERRLOG_ENTRY1,
    CSR_ERRLOG_POP,
    CSR_ERRLOG_STATUS,
    CSR_IRQ_ENABLE,
    CSR_IRQ_STATUS,
    CSR_SCRUB_CONTROL,
    CSR_SCRUB_INTERVAL,
    CSR_SCRUB_PASSES,
    CSR_SCRUB_POSITION,
    CSR_SCRUB_TIMER,
    FAMILY_IPV4,
    KIND_NEXT_HOP,
    MEM_ACL_LANE0,
    MEM_ECMP_GROUP,
    MEM_HOST_SLOT0,
    MEM_LP_ARRAY,
    MEM_NEXT_HOP,
    MEM_NH_COUNTER,
    MEM_RULE_COUNTER,
    MEM_TRIE_ROOT,
    NUM_MEMS,
    RES_LOOKUP_ERROR,
    ST_BAD_COMMAND,
    ST_OK,
    mem_data_bits,
    mem_depth,
)

SIZE = "small"
OKAY = 0
SOURCE_COMMAND, SOURCE_SCRUB = 1, 2
IRQ_CORRECTED, IRQ_UNCORRECTABLE, IRQ_OVERFLOW = 1, 2, 4
POISON_CHECK = 0x003
NO_MEMORY = 44  # the ACL version bits, which hold no words
NEXT_HOPS = 8
STAGE_MAX = 53  # latest access stage of any memory
VRF = 0
TABLE_PREFIX = ipv4(10, 60, 0, 0)


# WALK
def depth(mem):
    return mem_depth(SIZE, mem, ALL_UNITS)


WALK_START = [sum(depth(earlier) for earlier in range(mem)) for mem in range(NUM_MEMS + 1)]
WALK_WORDS = WALK_START[NUM_MEMS]


def position(value):
    return (value >> 24) & 0x3F, value & 0xFFFFFF


def walk_index(mem, addr):
    return WALK_START[mem] + addr


def code_bits(mem):
    width = mem_data_bits(mem)
    return width + secded.check_bits(width)


def flipped(mem, bits, data=0, check=0):
    """(data, check) of a codeword with bits flipped as MEM_INJECT numbers them."""
    width = mem_data_bits(mem)
    for bit in bits:
        if bit < width:
            data ^= 1 << bit
        else:
            check ^= 1 << (bit - width)
    return data, check


def syndrome_of(mem, word):
    return secded.decode(word[0], word[1], mem_data_bits(mem))[1]


async def start(dut, seed, pins=False):
    env = UaruEnv(dut, size=SIZE, seed=seed)
    log = EdgeLog(dut, env) if pins else None
    await env.start()
    return env, log, (PinCsr(dut, env, log) if pins else None)


async def load_table(env):
    """Next hops 1 to 8 and two IPv4 routes in VRF 0, then a quiet spell so that no
    reclamation bubble is left."""
    loader = TableLoader(env)
    await loader.next_hops({index: random_next_hop(env.rng) for index in range(1, NEXT_HOPS + 1)})
    routes = [
        Route(VRF, FAMILY_IPV4, 16, TABLE_PREFIX, KIND_NEXT_HOP, 3),
        Route(VRF, FAMILY_IPV4, 24, TABLE_PREFIX | (7 << 8), KIND_NEXT_HOP, 5),
    ]
    await loader.routes(routes)
    await env.clocks(300)
    return [(VRF, FAMILY_IPV4, TABLE_PREFIX, 16), (VRF, FAMILY_IPV4, TABLE_PREFIX | (7 << 8), 24)]


async def scrub_on(env, interval, timer=0):
    assert await env.csr_write(CSR_SCRUB_INTERVAL, interval) == OKAY
    assert await env.csr_write(CSR_SCRUB_TIMER, timer) == OKAY
    assert await env.csr_write(CSR_SCRUB_CONTROL, 1) == OKAY


async def walk_now(env):
    return walk_index(*position(await env.csr_read(CSR_SCRUB_POSITION)))


async def wait_walk(env, index, limit, step=64):
    """Wait until SCRUB_POSITION reaches walk index index of the first pass."""
    begin = env.cycle
    while await walk_now(env) < index:
        assert env.cycle - begin < limit, f"the scrubber did not reach walk index {index} within {limit} cycles"
        await env.clocks(step)


async def pop_all(env, entries, limit=64):
    """Pop every logged entry into entries, oldest first. Fails on an overflow flag."""
    for _ in range(limit):
        status = await env.csr_read(CSR_ERRLOG_STATUS)
        assert not status >> 16, f"ERRLOG_STATUS {status:#x} shows an overflow"
        if not status & 0xFFFF:
            return entries
        entries.append(errlog_entry(await env.csr_read(CSR_ERRLOG_ENTRY0), await env.csr_read(CSR_ERRLOG_ENTRY1)))
        assert await env.csr_write(CSR_ERRLOG_POP, 1) == OKAY
    raise AssertionError(f"more than {limit} error log entries")


def described(entry):
    return (entry["mem"], entry["addr"], entry["syndrome"], entry["uncorrectable"], entry["source"], entry["repeat"])


async def irq_pin(env):
    await env.clocks(2)
    return int(env.dut.irq.value)


class PositionWatch:
    """SCRUB_POSITION read back to back. A change seen between reads at AR edges lo and hi
    happened at the end of a cycle c with lo < c <= hi."""

    def __init__(self, env):
        self.env = env
        self.value = None
        self.edge = None

    async def sample(self):
        self.value, self.edge = await self.env.csr_read_edge(CSR_SCRUB_POSITION)
        return self.value

    async def change(self, limit):
        """(lo, hi, new position) of the next change."""
        if self.value is None:
            await self.sample()
        begin = self.env.cycle
        while True:
            old, lo = self.value, self.edge
            if await self.sample() != old:
                return lo, self.edge, position(self.value)
            assert self.env.cycle - begin < limit, f"SCRUB_POSITION held {position(old)} for {limit} cycles"


def check_spacing(first, second, interval, label):
    """Two position changes in one memory must be interval cycles apart, or 2 more at most."""
    low = second[0] - first[1]
    high = second[1] - first[0]
    assert high >= interval + 1, f"{label}: words {first[2]} and {second[2]} done less than {interval} cycles apart"
    assert low <= interval + 1, f"{label}: words {first[2]} and {second[2]} done {low} or more cycles apart"


# WALK ORDER, WRAP, WRITE-BACK
@cocotb.test()
async def scrub_walk_order(dut):
    """A single-bit error in one word of every memory and double-bit errors in seven more
    words are found in walk order in one pass, which ends with a wrap to address 0 of id 0
    and SCRUB_PASSES 1. Corrected words are written back clean, except the long-prefix
    compare array, and uncorrectable words are left alone, except counter words, which
    become the poisoned codeword."""
    env, _, _ = await start(dut, seed=7101)
    rng = env.rng
    # Root words from 256 up, so that the walk is stopped after its wrap before it meets one again
    singles = {}
    for mem in range(NUM_MEMS):
        low = 256 if mem == MEM_TRIE_ROOT else 0
        singles[mem] = (rng.randrange(low, depth(mem)), [rng.randrange(code_bits(mem))])
    doubles = {}
    for mem in (1, MEM_ECMP_GROUP, MEM_HOST_SLOT0 + 5, 30, MEM_ACL_LANE0 + 3, MEM_RULE_COUNTER, MEM_NH_COUNTER):
        addr = singles[mem][0]
        while addr == singles[mem][0]:
            addr = rng.randrange(depth(mem))
        doubles[mem] = (addr, rng.sample(range(code_bits(mem)), 2))
    planted = [(mem, addr, bits) for mem, (addr, bits) in list(singles.items()) + list(doubles.items())]
    await TableLoader(env).run([mem_inject(mem, addr, *bits) for mem, addr, bits in planted])
    for mem, addr, bits in planted:
        decoded = secded.decode(*flipped(mem, bits), mem_data_bits(mem))
        assert decoded[2 if len(bits) == 1 else 3], f"planted word {mem}:{addr} is not the intended error"
    assert await env.csr_read(CSR_ECC_CORRECTED) == 0
    assert await env.csr_read(CSR_ECC_UNCORRECTABLE) == 0

    # One pass, the logs popped as they fill
    assert await env.csr_write(CSR_IRQ_ENABLE, IRQ_UNCORRECTABLE) == OKAY
    await scrub_on(env, interval=1)
    entries, samples = [], []
    begin = env.cycle
    while True:
        status = await env.csr_read(CSR_ERRLOG_STATUS)
        assert not status >> 16, f"ERRLOG_STATUS {status:#x} shows an overflow"
        if status & 0xFFFF:
            await pop_all(env, entries)
            continue
        where = position(await env.csr_read(CSR_SCRUB_POSITION))
        passes = await env.csr_read(CSR_SCRUB_PASSES)
        samples.append((where, passes))
        if passes:
            break
        assert env.cycle - begin < 12 * WALK_WORDS, "one scrub pass took more than 12 cycles per word"
    assert await env.csr_write(CSR_SCRUB_CONTROL, 0) == OKAY
    cycles = env.cycle - begin
    await env.clocks(100)
    await pop_all(env, entries)
    env.log.info("one pass of %d words in about %d cycles, %d position samples, %d log entries",
                 WALK_WORDS, cycles, len(samples), len(entries))

    # Positions
    for where, _ in samples:
        assert where[0] < NUM_MEMS and where[1] < depth(where[0]), f"SCRUB_POSITION {where} names no word"
    first_pass = [walk_index(*where) for where, passes in samples if not passes]
    assert first_pass == sorted(first_pass), "SCRUB_POSITION went backwards within a pass"
    assert first_pass[-1] >= WALK_WORDS - 64, f"the last sample before the wrap was at {samples[-2][0]}"
    seen = sorted({where[0] for where, passes in samples if not passes})
    env.log.info("memory ids seen in SCRUB_POSITION: %s", seen)
    assert seen[-1] == NUM_MEMS - 1 and seen[0] == MEM_TRIE_ROOT
    last = walk_index(*samples[-1][0])
    assert last < 64 or last >= WALK_WORDS - 64, f"SCRUB_POSITION {samples[-1][0]} when SCRUB_PASSES became 1"
    stopped = position(await env.csr_read(CSR_SCRUB_POSITION))
    assert await env.csr_read(CSR_SCRUB_PASSES) == 1, "SCRUB_PASSES after exactly one wrap"
    assert stopped[0] == MEM_TRIE_ROOT and stopped[1] < 200, f"the walk stopped at {stopped} after its wrap"

    # Log entries in walk order
    corrected = [described(entry) for entry in entries if not entry["uncorrectable"]]
    uncorrectable = [described(entry) for entry in entries if entry["uncorrectable"]]
    want_corrected = [
        (mem, addr, syndrome_of(mem, flipped(mem, bits)), 0, SOURCE_SCRUB, 1)
        for mem, (addr, bits) in sorted(singles.items(), key=lambda item: walk_index(item[0], item[1][0]))
    ]
    want_uncorrectable = [
        (mem, addr, syndrome_of(mem, flipped(mem, bits)), 1, SOURCE_SCRUB, 1)
        for mem, (addr, bits) in sorted(doubles.items(), key=lambda item: walk_index(item[0], item[1][0]))
    ]
    assert corrected == want_corrected, f"corrected entries {corrected}, expected in walk order {want_corrected}"
    assert uncorrectable == want_uncorrectable, f"uncorrectable entries {uncorrectable}, expected {want_uncorrectable}"
    assert await env.csr_read(CSR_ECC_CORRECTED) == len(singles)
    assert await env.csr_read(CSR_ECC_UNCORRECTABLE) == len(doubles)

    # Interrupt bits
    assert await env.csr_read(CSR_IRQ_STATUS) == IRQ_CORRECTED | IRQ_UNCORRECTABLE
    assert await irq_pin(env) == 1, "irq low with IRQ_STATUS bit 1 set and enabled"
    assert await env.csr_write(CSR_IRQ_ENABLE, IRQ_CORRECTED) == OKAY
    assert await env.csr_write(CSR_IRQ_STATUS, IRQ_CORRECTED) == OKAY
    assert await irq_pin(env) == 0, "irq high with only a disabled IRQ_STATUS bit set"
    assert await env.csr_read(CSR_IRQ_STATUS) == IRQ_UNCORRECTABLE

    # Words after the pass
    for number, (mem, addr, bits) in enumerate(planted):
        word = await read_word(env, mem, addr, tag=0x7100 + number)
        stored = flipped(mem, bits)
        if len(bits) == 2 and mem in (MEM_RULE_COUNTER, MEM_NH_COUNTER):
            want = (0, POISON_CHECK)
        elif len(bits) == 2 or mem == MEM_LP_ARRAY:
            want = stored
        else:
            want = (0, 0)
        assert (word.data, word.check) == want, (
            f"memory {mem} word {addr} reads data {word.data:#x} check {word.check:#x} after the pass, "
            f"expected {want[0]:#x} {want[1]:#x} (planted {stored[0]:#x} {stored[1]:#x})"
        )
    await check_counters(env)
    env.finish()


# DOUBLE-BIT ERROR FOUND BY THE SCRUBBER
@cocotb.test()
async def scrub_double_error(dut):
    """Double-bit errors in a trie root, a next hop that a route uses and an ECMP group word
    are logged by the scrubber as uncorrectable and counted, set IRQ_STATUS bit 1 alone and
    are left as they were, so keys through the next hop still get LOOKUP_ERROR."""
    env, _, _ = await start(dut, seed=7102)
    regions = await load_table(env)
    rng = env.rng
    hop = await read_word(env, MEM_NEXT_HOP, 3, tag=0x7200)
    targets = [(MEM_TRIE_ROOT, 300, (0, 0)), (MEM_NEXT_HOP, 3, (hop.data, hop.check)), (MEM_ECMP_GROUP, 77, (0, 0))]
    planted = []
    for mem, addr, clean in targets:
        bits = rng.sample(range(code_bits(mem)), 2)
        await TableLoader(env).run([mem_inject(mem, addr, *bits)])
        planted.append((mem, addr, bits, flipped(mem, bits, *clean)))
    assert await env.csr_write(CSR_IRQ_ENABLE, IRQ_CORRECTED) == OKAY
    await env.clocks(2)
    assert int(dut.irq.value) == 0

    await scrub_on(env, interval=1)
    await wait_walk(env, walk_index(MEM_ECMP_GROUP + 1, 0), 12 * WALK_START[MEM_ECMP_GROUP + 1], step=256)
    assert await env.csr_write(CSR_SCRUB_CONTROL, 0) == OKAY
    await env.clocks(100)

    assert await env.csr_read(CSR_ECC_UNCORRECTABLE) == 3
    assert await env.csr_read(CSR_ECC_CORRECTED) == 0
    assert await env.csr_read(CSR_ERRLOG_STATUS) == 3, "ERRLOG_STATUS after three uncorrectable scrub reads"
    assert await env.csr_read(CSR_IRQ_STATUS) == IRQ_UNCORRECTABLE
    assert int(dut.irq.value) == 0, "irq high with only the disabled bit 1 set"
    assert await env.csr_write(CSR_IRQ_ENABLE, IRQ_UNCORRECTABLE) == OKAY
    assert await irq_pin(env) == 1, "irq low after IRQ_ENABLE bit 1 was set"
    entries = [described(entry) for entry in await pop_all(env, [])]
    want = [(mem, addr, syndrome_of(mem, stored), 1, SOURCE_SCRUB, 1) for mem, addr, _, stored in planted]
    assert entries == want, f"log entries {entries}, expected {want}"
    assert await env.csr_write(CSR_IRQ_STATUS, IRQ_UNCORRECTABLE) == OKAY
    assert await irq_pin(env) == 0

    for number, (mem, addr, _, stored) in enumerate(planted):
        word = await read_word(env, mem, addr, tag=0x7210 + number)
        assert (word.data, word.check) == stored and word.uncorrectable, (
            f"memory {mem} word {addr} changed after its scrub: data {word.data:#x} check {word.check:#x}"
        )

    # Keys through next hop 3 still meet the error
    first = env.sb.keys_accepted
    traffic = Traffic(env, AimedKeys(rng, regions[:1], tag_base=0x100, miss_share=0)).start()
    await env.clocks(400)
    await traffic.stop()
    errors = sum(
        1 for record in env.sb.records
        if record.number >= first and record.result is not None and record.result.status == RES_LOOKUP_ERROR
    )
    env.log.info("%d keys after the pass, %d with LOOKUP_ERROR; %s", env.sb.keys_accepted - first, errors, env.sb.summary())
    assert errors > 50, f"only {errors} keys got LOOKUP_ERROR from the unscrubbed next hop"
    await check_counters(env)
    env.finish()


# SCRUB_INTERVAL
@cocotb.test()
async def scrub_interval(dut):
    """Words are done SCRUB_INTERVAL cycles apart at idle. A raise before the next read
    delays it, a cut applies to the interval that is running, 0 scrubs as fast as 1, and a
    raise after the old interval ran out is counted from the write. Byte strobes write only
    their bytes of SCRUB_INTERVAL, SCRUB_TIMER and SCRUB_CONTROL."""
    env, log, pins = await start(dut, seed=7103, pins=True)
    watch = PositionWatch(env)

    # Byte strobes, with the scrubber off
    strobes = [
        (CSR_SCRUB_INTERVAL, 0x1234_5678, 0b0010, 0x5640),
        (CSR_SCRUB_INTERVAL, 0xFFFF_FF0A, 0b1101, 0x560A),
        (CSR_SCRUB_INTERVAL, 0x0000_2100, 0b0010, 0x210A),
        (CSR_SCRUB_TIMER, 0xABCD_EF99, 0b0001, 0x0099),
        (CSR_SCRUB_TIMER, 0x0000_7700, 0b1110, 0x7799),
        (CSR_SCRUB_CONTROL, 0xFFFF_FFFF, 0b1110, 0),
    ]
    for register, value, strobe, want in strobes:
        assert (await pins.write(register, value, strobe=strobe)).response == OKAY
        read = await env.csr_read(register) & (1 if register == CSR_SCRUB_CONTROL else 0xFFFF)
        assert read == want, f"{register:#05x} reads {read:#x} after {value:#x} with strobes {strobe:04b}, expected {want:#x}"
    await env.clocks(400)
    assert await env.csr_read(CSR_SCRUB_POSITION) == 0, "the walk moved after a SCRUB_CONTROL write without strobe 0"
    assert (await pins.write(CSR_SCRUB_TIMER, 0)).response == OKAY
    assert (await pins.write(CSR_SCRUB_INTERVAL, 0x0000_0064, strobe=0b0011)).response == OKAY
    assert (await pins.write(CSR_SCRUB_CONTROL, 0xFFFF_FF01, strobe=0b0001)).response == OKAY

    # Interval 100 from the start of the walk
    changes = [await watch.change(400) for _ in range(6)]
    env.log.info("interval 100: words done between edges %s", [(lo, hi) for lo, hi, _ in changes])
    for first, second in zip(changes, changes[1:]):
        check_spacing(first, second, 100, "SCRUB_INTERVAL 100")

    # Raised to 2000 right after a word, before the next read
    done = await watch.change(400)
    record = await pins.write(CSR_SCRUB_INTERVAL, 2000)
    assert record.effect - done[1] < 30, f"the write took effect {record.effect - done[1]} cycles after the word"
    raised = await watch.change(2600)
    env.log.info("raised to 2000 at edge %d: words done at %s and %s", record.effect, done[:2], raised[:2])
    check_spacing(done, raised, 2000, "SCRUB_INTERVAL raised to 2000")

    # Cut to 50 while the 2000-cycle interval runs
    await env.clocks(300)
    record = await pins.write(CSR_SCRUB_INTERVAL, 50)
    cut = await watch.change(2000)
    env.log.info("cut to 50 at edge %d: next word done between %d and %d", record.effect, cut[0], cut[1])
    assert cut[0] < record.effect + STAGE_MAX + 16, (
        f"after the cut to 50 the next word was done between {cut[0]} and {cut[1]}, write effective at {record.effect}"
    )
    after = [cut] + [await watch.change(400) for _ in range(3)]
    for first, second in zip(after, after[1:]):
        check_spacing(first, second, 50, "SCRUB_INTERVAL 50")

    # 0 scrubs as fast as 1
    rates = {}
    for interval in (1, 0):
        assert await env.csr_write(CSR_SCRUB_INTERVAL, interval) == OKAY
        await env.clocks(50)
        begin, first = env.cycle, await walk_now(env)
        await env.clocks(1500)
        rates[interval] = (await walk_now(env) - first) / (env.cycle - begin)
    env.log.info("words per cycle at SCRUB_INTERVAL 1 and 0: %.3f and %.3f", rates[1], rates[0])
    assert rates[1] > 0.1, f"{rates[1]:.3f} words per cycle at SCRUB_INTERVAL 1"
    assert abs(rates[0] - rates[1]) <= 0.1 * rates[1], f"SCRUB_INTERVAL 0 scrubs {rates[0]:.3f} words per cycle"

    # Raised after the old interval ran out, while a read waits for a bubble
    assert await env.csr_write(CSR_SCRUB_CONTROL, 0) == OKAY
    regions = await load_table(env)
    assert await env.csr_write(CSR_SCRUB_INTERVAL, 10) == OKAY
    traffic = Traffic(env, AimedKeys(env.rng, regions, tag_base=0x200)).start()
    await env.clocks(100)
    assert await env.csr_write(CSR_SCRUB_CONTROL, 1) == OKAY
    await env.clocks(600)
    held = await watch.sample()
    await env.clocks(100)
    assert await watch.sample() == held, "the scrubber moved with keys offered in every cycle"
    record = await pins.write(CSR_SCRUB_INTERVAL, 600)
    await env.clocks(100)
    traffic.running = False
    waited = await watch.change(1000)
    following = await watch.change(1500)
    env.log.info("raised from 10 to 600 at edge %d: waiting word done between %s, the next between %s",
                 record.effect, waited[:2], following[:2])
    assert waited[1] < record.effect + 400, "the word that waited for a bubble was not done once keys stopped"
    assert following[1] >= record.effect + 590, (
        f"the next word was done by edge {following[1]}, less than 590 cycles after the raise at {record.effect}"
    )
    assert following[0] <= record.effect + 590 + STAGE_MAX + 16, (
        f"the next word was done after edge {following[0]}, long after the raise at {record.effect} ran out"
    )
    assert await env.csr_write(CSR_SCRUB_CONTROL, 0) == OKAY
    await env.drain()
    await check_counters(env)
    env.finish()


# IDLE SLOTS AND SCRUB_TIMER
def idle_one_in(period):
    while True:
        for _ in range(period - 1):
            yield False
        yield True


async def next_bubble(env, log, count, limit, what):
    """Edge of the next key slot refused with keys offered."""
    await env.wait_until(lambda: len(log.edges["key_held"]) > count, limit, what)
    return log.edges["key_held"][count]


@cocotb.test()
async def scrub_key_slots(dut):
    """With one cycle in eight free of keys the scrubber advances on those cycles alone and
    no key waits. With keys in every cycle SCRUB_TIMER decides every forced bubble: a value
    that the waiting access has already reached requests one at once, a raise before the
    request defers it, 0 withdraws it, and consecutive bubbles are T + 2 cycles apart at
    least. BUBBLES counts each of them."""
    env, log, pins = await start(dut, seed=7104, pins=True)
    regions = await load_table(env)
    traffic = Traffic(env, AimedKeys(env.rng, regions, tag_base=0x300)).start()
    await env.clocks(100)

    # One idle intake cycle in eight
    env.key_source.set_pause_generator(idle_one_in(8))
    await scrub_on(env, interval=1)
    bubbles, edge = await env.csr_read_edge(CSR_BUBBLES)
    first = await walk_now(env)
    window = env.start_window()
    await env.clocks(3000)
    env.stop_window()
    moved = await walk_now(env) - first
    bubbles_after, edge_after = await env.csr_read_edge(CSR_BUBBLES)
    env.log.info("one idle cycle in 8: %d of %d cycles offered, all accepted %s, %d words scrubbed",
                 sum(window.offered), window.cycles, window.offered_rate() == 1.0, moved)
    assert sum(window.offered) < window.cycles, "the key source left no cycle free"
    assert window.offered_rate() == 1.0, "a key waited while the scrubber had idle cycles"
    assert log.count("key_held", edge, edge_after) == 0
    assert bubbles_after == bubbles, f"BUBBLES rose by {bubbles_after - bubbles} with SCRUB_TIMER 0"
    assert moved >= window.cycles // (8 + STAGE_MAX + 16), f"only {moved} words scrubbed on idle cycles"

    # Keys in every cycle and SCRUB_TIMER 0
    env.key_source.clear_pause_generator()
    env.key_source.pause = False
    await env.clocks(200)
    bubbles, edge = await env.csr_read_edge(CSR_BUBBLES)
    held = await walk_now(env)
    await env.clocks(2000)
    assert log.count("key_held", edge, env.cycle) == 0, "a bubble with SCRUB_TIMER 0"
    assert await walk_now(env) == held

    # A timer of 500 that the waiting access has already passed
    count = len(log.edges["key_held"])
    record = await pins.write(CSR_SCRUB_TIMER, 500)
    bubble = await next_bubble(env, log, count, 100, "forced bubble after SCRUB_TIMER 500")
    env.log.info("SCRUB_TIMER 500 effective at edge %d, bubble at %d", record.effect, bubble)
    assert record.effect + 3 <= bubble <= record.effect + 11, (
        f"bubble at edge {bubble}, SCRUB_TIMER written at the end of cycle {record.effect}"
    )

    # Bubbles at the timer's pace
    times = [bubble]
    for _ in range(4):
        times.append(await next_bubble(env, log, count + len(times), 1000, "forced bubble at SCRUB_TIMER 500"))
    gaps = [second - first for first, second in zip(times, times[1:])]
    env.log.info("bubbles %s cycles apart at SCRUB_TIMER 500", gaps)
    assert all(500 + 2 <= gap <= 500 + 10 + STAGE_MAX + 16 for gap in gaps), f"bubble gaps {gaps} at SCRUB_TIMER 500"

    # Raised before the request, then cut below the time waited
    await env.clocks(100)
    count = len(log.edges["key_held"])
    record = await pins.write(CSR_SCRUB_TIMER, 4000)
    await env.clocks(1500)
    assert len(log.edges["key_held"]) == count, "a bubble after SCRUB_TIMER was raised to 4000 before the request"
    record = await pins.write(CSR_SCRUB_TIMER, 300)
    bubble = await next_bubble(env, log, count, 100, "forced bubble after SCRUB_TIMER was cut to 300")
    assert record.effect + 3 <= bubble <= record.effect + 11, (
        f"bubble at edge {bubble}, SCRUB_TIMER cut to 300 at the end of cycle {record.effect}"
    )

    # 0 withdraws a request not made yet, and 60 makes it at once
    await env.clocks(100)
    count = len(log.edges["key_held"])
    await pins.write(CSR_SCRUB_TIMER, 0)
    held = await walk_now(env)
    await env.clocks(2500)
    assert len(log.edges["key_held"]) == count, "a bubble after SCRUB_TIMER was set to 0"
    assert await walk_now(env) == held
    record = await pins.write(CSR_SCRUB_TIMER, 60)
    bubble = await next_bubble(env, log, count, 100, "forced bubble after SCRUB_TIMER 60")
    assert record.effect + 3 <= bubble <= record.effect + 11, (
        f"bubble at edge {bubble}, SCRUB_TIMER 60 written at the end of cycle {record.effect}"
    )

    # Every forced bubble is in BUBBLES, and each scrubs one word
    await env.clocks(1000)
    assert await env.csr_write(CSR_SCRUB_TIMER, 0) == OKAY
    await env.clocks(200)
    bubbles_after, edge_after = await env.csr_read_edge(CSR_BUBBLES)
    forced = log.count("key_held", edge, edge_after - 1)
    scrubbed = await walk_now(env) - held
    env.log.info("%d forced bubbles, BUBBLES rose by %d, %d words scrubbed since SCRUB_TIMER 60",
                 forced, bubbles_after - bubbles, scrubbed)
    assert bubbles_after - bubbles == forced, f"BUBBLES rose by {bubbles_after - bubbles}, {forced} key slots taken"
    assert abs(scrubbed - log.count("key_held", bubble, edge_after)) <= 1

    # Commands perform the waiting access and take at most 64 clocks longer for it
    service = {}
    for enable in (1, 0):
        assert await env.csr_write(CSR_SCRUB_CONTROL, enable) == OKAY
        await env.clocks(200)
        before = await walk_now(env)
        times = []
        for number in range(6):
            record = env.send_command(nh_write(NEXT_HOPS + 1 + number, random_next_hop(env.rng), tag=0x7400 + number))
            await env.wait_event(record.done, 4000, f"completion of {record.command}")
            times.append(record.presented_cycle - record.last_beat_cycle)
            await env.clocks(200)
        service[enable] = (times, await walk_now(env) - before)
    env.log.info("NH_WRITE service times with a waiting scrub access %s, %d words scrubbed; without %s",
                 service[1][0], service[1][1], service[0][0])
    assert service[1][1] == 6, f"six commands performed {service[1][1]} waiting scrub accesses"
    assert max(service[1][0]) <= max(service[0][0]) + 64, "a waiting scrub access delayed a command by more than 64"
    await traffic.stop()
    assert await env.csr_write(CSR_SCRUB_CONTROL, 0) == OKAY
    await check_counters(env)
    env.finish()


# PASS TIME
PASS_INTERVALS = (0, 1, 4, 5, 10)
RESET_INTERVAL = 64
KEYED_TIMER = 16
KEYED_WORDS = 10
KEYS_AHEAD = 12  # words before a memory at which keys resume
KEYS_SETTLE = 64  # cycles for the idle bubbles to leave the pipeline
COUNTER_WORD_MAX = 80  # T + 6 + stage 53, rounded up to a forced-bubble slot
FIRST_WORDS_SLACK = (-2, 16)
# Cycles per word with keys in every cycle and SCRUB_TIMER 16, by memory id
KEYED_WORD_CYCLES = (
    [32, 32, 40, 40, 40, 48, 48, 48, 56, 56, 64, 64, 72, 72, 72]
    + [32] * 10
    + [32, 32, 40, 40, 40, 48, 48, 48, 56]
    + [56] * 8
)


def read_cycles(mem):
    """Cycles a word takes at idle with SCRUB_INTERVAL at or below this value."""
    if mem in (MEM_RULE_COUNTER, MEM_NH_COUNTER):
        return 4
    if MEM_HOST_SLOT0 <= mem <= MEM_LP_ARRAY:
        return 5
    return 6


class PositionTrace:
    """SCRUB_POSITION read on the pins, each read 4 to 7 cycles after the last. The spacing is
    drawn at random so that the reads fall on every phase of a word. changes[k] = (lo, hi)
    holds that the walk moved on to word k, counted over passes, at the end of a cycle c with
    lo < c <= hi."""

    def __init__(self, env, pins):
        self.env = env
        self.pins = pins
        self.changes = {}
        self.index = None
        self.edge = None
        self.passes = 0

    async def sample(self):
        at = None if self.edge is None else self.edge + self.env.rng.randrange(4, 8)
        value, response, edge = await self.pins.read(CSR_SCRUB_POSITION, at=at)
        assert response == OKAY
        where = walk_index(*position(value))
        if self.index is not None and where < self.index % WALK_WORDS:
            self.passes += 1
        index = self.passes * WALK_WORDS + where
        if self.edge is not None:
            for word in range(self.index + 1, index + 1):
                self.changes[word] = (self.edge, edge)
        self.index, self.edge = index, edge
        return index

    async def run_to(self, index, limit):
        begin = self.env.cycle
        while await self.sample() < index:
            assert self.env.cycle - begin < limit, f"the walk did not reach word {index} within {limit} cycles"
        self.edge = None


def phase(trace, first, last, cycles):
    """(lo, hi) with lo < c_k - k * cycles <= hi for every change k from first to last, or
    None when no such phase exists."""
    words = [word for word in range(first, last + 1) if word in trace.changes]
    assert len(words) >= 4, f"only {len(words)} changes seen between words {first} and {last}"
    lo = max(trace.changes[word][0] - word * cycles for word in words)
    hi = min(trace.changes[word][1] - word * cycles for word in words)
    return (lo, hi) if lo < hi else None


def fitting(trace, first, last):
    return [cycles for cycles in range(1, 200) if phase(trace, first, last, cycles)]


def check_memory(trace, base, mem, cycles, label):
    """Every word of mem from its third on, in the pass that starts at trace word base, takes
    exactly cycles. Returns the phase of the fit."""
    start = base + WALK_START[mem]
    fit = phase(trace, start + 2, start + depth(mem), cycles)
    assert fit, (
        f"{label}: words 2 on of memory {mem} do not each take {cycles} cycles "
        f"(whole cycle counts that fit: {fitting(trace, start + 2, start + depth(mem))})"
    )
    return fit


@cocotb.test()
async def scrub_pass_time(dut):
    """With no keys offered and SCRUB_INTERVAL 0, 1, 4, 5, 10 and 64, every word of memory m
    takes max(SCRUB_INTERVAL, R(m)) cycles, R being 6, 5 for the host table and long-prefix
    memories and 4 for the counters, except that the first two words of a memory take from 2
    cycles less to 16 more. With keys in every cycle and SCRUB_TIMER 16 a word takes T + 6
    cycles plus the access stage of its memory, rounded up to a multiple of 8, and a counter
    word at most that."""
    env, _, _ = await start(dut, seed=7107)
    pins = PinCsr(dut, env)
    totals = {}

    # No keys, one pass and the wrap at each interval
    for interval in PASS_INTERVALS + (RESET_INTERVAL,):
        if interval != PASS_INTERVALS[0]:
            await env.reset()
        trace = PositionTrace(env, pins)
        await scrub_on(env, interval)
        whole = interval != RESET_INTERVAL
        last_mem = NUM_MEMS - 1 if whole else 1
        end = WALK_WORDS + WALK_START[1] + 4 if whole else WALK_START[2] + 4
        await trace.run_to(end, 12 * max(interval, 6) * end)
        label = f"SCRUB_INTERVAL {interval}"
        fits = {}
        for mem in range(last_mem + 1):
            fits[mem] = check_memory(trace, 0, mem, max(interval, read_cycles(mem)), label)
        if whole:
            fits[NUM_MEMS] = check_memory(trace, WALK_WORDS, 0, max(interval, read_cycles(0)), label + ", second pass")
        for mem in range(1, last_mem + (2 if whole else 1)):
            cycles = max(interval, read_cycles(mem % NUM_MEMS))
            before, after = fits[mem - 1], fits[mem]
            word = WALK_START[mem]
            previous = max(interval, read_cycles(mem - 1))
            entered = (before[0] + word * previous + 1, before[1] + word * previous)
            second = (after[0] + (word + 2) * cycles + 1, after[1] + (word + 2) * cycles)
            low, high = second[0] - entered[1] - 2 * cycles, second[1] - entered[0] - 2 * cycles
            env.log.info("%s: memory %d, first two words %d to %d cycles over two of %d",
                         label, mem % NUM_MEMS, low, high, cycles)
            assert FIRST_WORDS_SLACK[0] <= low and high <= FIRST_WORDS_SLACK[1], (
                f"{label}: the first two words of memory {mem % NUM_MEMS} took {low} to {high} cycles "
                f"over two words of {cycles}"
            )
        if whole:
            pass_cycles = fits[NUM_MEMS][1] - fits[0][1] + WALK_WORDS * max(interval, read_cycles(0))
            words_only = sum(depth(mem) * max(interval, read_cycles(mem)) for mem in range(NUM_MEMS))
            totals[interval] = pass_cycles
            env.log.info("%s: one pass of %d words in %d cycles, %d from the words alone",
                         label, WALK_WORDS, pass_cycles, words_only)
            assert NUM_MEMS * FIRST_WORDS_SLACK[0] <= pass_cycles - words_only <= NUM_MEMS * FIRST_WORDS_SLACK[1]
        assert await env.csr_write(CSR_SCRUB_CONTROL, 0) == OKAY

    # Keys in every cycle and SCRUB_TIMER 16, a few words of every memory
    await env.reset()
    regions = await load_table(env)
    trace = PositionTrace(env, pins)
    traffic = Traffic(env, AimedKeys(env.rng, regions, tag_base=0x800)).start()
    await env.clocks(KEYS_SETTLE)
    await scrub_on(env, interval=1, timer=KEYED_TIMER)
    window = env.start_window()
    measured = {}
    for mem in range(NUM_MEMS):
        start_word = WALK_START[mem]

        # At idle to a few words before the memory, unless the keys already run there
        if await walk_now(env) < start_word - KEYS_AHEAD:
            env.stop_window()
            assert sum(window.offered) == window.cycles, f"a cycle without a key before memory {mem}"
            env.key_source.pause = True
            while await walk_now(env) < start_word - KEYS_AHEAD:
                pass
            env.key_source.pause = False
            await env.clocks(2)
            window = env.start_window()

        # Words that start after the idle bubbles have left the pipeline
        settled = window.first_cycle + KEYS_SETTLE
        while trace.index is None or trace.index < start_word or env.cycle < settled:
            await trace.sample()
        first = max(start_word + 2, trace.index + 2)
        last = first + KEYED_WORDS
        assert last <= start_word + depth(mem), f"too few words of memory {mem} left to time with keys"
        await trace.run_to(last + 1, 100 * (KEYED_WORDS + 4))
        label = f"keys in every cycle, SCRUB_TIMER {KEYED_TIMER}, memory {mem}"
        if mem in (MEM_RULE_COUNTER, MEM_NH_COUNTER):
            shortest = [trace.changes[word + 1][0] + 1 - trace.changes[word][1] for word in range(first, last)]
            longest = [trace.changes[word + 1][1] - 1 - trace.changes[word][0] for word in range(first, last)]
            measured[mem] = f"{min(longest)} or less to {max(shortest)} or more"
            assert max(shortest) <= COUNTER_WORD_MAX, f"{label}: a word took {max(shortest)} cycles or more"
        else:
            cycles = KEYED_WORD_CYCLES[mem]
            measured[mem] = fitting(trace, first, last)
            assert phase(trace, first, last, cycles), (
                f"{label}: words do not each take {cycles} cycles (whole cycle counts that fit: {measured[mem]})"
            )
        trace.changes.clear()
    env.stop_window()
    assert sum(window.offered) == window.cycles, "a cycle without a key in the last memory"
    env.log.info("cycles per word at SCRUB_TIMER %d with keys in every cycle: %s", KEYED_TIMER, measured)
    env.log.info("pass cycles at idle by SCRUB_INTERVAL: %s", totals)
    await traffic.stop()
    assert await env.csr_write(CSR_SCRUB_CONTROL, 0) == OKAY
    await check_counters(env)
    env.finish()


# WRITE-BACK AGAINST COMMANDS
TARGET_FIRST = 16
TARGET_SPACING = 8
TARGETS_PER_KIND = 32
OFFSET_STEP = 3
KINDS = ("write", "inject", "refused")


@cocotb.test()
async def scrub_writeback_meets_command(dut):
    """Next-hop words with a single-bit error, each met by a command sent at a swept time
    around its scrub: a MEM_WRITE, a MEM_INJECT of a second bit or a refused MEM_READ. The
    MEM_WRITE data always survives, an inject is never undone, and a command that posts no
    access never costs the write-back. The error log tells which came first."""
    env, _, _ = await start(dut, seed=7105)
    rng = env.rng
    targets = []
    for number in range(TARGETS_PER_KIND * len(KINDS)):
        kind = KINDS[number % len(KINDS)]
        addr = TARGET_FIRST + TARGET_SPACING * number
        offset = OFFSET_STEP * (number // len(KINDS)) + rng.randrange(OFFSET_STEP)
        entry = random_next_hop(rng)
        bit_a = rng.randrange(code_bits(MEM_NEXT_HOP))
        bit_b = rng.choice([bit for bit in range(code_bits(MEM_NEXT_HOP)) if bit != bit_a])
        targets.append(dict(kind=kind, addr=addr, offset=offset, clean=entry, bit_a=bit_a, bit_b=bit_b,
                            data=rng.getrandbits(32)))
    loader = TableLoader(env)
    await loader.run([nh_write(target["addr"], target["clean"]) for target in targets])
    await loader.run([mem_inject(MEM_NEXT_HOP, target["addr"], target["bit_a"]) for target in targets])

    # Fast to the route results, then one word per 64 cycles
    await scrub_on(env, interval=1)
    await wait_walk(env, walk_index(MEM_NEXT_HOP - 1, 300), 6 * WALK_START[MEM_NEXT_HOP], step=100)
    assert await env.csr_write(CSR_SCRUB_INTERVAL, 64) == OKAY
    entries = []
    for number, target in enumerate(targets):
        addr = target["addr"]
        ahead = walk_index(MEM_NEXT_HOP, addr) - await walk_now(env)
        assert ahead > 0, f"the scrubber passed target {addr} before its command was set up"
        await wait_walk(env, walk_index(MEM_NEXT_HOP, addr), 64 * ahead + 200, step=0)
        await env.clocks(target["offset"])
        if target["kind"] == "write":
            command = mem_write(MEM_NEXT_HOP, addr, target["data"], tag=0x7500 + number)
        elif target["kind"] == "inject":
            command = mem_inject(MEM_NEXT_HOP, addr, target["bit_b"], tag=0x7500 + number)
        else:
            command = mem_read(NO_MEMORY, addr, tag=0x7500 + number)
        record = env.send_command(command)
        await env.wait_event(record.done, 2000, f"completion of {command}")
        want = ST_BAD_COMMAND if target["kind"] == "refused" else ST_OK
        assert record.completion.status == want, f"{command} completed {record.completion.status_name}"
        await wait_walk(env, walk_index(MEM_NEXT_HOP, addr + 2), 1000, step=8)
        await pop_all(env, entries)
    assert await env.csr_write(CSR_SCRUB_CONTROL, 0) == OKAY
    await env.clocks(200)
    await pop_all(env, entries)

    # Events of each word
    addresses = {target["addr"] for target in targets}
    strays = [entry for entry in entries if entry["mem"] != MEM_NEXT_HOP or entry["addr"] not in addresses]
    assert not strays, f"log entries of words that held no error: {strays}"
    corrected_total = sum(entry["repeat"] for entry in entries if not entry["uncorrectable"])
    uncorrectable_total = sum(entry["repeat"] for entry in entries if entry["uncorrectable"])
    assert await env.csr_read(CSR_ECC_CORRECTED) == corrected_total
    assert await env.csr_read(CSR_ECC_UNCORRECTABLE) == uncorrectable_total

    outcomes = {}
    for number, target in enumerate(targets):
        addr, kind = target["addr"], target["kind"]
        mine = [entry for entry in entries if entry["addr"] == addr]
        corrected = sum(entry["repeat"] for entry in mine if not entry["uncorrectable"])
        uncorrectable = sum(entry["repeat"] for entry in mine if entry["uncorrectable"])
        sources = sorted({entry["source"] for entry in mine})
        clean = (target["clean"], secded.encode(target["clean"], mem_data_bits(MEM_NEXT_HOP)))
        label = f"{kind} of next hop {addr} sent {target['offset']} cycles after the word before it was done"
        if kind == "write":
            assert (corrected, uncorrectable) in ((0, 0), (1, 0)), f"{label}: events {mine}"
            outcome = "scrub first" if corrected else "command first"
            want = (target["data"], secded.encode(target["data"], mem_data_bits(MEM_NEXT_HOP)))
        elif kind == "inject":
            if (corrected, uncorrectable) == (1, 0) and sources == [SOURCE_SCRUB]:
                outcome, want = "written back before the inject", flipped(MEM_NEXT_HOP, [target["bit_b"]], *clean)
            elif (corrected, uncorrectable) == (2, 0):
                outcome, want = "write-back dropped", flipped(MEM_NEXT_HOP, [target["bit_a"], target["bit_b"]], *clean)
            elif (corrected, uncorrectable) == (1, 1) and sources == [SOURCE_COMMAND, SOURCE_SCRUB]:
                outcome, want = "inject first", flipped(MEM_NEXT_HOP, [target["bit_a"], target["bit_b"]], *clean)
            else:
                raise AssertionError(f"{label}: events {mine} fit no order of the inject and the scrub")
            env.model.head.words[(MEM_NEXT_HOP, addr)] = want
        else:
            assert (corrected, uncorrectable, sources) == (1, 0, [SOURCE_SCRUB]), f"{label}: events {mine}"
            outcome, want = "written back", clean
        outcomes.setdefault(kind, {}).setdefault(outcome, []).append(target["offset"])
        word = await read_word(env, MEM_NEXT_HOP, addr, tag=0x7600 + number)
        assert (word.data, word.check) == want, (
            f"{label}: word reads data {word.data:#x} check {word.check:#x}, expected {want[0]:#x} {want[1]:#x} "
            f"({outcome}, events {mine})"
        )
    env.log.info("outcomes by kind, with the send offsets: %s", outcomes)
    assert len(outcomes["write"]) == 2, f"the MEM_WRITE sweep did not straddle the scrub read: {outcomes['write']}"
    assert len(outcomes["inject"]) >= 2, f"the MEM_INJECT sweep did not straddle the scrub read: {outcomes['inject']}"
    await check_counters(env)
    env.finish()


# RESET
@cocotb.test()
async def scrub_reset_restart(dut):
    """A reset in mid-walk, with keys in flight and a forced bubble pending, returns every
    scrub register and error counter to its reset value, and the walk then starts again at
    address 0 of id 0, not where it stood."""
    env, _, _ = await start(dut, seed=7106)
    regions = await load_table(env)
    assert await env.csr_write(CSR_IRQ_ENABLE, IRQ_CORRECTED) == OKAY
    await TableLoader(env).run([mem_inject(MEM_TRIE_ROOT, 40, 5)])
    await scrub_on(env, interval=1, timer=40)
    await env.clocks(1500)
    traffic = Traffic(env, AimedKeys(env.rng, regions, tag_base=0x400)).start()
    await env.clocks(500)
    stood = position(await env.csr_read(CSR_SCRUB_POSITION))
    assert walk_index(*stood) > 100, f"the walk stood only at {stood}"
    assert await env.csr_read(CSR_ECC_CORRECTED) == 1
    await env.clocks(env.rng.randrange(3, 40))
    traffic.running = False
    await env.reset(wait_init=False)

    reset_values = {
        CSR_SCRUB_CONTROL: 0,
        CSR_SCRUB_INTERVAL: 64,
        CSR_SCRUB_TIMER: 0,
        CSR_SCRUB_POSITION: 0,
        CSR_SCRUB_PASSES: 0,
        CSR_ECC_CORRECTED: 0,
        CSR_ERRLOG_STATUS: 0,
        CSR_IRQ_STATUS: 0,
        CSR_IRQ_ENABLE: 0,
    }
    for register, value in reset_values.items():
        read = await env.csr_read(register)
        assert read == value, f"register {register:#05x} reads {read:#x} after reset, expected {value:#x}"
    await env.wait_init()

    # Errors at the start of the walk and where it stood
    mem, addr = stood
    beside = addr + 1 if addr + 1 < depth(mem) else addr - 1
    planted = [(MEM_TRIE_ROOT, 0), (MEM_TRIE_ROOT, 1), (mem, addr), (mem, beside)]
    await TableLoader(env).run([mem_inject(where[0], where[1], 9) for where in planted])
    await scrub_on(env, interval=300)
    begin = env.cycle
    while await env.csr_read(CSR_ECC_CORRECTED) < 2:
        assert env.cycle - begin < 1200, "fewer than two corrected scrub reads in 1200 cycles at SCRUB_INTERVAL 300"
    assert await env.csr_write(CSR_SCRUB_CONTROL, 0) == OKAY
    await env.clocks(100)
    found = [(entry["mem"], entry["addr"], entry["source"]) for entry in await pop_all(env, [])]
    assert found == [(MEM_TRIE_ROOT, 0, SOURCE_SCRUB), (MEM_TRIE_ROOT, 1, SOURCE_SCRUB)], (
        f"after reset the scrubber logged {found}, expected words 0 and 1 of id 0 first (it stood at {stood})"
    )
    for number, (where_mem, where_addr) in enumerate(planted[:2]):
        word = await read_word(env, where_mem, where_addr, tag=0x7700 + number)
        assert word.syndrome == 0 and word.data == 0, f"word {where_addr} of id 0 not written back after reset"
    await check_counters(env)
    env.finish()
