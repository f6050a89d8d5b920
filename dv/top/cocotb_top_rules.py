import bisect

import cocotb
from cocotb.triggers import FallingEdge

from builder import Route, TableLoader, colliding_host_addresses, random_next_hop
from env import UaruEnv
from pin_access import EdgeLog, PinCsr
from review_support import (
    ALLOCATORS,
    AimedKeys,
    Traffic,
    alloc_free,
    check_counters,
    errlog_entry,
    ipv4,
    key_to,
    service_times,
    stall_phases,
)
from uaru_model import (
    acl_root,
    acl_rule,
    acl_switch,
    counter_read,
    ecmp_group,
    ecmp_member,
    host_buckets,
    malformed,
    mem_inject,
    mem_read,
    mem_write,
    nh_write,
    route_add,
    route_del,
    route_mod,
    secded,
    sync,
)
from uaru_model.consts import (
    ALL_UNITS,
    CSR_ALLOC_FREE_BASE,
    CSR_BUBBLES,
    CSR_CONFIG,
    CSR_CONTROL,
    CSR_CUCKOO_MOVES,
    CSR_ECC_CORRECTED,
    CSR_ECC_UNCORRECTABLE,
    CSR_ERRLOG_ENTRY0,
    CSR_ERRLOG_ENTRY1,
    CSR_ERRLOG_POP,
    CSR_ERRLOG_STATUS,
    CSR_HOST_ROUTES,
    CSR_IRQ_ENABLE,
    CSR_IRQ_STATUS,
    CSR_LONG_PREFIX_ROUTES,
    CSR_MOVE_LIMIT,
    CSR_SCRUB_CONTROL,
    CSR_SCRUB_INTERVAL,
    CSR_SCRUB_PASSES,
    CSR_SCRUB_POSITION,
    CSR_STATUS,
    FAMILY_IPV4,
    FAMILY_IPV6,
    KIND_NEXT_HOP,
    LATENCY,
    MEM_HOST_SLOT0,
    MEM_NEXT_HOP,
    NUM_MEMS,
    OP_ROUTE_ADD,
    SIZES,
    ST_BAD_COMMAND,
    ST_OK,
    STATUS_CMD_BUSY,
    STATUS_CPL_STALLED,
    STATUS_INIT_DONE,
    mem_data_bits,
    mem_depth,
)

# Register values and fields of the specification
CONFIG_SMALL = 0x00014038
RESULT_FIFO_DEPTH = 64
CSR_BUCKET_BUDGET = 0x01C
MOVE_LIMIT_RESET = 8
BUCKET_BUDGET_RESET = 64
ALLOC_RESERVE = 127
IRQ_CORRECTED, IRQ_UNCORRECTABLE, IRQ_OVERFLOW = 1, 2, 4
UNCORRECTABLE_OVERFLOW, CORRECTED_OVERFLOW = 1 << 16, 1 << 17
SOURCE_KEY, SOURCE_COMMAND = 0, 1
HOST_BUCKETS = SIZES["small"]["host_buckets"]
FORCED_BUBBLE_LIMIT = 128
OTHER_COMMAND_LIMIT = 3_000

# Small-build column of the memory table, by memory id
SMALL_DEPTHS = {0: 512, 1: 256, 2: 256, 3: 512, 11: 512, 12: 1024, 13: 128, 14: 2048, 23: 16, 24: 16, 25: 128, 42: 256, 43: 1024}
SMALL_DEPTHS.update({mem: 256 for mem in range(4, 11)})
SMALL_DEPTHS.update({mem: 64 for mem in range(15, 23)})
SMALL_DEPTHS.update({mem: 256 for mem in range(26, 34)})
SMALL_DEPTHS.update({mem: 128 for mem in range(34, 42)})


async def setup(dut, seed, edges=True, **model_options):
    env = UaruEnv(dut, size="small", seed=seed, **model_options)
    log = EdgeLog(dut, env) if edges else None
    await env.start()
    return env, log, PinCsr(dut, env, log) if edges else None


async def finish(env):
    await env.drain()
    await check_counters(env)
    env.finish()


def alloc_depths():
    return SIZES["small"]["trie"][1:] + [SIZES["small"]["result"]]


async def accept(env, log, key):
    """Queue one key and return the edge of its acceptance."""
    count = len(log.edges["key"])
    env.send_keys([key])
    await env.wait_until(lambda: len(log.edges["key"]) > count, 500, "acceptance of a single key")
    return log.edges["key"][count]


def find_host_address(rng, vrf, predicate, base=10 << 24, length=8, limit=200_000):
    """An IPv4 address under base/length and its host buckets, with predicate(buckets) true."""
    for _ in range(limit):
        address = base | rng.getrandbits(32 - length)
        buckets = host_buckets(vrf, FAMILY_IPV4, address, HOST_BUCKETS)
        if predicate(buckets):
            return address, buckets
    raise AssertionError("no address with the wanted host buckets")


def codeword_syndrome(mem, data, check):
    return secded.decode(data, check, mem_data_bits(mem))[1]


# CONFIG
@cocotb.test()
async def config_register(dut):
    """CONFIG reads its small-build value."""
    env, _, _ = await setup(dut, seed=1001, edges=False)
    value = await env.csr_read(CSR_CONFIG)
    env.log.info("CONFIG %#010x", value)
    assert value == CONFIG_SMALL, f"CONFIG {value:#010x}, the small build reads {CONFIG_SMALL:#010x}"
    assert value & 0xFF == LATENCY, f"CONFIG.LATENCY {value & 0xFF}, expected {LATENCY}"
    assert (value >> 8) & 0xFF == RESULT_FIFO_DEPTH, f"result FIFO depth {(value >> 8) & 0xFF}"
    assert (value >> 16) & 1, "CONFIG bit 16 (small test build) clear"
    await finish(env)


# MEM_READ AT THE END OF EVERY MEMORY
@cocotb.test()
async def mem_read_last_word(dut):
    """MEM_READ of the last word of every memory id completes OK with the cleared word, and
    at the depth BAD_COMMAND."""
    env, _, _ = await setup(dut, seed=1002, edges=False)
    assert NUM_MEMS == len(SMALL_DEPTHS)
    failures = []
    tag = 0x100
    for mem in range(NUM_MEMS):
        depth = SMALL_DEPTHS[mem]
        assert mem_depth("small", mem, ALL_UNITS) == depth, f"model depth of memory {mem} differs from the table"
        last = await env.command(mem_read(mem, depth - 1, tag=tag))
        beyond = await env.command(mem_read(mem, depth, tag=tag + 1))
        tag += 2
        check, syndrome, corrected, uncorrectable = last.mem_read_fields()
        if last.status != ST_OK or last.beats != 5:
            failures.append(f"memory {mem} word {depth - 1}: {last.status_name} with {last.beats} beats")
        elif last.extra or check or syndrome or corrected or uncorrectable:
            failures.append(f"memory {mem} word {depth - 1}: data {last.extra:#x} check {check:#x}, not the cleared word")
        if beyond.status != ST_BAD_COMMAND or beyond.beats != 1:
            failures.append(f"memory {mem} word {depth}: {beyond.status_name} with {beyond.beats} beats, BAD_COMMAND expected")
    unbuilt = await env.command(mem_read(NUM_MEMS, 0, tag=tag))
    if unbuilt.status != ST_BAD_COMMAND:
        failures.append(f"memory {NUM_MEMS} word 0: {unbuilt.status_name}, BAD_COMMAND expected")
    for text in failures:
        env.log.error(text)
    assert not failures, f"{len(failures)} wrong MEM_READ completions, first: {failures[0]}"
    await finish(env)


# IRQ_STATUS AGAINST W1C
class SwitchedKeys:
    """Keys to the hot route with probability share, else to the cold one."""

    def __init__(self, rng, hot, cold):
        self.rng = rng
        self.hot = hot
        self.cold = cold
        self.share = 0.0
        self.tag = 0

    def __call__(self):
        route = self.hot if self.rng.random() < self.share else self.cold
        address = route.prefix | self.rng.getrandbits(32 - route.length)
        self.tag += 1
        return key_to(self.tag, route.vrf, FAMILY_IPV4, address, self.rng)


async def w1c_writes(env, pins, until, records, value=IRQ_CORRECTED):
    while env.cycle < until:
        records.append(await pins.write(CSR_IRQ_STATUS, value, at=env.cycle + 2 + env.rng.randint(0, 5)))


async def status_reads(env, pins, until, records):
    while env.cycle < until:
        value, response, edge = await pins.read(CSR_IRQ_STATUS, at=env.cycle + 2 + env.rng.randint(0, 7))
        assert response == 0
        records.append((edge, value))


def predicted_status(start_level, first, last, events, clears, clear_wins=False):
    """IRQ_STATUS bit 0 at the end of each cycle from first to last. clear_wins gives the
    opposite of the specification's rule, to show that the trace tells the two apart."""
    level = start_level
    levels = []
    for cycle in range(first, last + 1):
        if cycle in clears and not clear_wins:
            level = 0
        if cycle in events:
            level = 1
        if cycle in clears and clear_wins:
            level = 0
        levels.append(level)
    return levels


@cocotb.test()
async def irq_event_beats_clear(dut):
    """Corrected errors from keys against W1C writes of IRQ_STATUS bit 0."""
    env, log, pins = await setup(dut, seed=1003)
    loader = TableLoader(env)
    await loader.next_hops({index: random_next_hop(env.rng) for index in range(1, 9)})
    hot = Route(0, FAMILY_IPV4, 16, ipv4(10, 1, 0, 0), KIND_NEXT_HOP, 5)
    cold = Route(0, FAMILY_IPV4, 16, ipv4(10, 2, 0, 0), KIND_NEXT_HOP, 6)
    await loader.routes([hot, cold])
    assert (await env.command(mem_inject(MEM_NEXT_HOP, hot.index, 3, tag=0x10))).status == ST_OK
    assert await env.csr_write(CSR_IRQ_ENABLE, IRQ_CORRECTED) == 0
    assert await env.csr_write(CSR_IRQ_STATUS, 0xF) == 0
    corrected_before = await env.csr_read(CSR_ECC_CORRECTED)
    first_key = env.sb.keys_accepted

    maker = SwitchedKeys(env.rng, hot, cold)
    log.watch_irq()
    traffic = Traffic(env, maker, depth=64).start()
    writes, reads = [], []

    # Every key meets the error, then about one in three
    for share, cycles in ((1.0, 1_500), (0.3, 3_000)):
        maker.share = share
        await env.clocks(200)
        until = env.cycle + cycles
        reader = cocotb.start_soon(status_reads(env, pins, until, reads))
        await w1c_writes(env, pins, until, writes)
        await reader
    maker.share = 0.0
    await env.clocks(4 * LATENCY)
    await traffic.stop()
    end = env.cycle - 1

    # Write timing as the specification gives it
    for record in writes:
        assert record.response == 0
        assert record.b_rise == record.effect + 1, (
            f"W1C with handshakes at edges {record.aw_edge} and {record.w_edge}: bvalid rose at "
            f"{record.b_rise}, expected {record.effect + 1}"
        )

    # Event cycles are the hot keys' acceptance cycles plus a fixed delay that the
    # specification leaves open, so every delay up to 2 L is tried
    hot_cycles = sorted(
        record.accept_cycle
        for record in env.sb.records
        if record.number >= first_key and record.key.dst_addr >> 16 == hot.prefix >> 16
    )
    hot_set = set(hot_cycles)
    clears = {record.effect for record in writes}
    first, last = log.irq_start, end - 1
    observed = [log.irq_at(cycle + 1) for cycle in range(first, last + 1)]
    fits = []
    best = None
    for delay in range(2 * LATENCY + 1):
        events = {cycle + delay for cycle in hot_cycles}
        levels = predicted_status(log.irq_at(first), first, last, events, clears)
        wrong = [first + n for n, level in enumerate(levels) if level != observed[n]]
        if not wrong:
            fits.append(delay)
        if best is None or len(wrong) < len(best[1]):
            best = (delay, wrong)
    env.log.info("IRQ: %d hot keys, %d W1C writes, %d reads, event delays that fit: %s", len(hot_cycles), len(writes), len(reads), fits)
    assert fits, (
        f"no event delay explains irq under the rule: delay {best[0]} leaves {len(best[1])} wrong cycles, "
        f"first {best[1][:5]} (W1C effects near: {sorted(c for c in clears if abs(c - best[1][0]) < 8)})"
    )

    # The rule was met both ways
    delay = fits[0]
    events = {cycle + delay for cycle in hot_cycles}
    kept = sum(1 for cycle in clears if cycle in events)
    cleared = sum(1 for cycle in clears if cycle not in events and log.irq_at(cycle) == 1)
    env.log.info("IRQ: delay %d, %d clears met an event, %d cleared a set bit", delay, kept, cleared)
    assert kept > 20 and cleared > 20, f"only {kept} clears met an event and {cleared} cleared the bit"
    opposite = [
        delay
        for delay in range(2 * LATENCY + 1)
        if predicted_status(log.irq_at(first), first, last, {cycle + delay for cycle in hot_cycles}, clears, True) == observed
    ]
    assert not opposite, f"the trace also fits a W1C that wins over the event, with delays {opposite}"

    # Clears with an event in their cycle for every delay up to 2 L
    sure = [cycle for cycle in clears if all(cycle - lag in hot_set for lag in range(2 * LATENCY + 1))]
    assert len(sure) > 50, f"only {len(sure)} W1C writes fell inside a run of hot keys"
    for cycle in sure:
        assert log.irq_at(cycle + 1) == 1, f"W1C at the end of cycle {cycle} cleared bit 0 under an event in every cycle"

    # Reads show the register of the same cycle as irq
    for edge, value in reads:
        assert value == log.irq_at(edge + 1), f"IRQ_STATUS read at edge {edge} gave {value:#x}, irq then {log.irq_at(edge + 1)}"

    # irq against IRQ_STATUS and IRQ_ENABLE without events
    await env.drain()
    await accept(env, log, SwitchedKeys(env.rng, hot, hot)())
    await env.clocks(2 * LATENCY)
    assert log.irq_at(env.cycle - 1) == 1, "irq low after a corrected error with bit 0 enabled"
    record = await pins.write(CSR_IRQ_STATUS, IRQ_CORRECTED, strobe=0xE)
    await env.clocks(4)
    assert log.irq_at(record.effect + 2) == 1, "a W1C write with wstrb[0] clear cleared bit 0"
    record = await pins.write(CSR_IRQ_ENABLE, 0)
    await env.clocks(4)
    levels = [log.irq_at(record.effect + lag) for lag in (1, 2)]
    assert levels == [1, 0], f"irq {levels} one and two cycles after IRQ_ENABLE cleared, expected [1, 0]"
    assert await env.csr_read(CSR_IRQ_STATUS) == IRQ_CORRECTED, "IRQ_STATUS bit 0 lost while disabled"
    record = await pins.write(CSR_IRQ_ENABLE, IRQ_CORRECTED)
    await env.clocks(4)
    levels = [log.irq_at(record.effect + lag) for lag in (1, 2)]
    assert levels == [0, 1], f"irq {levels} one and two cycles after IRQ_ENABLE set, expected [0, 1]"
    record = await pins.write(CSR_IRQ_STATUS, IRQ_CORRECTED)
    await env.clocks(4)
    levels = [log.irq_at(record.effect + lag) for lag in (0, 1)]
    assert levels == [1, 0], f"irq {levels} at and after the W1C's cycle, expected [1, 0]"

    corrected = await env.csr_read(CSR_ECC_CORRECTED) - corrected_before
    assert corrected == len(hot_cycles) + 1, f"ECC_CORRECTED grew by {corrected}, {len(hot_cycles) + 1} keys read the word"
    await loader.run([nh_write(hot.index, random_next_hop(env.rng))])
    await finish(env)


# ERROR LOG
class ErrorLogBench:
    """Words and keys that put errors into the logs, each at a known cycle after its key."""

    def __init__(self, env, log, pins):
        self.env = env
        self.log = log
        self.pins = pins
        rng = env.rng
        self.fill = list(range(100, 117))  # next-hop words read by MEM_READ, uncorrectable
        self.fill_bits = {addr: (0, 1 + n) for n, addr in enumerate(self.fill)}
        self.corrected_word = 121
        self.route = Route(0, FAMILY_IPV4, 16, ipv4(10, 9, 0, 0), KIND_NEXT_HOP, 120)
        self.route_bits = (2, 7)

        # Two broken slots of one bucket for H keys and two corrected slots for G keys, in
        # buckets that X keys do not read. H and G keys have no route.
        quiet = ipv4(10, 200, 0, 0)
        self.h_address, self.h_buckets = find_host_address(rng, 0, lambda b: True, base=quiet, length=16)
        self.g_address, self.g_buckets = find_host_address(
            rng, 0, lambda b: b[0] != self.h_buckets[0] and b[1] != self.h_buckets[1], base=quiet, length=16
        )
        taken0 = {self.h_buckets[0], self.g_buckets[0]}
        taken1 = {self.h_buckets[1], self.g_buckets[1]}
        self.x_address, _ = find_host_address(
            rng, 0, lambda b: b[0] not in taken0 and b[1] not in taken1, base=self.route.prefix, length=16
        )
        self.h_slots = ((MEM_HOST_SLOT0, self.h_buckets[0], (4, 9)), (MEM_HOST_SLOT0 + 1, self.h_buckets[0], (5, 40)))
        self.g_slots = ((MEM_HOST_SLOT0 + 2, self.g_buckets[0], (3,)), (MEM_HOST_SLOT0 + 5, self.g_buckets[1], (6,)))

    async def load(self):
        env = self.env
        loader = TableLoader(env)
        await loader.next_hops({index: random_next_hop(env.rng) for index in range(1, 9)})
        await loader.routes([self.route])
        commands = [mem_inject(MEM_NEXT_HOP, addr, *self.fill_bits[addr]) for addr in self.fill]
        commands.append(mem_inject(MEM_NEXT_HOP, self.corrected_word, 11))
        commands.append(mem_inject(MEM_NEXT_HOP, self.route.index, *self.route_bits))
        for mem, bucket, bits in self.h_slots + self.g_slots:
            commands.append(mem_inject(mem, bucket, *bits))
        await loader.run(commands)

    def key(self, which):
        address = {"x": self.x_address, "h": self.h_address, "g": self.g_address}[which]
        return key_to(0x4000 + len(self.env.sb.records), 0, FAMILY_IPV4, address, self.env.rng)

    @staticmethod
    def syndrome(mem, bits):
        data = check = 0
        width = mem_data_bits(mem)
        for bit in bits:
            if bit < width:
                data ^= 1 << bit
            else:
                check ^= 1 << (bit - width)
        return codeword_syndrome(mem, data, check)

    def x_entry(self, repeat=1):
        return (MEM_NEXT_HOP, self.route.index, self.syndrome(MEM_NEXT_HOP, self.route_bits), 1, SOURCE_KEY, repeat)

    def fill_entry(self, addr):
        return (MEM_NEXT_HOP, addr, self.syndrome(MEM_NEXT_HOP, self.fill_bits[addr]), 1, SOURCE_COMMAND, 1)

    def slot_entry(self, slot, uncorrectable):
        mem, bucket, bits = slot
        return (mem, bucket, self.syndrome(mem, bits), uncorrectable, SOURCE_KEY, 1)

    async def clear(self):
        assert await self.env.csr_write(CSR_CONTROL, 1) == 0
        assert await self.env.csr_write(CSR_IRQ_STATUS, 0xF) == 0
        status = await self.env.csr_read(CSR_ERRLOG_STATUS)
        assert status == 0, f"ERRLOG_STATUS {status:#x} after ERRLOG_CLEAR"

    async def fill_log(self, count):
        records = await self.env.run_commands([mem_read(MEM_NEXT_HOP, addr, tag=0x300 + n) for n, addr in enumerate(self.fill[:count])])
        assert all(record.completion.status == ST_OK for record in records)

    async def status(self):
        return await self.env.csr_read(CSR_ERRLOG_STATUS)

    async def entries(self, limit=40):
        """Every entry, head first, popped one by one. Both logs end empty."""
        env = self.env
        found = []
        for _ in range(limit):
            status = await env.csr_read(CSR_ERRLOG_STATUS)
            if not status & 0xFFFF:
                break
            entry = errlog_entry(await env.csr_read(CSR_ERRLOG_ENTRY0), await env.csr_read(CSR_ERRLOG_ENTRY1))
            found.append((entry["mem"], entry["addr"], entry["syndrome"], entry["uncorrectable"], entry["source"], entry["repeat"]))
            assert await env.csr_write(CSR_ERRLOG_POP, 1) == 0
        low, high = await env.csr_read(CSR_ERRLOG_ENTRY0), await env.csr_read(CSR_ERRLOG_ENTRY1)
        assert (low, high) == (0, 0), f"ERRLOG_ENTRY0/1 read {low:#x} {high:#x} with both logs empty"
        return found

    async def arrival(self, which, counted):
        """Cycles from a key's acceptance to the cycle in which its error reaches the log,
        found with ERRLOG_STATUS reads aimed at the cycles after the acceptance."""

        async def seen(lag):
            await self.clear()
            accepted = await accept(self.env, self.log, self.key(which))
            value, _, edge = await self.pins.read(CSR_ERRLOG_STATUS, at=accepted + lag)
            await self.env.drain()
            return counted(value)

        low, high = 4, 2 * LATENCY + 32
        assert await seen(high), f"the error of a {which} key is not in the log {high} cycles after the key"
        assert not await seen(low), f"the error of a {which} key is in the log {low} cycles after the key"
        while high - low > 1:
            middle = (low + high) // 2
            if await seen(middle):
                high = middle
            else:
                low = middle
        return high

    async def aimed(self, which, address, value, lag):
        """A key, then a write whose action (at the end of the cycle in which bvalid rises)
        falls lag cycles after the key's acceptance."""
        accepted = await accept(self.env, self.log, self.key(which))
        record = await self.pins.write(address, value, at=accepted + lag - 2)
        assert record.b_rise == accepted + lag, (
            f"write of {address:#05x} aimed at bvalid rising {lag} cycles after the key rose {record.b_rise - accepted} after"
        )
        await self.env.drain()
        return record


def compare_entries(found, expected, what):
    assert found == expected, f"{what}: log entries\n{found}\nexpected\n{expected}"


@cocotb.test()
async def error_log_meets(dut):
    """ERRLOG_POP and ERRLOG_CLEAR in the cycle of a new error, and several errors in one cycle."""
    env, log, pins = await setup(dut, seed=1004, allow_ecc_error=True)
    bench = ErrorLogBench(env, log, pins)
    await bench.load()
    uncorrectable_count = lambda status: status & 0xFF
    x_lag = await bench.arrival("x", uncorrectable_count)
    h_lag = await bench.arrival("h", uncorrectable_count)
    env.log.info("errors reach the log %d cycles after an X key and %d after an H key", x_lag, h_lag)
    fill = bench.fill

    # Empty logs
    await bench.clear()
    assert await env.csr_write(CSR_ERRLOG_POP, 1) == 0
    assert await bench.status() == 0, "a pop of empty logs changed ERRLOG_STATUS"
    assert await bench.entries() == []

    # Pop of a full log
    for offset in (-1, 0, 1):
        await bench.clear()
        before = await env.csr_read(CSR_ECC_UNCORRECTABLE)
        await bench.fill_log(16)
        assert await bench.status() == 16, "16 distinct uncorrectable errors do not fill the log"
        await bench.aimed("x", CSR_ERRLOG_POP, 1, x_lag + offset)
        status = await bench.status()
        irq = await env.csr_read(CSR_IRQ_STATUS)
        expected = [bench.fill_entry(addr) for addr in fill[1:16]]
        if offset <= 0:
            expected.append(bench.x_entry())
            assert status == 16, f"pop {offset} cycles from the error: ERRLOG_STATUS {status:#x}, expected 16 entries"
            assert not irq & IRQ_OVERFLOW, f"pop {offset} cycles from the error set IRQ_STATUS bit 2"
        else:
            assert status == 15 | UNCORRECTABLE_OVERFLOW, f"pop after the error: ERRLOG_STATUS {status:#x}"
            assert irq & IRQ_OVERFLOW, "an error dropped by a full log did not set IRQ_STATUS bit 2"
        compare_entries(await bench.entries(), expected, f"full log popped {offset} cycles from an error")
        counted = await env.csr_read(CSR_ECC_UNCORRECTABLE) - before
        assert counted == 17, f"ECC_UNCORRECTABLE grew by {counted}, 17 errors"

    # Pop of a log holding the entry that repeats
    for offset in (-1, 0, 1):
        await bench.clear()
        await accept(env, log, bench.key("x"))
        await env.drain()
        assert await bench.status() == 1
        await bench.aimed("x", CSR_ERRLOG_POP, 1, x_lag + offset)
        expected = [bench.x_entry()] if offset <= 0 else []
        compare_entries(await bench.entries(), expected, f"one-entry log popped {offset} cycles from its repeat")

    # Clear of full logs with overflow
    for offset in (-1, 0, 1):
        await bench.clear()
        await bench.fill_log(17)
        assert (await env.command(mem_read(MEM_NEXT_HOP, bench.corrected_word, tag=0x320))).status == ST_OK
        status = await bench.status()
        assert status == 16 | (1 << 8) | UNCORRECTABLE_OVERFLOW, f"ERRLOG_STATUS {status:#x} before the clear"
        await bench.aimed("x", CSR_CONTROL, 1, x_lag + offset)
        status = await bench.status()
        expected = [bench.x_entry()] if offset <= 0 else []
        assert status == len(expected), f"clear {offset} cycles from an error: ERRLOG_STATUS {status:#x}"
        compare_entries(await bench.entries(), expected, f"clear {offset} cycles from an error")

    # Clear in the cycle of two errors
    for offset in (-1, 0, 1):
        await bench.clear()
        await accept(env, log, bench.key("x"))
        await env.drain()
        await bench.aimed("h", CSR_CONTROL, 1, h_lag + offset)
        status = await bench.status()
        if offset <= 0:
            assert status == 1 | UNCORRECTABLE_OVERFLOW, f"clear {offset} cycles from two errors: ERRLOG_STATUS {status:#x}"
            compare_entries(await bench.entries(), [bench.slot_entry(bench.h_slots[0], 1)], "clear against two errors")
        else:
            assert status == 0, f"clear after two errors: ERRLOG_STATUS {status:#x}"

    # Two uncorrectable errors in one cycle
    await bench.clear()
    before = await env.csr_read(CSR_ECC_UNCORRECTABLE)
    await accept(env, log, bench.key("h"))
    await env.drain()
    status = await bench.status()
    irq = await env.csr_read(CSR_IRQ_STATUS)
    assert status == 1 | UNCORRECTABLE_OVERFLOW, f"two uncorrectable errors in one cycle: ERRLOG_STATUS {status:#x}"
    assert irq == IRQ_UNCORRECTABLE | IRQ_OVERFLOW, f"IRQ_STATUS {irq:#x} after two uncorrectable errors in one cycle"
    assert await env.csr_read(CSR_ECC_UNCORRECTABLE) - before == 2
    compare_entries(await bench.entries(), [bench.slot_entry(bench.h_slots[0], 1)], "two uncorrectable errors")
    assert await bench.status() == UNCORRECTABLE_OVERFLOW, "pop cleared the overflow flag"

    # Two corrected errors in one cycle
    await bench.clear()
    before = await env.csr_read(CSR_ECC_CORRECTED)
    await accept(env, log, bench.key("g"))
    await env.drain()
    status = await bench.status()
    irq = await env.csr_read(CSR_IRQ_STATUS)
    assert status == (1 << 8) | CORRECTED_OVERFLOW, f"two corrected errors in one cycle: ERRLOG_STATUS {status:#x}"
    assert irq == IRQ_CORRECTED | IRQ_OVERFLOW, f"IRQ_STATUS {irq:#x} after two corrected errors in one cycle"
    assert await env.csr_read(CSR_ECC_CORRECTED) - before == 2
    compare_entries(await bench.entries(), [bench.slot_entry(bench.g_slots[0], 0)], "two corrected errors")

    # Pop of empty logs with an overflow flag set
    assert await bench.status() == CORRECTED_OVERFLOW
    assert await env.csr_write(CSR_ERRLOG_POP, 1) == 0
    assert await bench.status() == CORRECTED_OVERFLOW, "a pop of empty logs changed ERRLOG_STATUS"
    assert await bench.entries() == []
    await bench.clear()

    # Repair what the keys and reads met
    commands = [mem_write(MEM_NEXT_HOP, addr, 0) for addr in fill + [bench.corrected_word]]
    commands.append(nh_write(bench.route.index, random_next_hop(env.rng)))
    commands += [mem_write(mem, bucket, 0) for mem, bucket, _ in bench.h_slots + bench.g_slots]
    await TableLoader(env).run(commands)
    await finish(env)


# COMMAND BUFFERING
@cocotb.test()
async def command_buffering(dut):
    """Five commands and one more held whole against a stalled completion port, and one
    command held ahead of a running one."""
    env, log, pins = await setup(dut, seed=1005)
    rng = env.rng
    loader = TableLoader(env)
    await loader.next_hops({index: random_next_hop(rng) for index in range(1, 9)})
    await loader.routes([Route(0, FAMILY_IPV4, 8, ipv4(10, 0, 0, 0), KIND_NEXT_HOP, 1)])
    traffic = Traffic(env, AimedKeys(rng, [(0, FAMILY_IPV4, ipv4(10, 0, 0, 0), 8)]), depth=64).start()
    await env.clocks(200)

    # Completion port stalled from idle
    env.set_completion_backpressure(stall_phases(1 << 40, 0))
    await env.clocks(4)
    commands = [nh_write(1, random_next_hop(rng), tag=0x500 + n) for n in range(5)]
    commands.append(mem_write(MEM_NEXT_HOP, 1, random_next_hop(rng), tag=0x505))
    commands += [nh_write(1, random_next_hop(rng), tag=0x506 + n) for n in range(4)]
    lasts_before = len(log.edges["cmd_last"])
    records = [env.send_command(command) for command in commands]
    await env.clocks(3_000)
    lasts = log.edges["cmd_last"][lasts_before:]
    assert len(lasts) == 6, f"{len(lasts)} commands accepted against a stalled completion port, expected 6"
    sixth = records[5]
    beats = log.count("cmd", sixth.first_beat_cycle, sixth.last_beat_cycle)
    assert beats == 5 and sixth.last_beat_cycle == lasts[5], f"sixth command accepted with {beats} of 5 beats"
    status = await env.csr_read(CSR_STATUS)
    assert status & STATUS_CPL_STALLED and not status & STATUS_CMD_BUSY, f"STATUS {status:#x} with five completions held"
    assert not any(record.done.is_set() for record in records)
    assert str(dut.m_cpl_axis_tvalid.value) == "1", "no completion offered on the stalled port"

    env.set_completion_backpressure(None)
    await env.wait_until(lambda: all(record.done.is_set() for record in records), 20_000, "completions after the stall")
    moved = min(edge for edge in log.edges["cpl"] if edge > lasts[5])
    early = [edge for edge in log.edges["cmd_ready"] if lasts[5] < edge <= moved]
    assert not early, f"s_cmd_axis_tready high at edges {early[:4]} before the completion port moved at {moved}"
    assert records[6].first_beat_cycle > moved, "a seventh command was accepted before the completion port moved"
    floor = env.sb.keys_before_cycle(moved - LATENCY)
    points = [record.completion.commit_point for record in records]
    env.log.info("stalled port: commit points %s, %d keys accepted L cycles before the port moved", points, floor)
    assert all(point < floor for point in points[:5]), "one of the first five commands executed after the port moved"
    assert points[5] >= floor, f"the sixth command committed at {points[5]}, before the port moved"

    # One command held ahead of a running one
    commands = [
        route_add(30, FAMILY_IPV6, 64, 0x2001_0DB8_0001_0002 << 64, index=2, tag=0x600),
        mem_write(MEM_NEXT_HOP, 3, random_next_hop(rng), tag=0x601),
        route_add(31, FAMILY_IPV4, 24, ipv4(10, 7, 7, 0), index=3, tag=0x602),
        acl_rule(0, 5, FAMILY_IPV4, 0, tag=0x603),
        route_add(30, FAMILY_IPV6, 48, 0x2001_0DB8_0009 << 80, index=4, tag=0x604),
        nh_write(4, random_next_hop(rng), tag=0x605),
        route_add(31, FAMILY_IPV4, 20, ipv4(10, 8, 16, 0), index=5, tag=0x606),
        mem_write(MEM_NEXT_HOP, 6, random_next_hop(rng), tag=0x607),
        sync(tag=0x608),
    ]
    records = await env.run_commands(commands)
    accepted = env.sb.accept_cycles
    for number, record in enumerate(records[:-1]):
        following = records[number + 1]
        assert following.last_beat_cycle < record.presented_cycle, (
            f"command {following.command} not accepted whole while {record.command} executed"
        )
        point = record.completion.commit_point
        if number + 2 < len(records) and point > 0:
            later = records[number + 2]
            assert later.first_beat_cycle > accepted[point - 1], (
                f"{later.command} accepted in cycle {later.first_beat_cycle}, before the commit of {record.command} "
                f"(key {point - 1} accepted in cycle {accepted[point - 1]})"
            )
    ready = log.edges["cmd_ready"]
    for edge in log.edges["cmd_last"]:
        index = bisect.bisect_left(ready, edge + 1)
        assert index == len(ready) or ready[index] != edge + 1, (
            f"s_cmd_axis_tready high in the cycle after the last beat at edge {edge}"
        )
    await traffic.stop()
    await finish(env)


# CSR WRITE TIMING
@cocotb.test()
async def csr_write_visibility(dut):
    """Reads of a RW register around the cycle in which a write to it takes effect."""
    env, log, pins = await setup(dut, seed=1006)
    rng = env.rng
    covered = {}
    held_covered = set()
    for address, mask in ((CSR_MOVE_LIMIT, 0xF), (CSR_SCRUB_INTERVAL, 0xFFFF)):
        value = await env.csr_read(address)
        for aw_after, w_after in ((0, 0), (0, 2), (3, 0), (1, 1)):
            for offset in (-2, -1, 0, 1):
                old = value
                while value == old:
                    value = rng.randint(0, mask)
                at = env.cycle + 4
                effect = at + max(aw_after, w_after) + 1
                reader = cocotb.start_soon(pins.read(address, at=effect + offset))
                record = await pins.write(address, value, at=at, aw_after=aw_after, w_after=w_after)
                seen, response, edge = await reader
                label = f"register {address:#05x}, AW +{aw_after} W +{w_after}, read at effect {offset:+d}"
                assert record.response == 0 and response == 0
                assert record.b_rise == record.effect + 1, (
                    f"{label}: handshakes at {record.aw_edge} and {record.w_edge}, bvalid rose at {record.b_rise}"
                )
                want = value if edge >= record.effect else old
                assert seen == want, f"{label}: AR at edge {edge}, write takes effect at {record.effect}, read {seen:#x}, expected {want:#x}"
                covered[(address, edge - record.effect)] = covered.get((address, edge - record.effect), 0) + 1
                await env.clocks(3)

        # A write held behind the previous write's B response
        for offset in (-1, 0, 1):
            old = value
            first = old ^ 1
            value = (first + 2) & mask
            await FallingEdge(dut.clk)
            base = len(log.edges["b"])
            env.csr.write_if.b_channel.pause = True
            held = cocotb.start_soon(pins.write(address, first, b_index=base))
            await env.wait_until(lambda: str(dut.s_csr_axil_bvalid.value) == "1", 64, "bvalid of the held write")
            second = cocotb.start_soon(pins.write(address, value, at=env.cycle + 2, b_index=base + 1))
            await env.clocks(6)
            release = env.cycle + 1
            env.csr.write_if.b_channel.pause = False
            reader = cocotb.start_soon(pins.read(address, at=release + 2 + offset))
            held_record = await held
            record = await second
            seen, _, edge = await reader
            label = f"register {address:#05x} behind a held B response, read at {edge} (B transfer {held_record.b_edge})"
            assert record.b_rise == record.effect + 1, f"{label}: bvalid rose at {record.b_rise}, the write takes effect at {record.effect}"
            want = value if edge >= record.effect else (first if edge >= held_record.effect else old)
            assert seen == want, f"{label}: read {seen:#x}, expected {want:#x}"
            env.log.info(
                "%s: handshakes at %d and %d, takes effect at %d, read at effect %+d",
                label, record.aw_edge, record.w_edge, record.effect, edge - record.effect,
            )
            held_covered.add((address, edge - record.effect))
            await env.clocks(3)
    env.log.info("AR handshake offsets from the write's effect cycle: %s", sorted(covered.items()))
    for address in (CSR_MOVE_LIMIT, CSR_SCRUB_INTERVAL):
        for offset in (-1, 0):
            assert covered.get((address, offset)), f"no read of {address:#05x} at offset {offset} from a write's effect"
            assert (address, offset) in held_covered, f"no read of {address:#05x} at offset {offset} from a held write's effect"
    await env.csr_write(CSR_MOVE_LIMIT, MOVE_LIMIT_RESET)
    await finish(env)


# REGISTERS CHANGED BY COMMANDS
async def read_at_completion(env, pins, command, address):
    """Send a command and read address with the AR handshake in the cycle in which the
    command's completion tvalid rises. Returns (CommandRecord, value)."""
    dut = env.dut
    await env.wait_until(lambda: not env.sb.commands, 20_000, "completion of earlier commands")
    await env.clocks(2)
    assert str(dut.m_cpl_axis_tvalid.value) == "0"
    record = env.send_command(command)
    value, response, edge = await pins.read(address, when=lambda: str(dut.m_cpl_axis_tvalid.value) == "1")
    await env.wait_event(record.done, 20_000, f"completion of {command}")
    assert response == 0
    assert edge == record.presented_cycle, f"read aimed at the completion's tvalid rise at {record.presented_cycle} landed at {edge}"
    assert record.completion.status == ST_OK, f"{command} completed {record.completion.status_name}"
    return record, value


def cuckoo_routes(rng, vrf):
    """Eight host routes that fill both buckets of a ninth, which then needs exactly one
    move: four sharing its way-0 bucket (each with its own empty way-1 bucket), then four
    sharing both its buckets, which find way 0 full and go to way 1."""
    target, (bucket0, bucket1) = find_host_address(rng, vrf, lambda b: True)
    fillers = []
    used1 = {bucket1}
    while len(fillers) < 4:
        address, buckets = find_host_address(rng, vrf, lambda b: b[0] == bucket0 and b[1] not in used1)
        if address not in fillers and address != target:
            fillers.append(address)
            used1.add(buckets[1])
    while len(fillers) < 8:
        address, _ = find_host_address(rng, vrf, lambda b: b == (bucket0, bucket1), limit=2_000_000)
        if address not in fillers and address != target:
            fillers.append(address)
    return target, fillers


@cocotb.test()
async def registers_at_completion(dut):
    """HOST_ROUTES, LONG_PREFIX_ROUTES, CUCKOO_MOVES and ALLOC_FREE read in the cycle in which
    the completion's tvalid rises."""
    env, log, pins = await setup(dut, seed=1007)
    rng = env.rng
    depths = alloc_depths()
    free = await alloc_free(env)
    assert free == [depth - ALLOC_RESERVE for depth in depths], f"ALLOC_FREE after init {free}, expected depth - 127"
    loader = TableLoader(env)
    await loader.next_hops({index: random_next_hop(rng) for index in range(1, 17)})
    traffic = Traffic(env, AimedKeys(rng, [(9, FAMILY_IPV4, ipv4(10, 0, 0, 0), 8)], vrfs=[9]), depth=64).start()

    # Host routes and one cuckoo move
    target, fillers = cuckoo_routes(rng, 9)
    host6 = (0x2001_0DB8 << 96) | rng.getrandbits(64)
    long_prefixes = [(96, (0x2001_0DB8_0000_0001 << 64) | (0xABCD << 32)), (72, (0x2001_0DB8_0000_0002 << 64) | (0x5A << 56))]
    regions = [(9, FAMILY_IPV4, address, 32) for address in fillers + [target]]
    regions += [(9, FAMILY_IPV6, host6, 128)] + [(9, FAMILY_IPV6, prefix, length) for length, prefix in long_prefixes]
    traffic.make_key = AimedKeys(rng, regions, vrfs=[9])
    for count, address in enumerate(fillers, start=1):
        _, value = await read_at_completion(env, pins, route_add(9, FAMILY_IPV4, 32, address, index=count), CSR_HOST_ROUTES)
        assert value == count, f"HOST_ROUTES {value} at the completion of host route {count}"
    _, value = await read_at_completion(env, pins, route_add(9, FAMILY_IPV4, 32, target, index=9), CSR_CUCKOO_MOVES)
    assert value == 1, f"CUCKOO_MOVES {value} at the completion of an insert that needs one move"
    assert await env.csr_read(CSR_CUCKOO_MOVES) == 1
    assert await env.csr_read(CSR_HOST_ROUTES) == 9
    _, value = await read_at_completion(env, pins, route_del(9, FAMILY_IPV4, 32, fillers[0]), CSR_HOST_ROUTES)
    assert value == 8, f"HOST_ROUTES {value} at the completion of a host route delete"
    _, value = await read_at_completion(env, pins, route_add(9, FAMILY_IPV6, 128, host6, index=10), CSR_HOST_ROUTES)
    assert value == 9, f"HOST_ROUTES {value} at the completion of an IPv6 host route add"

    # Long-prefix routes
    for count, (length, prefix) in enumerate(long_prefixes, start=1):
        command = route_add(9, FAMILY_IPV6, length, prefix, index=10 + count)
        _, value = await read_at_completion(env, pins, command, CSR_LONG_PREFIX_ROUTES)
        assert value == count, f"LONG_PREFIX_ROUTES {value} at the completion of long-prefix add {count}"
    length, prefix = long_prefixes[0]
    _, value = await read_at_completion(env, pins, route_del(9, FAMILY_IPV6, length, prefix), CSR_LONG_PREFIX_ROUTES)
    assert value == 1, f"LONG_PREFIX_ROUTES {value} at the completion of a long-prefix delete"

    # Blocks taken by the first route of a VRF, which detaches nothing
    for number, allocator in enumerate((0, 1, 2, 10)):
        vrf = 20 + number
        address = CSR_ALLOC_FREE_BASE + 4 * allocator
        before = await env.csr_read(address)
        _, value = await read_at_completion(env, pins, route_add(vrf, FAMILY_IPV4, 24, ipv4(10, 1, 2, 0), index=12), address)
        await env.clocks(400)
        after = await env.csr_read(address)
        env.log.info("ALLOC_FREE[%d]: %d before, %d at the completion, %d later", allocator, before, value, after)
        assert value == after, f"ALLOC_FREE[{allocator}] read {value} at the completion and {after} later"
        assert after < before, f"ALLOC_FREE[{allocator}] did not fall for a /24 in an empty VRF"
    await traffic.stop()
    await finish(env)


# FORCED BUBBLES AFTER A DELETE
@cocotb.test()
async def bubbles_after_delete(dut):
    """The bubbles of a trie route delete stop within 128 clocks of its completion."""
    env, log, pins = await setup(dut, seed=1008)
    rng = env.rng
    vrf = 4
    loader = TableLoader(env)
    await loader.next_hops({index: random_next_hop(rng) for index in range(1, 9)})
    routes = [
        Route(vrf, FAMILY_IPV4, 16, ipv4(10, 4, 0, 0), KIND_NEXT_HOP, 1),
        Route(vrf, FAMILY_IPV4, 24, ipv4(10, 4, 2, 0), KIND_NEXT_HOP, 2),
        Route(vrf, FAMILY_IPV4, 25, ipv4(10, 4, 2, 128), KIND_NEXT_HOP, 3),
        Route(vrf, FAMILY_IPV4, 30, ipv4(10, 4, 2, 196), KIND_NEXT_HOP, 4),
        Route(vrf, FAMILY_IPV6, 64, 0x2001_0DB8_0004_0001 << 64, KIND_NEXT_HOP, 5),
        Route(vrf, FAMILY_IPV6, 40, 0x2001_0DB8_04 << 88, KIND_NEXT_HOP, 6),
    ]
    await loader.routes(routes)
    regions = [(route.vrf, route.family, route.prefix, route.length) for route in routes]
    traffic = Traffic(env, AimedKeys(rng, regions, vrfs=[vrf]), depth=64).start()
    await env.clocks(300)
    for route in [routes[3], routes[2], routes[4], routes[1], routes[5], routes[0]]:
        window = env.start_window()
        (record,) = await env.run_commands([route_del(route.vrf, route.family, route.length, route.prefix, tag=0x700)])
        assert record.completion.status == ST_OK
        rise = record.presented_cycle
        early, _, _ = await pins.read(CSR_BUBBLES, at=rise + FORCED_BUBBLE_LIMIT + 1)
        free_early = [(await pins.read(CSR_ALLOC_FREE_BASE + 4 * index))[0] for index in range(ALLOCATORS)]
        await env.clocks(rise + 1_200 - env.cycle)
        late, _, _ = await pins.read(CSR_BUBBLES)
        free_late = [(await pins.read(CSR_ALLOC_FREE_BASE + 4 * index))[0] for index in range(ALLOCATORS)]
        env.stop_window()
        held = [
            window.first_cycle + index
            for index in range(window.cycles)
            if window.offered[index] and not window.accepted[index]
        ]
        after = [cycle for cycle in held if cycle > rise]
        offered = sum(window.offered[rise + FORCED_BUBBLE_LIMIT + 1 - window.first_cycle :])
        span = window.first_cycle + window.cycles - (rise + FORCED_BUBBLE_LIMIT + 1)
        label = f"delete of /{route.length} (family {route.family})"
        env.log.info(
            "%s: completion tvalid at %d, %d held keys after it, last at %s, BUBBLES %d then %d",
            label, rise, len(after), after[-1] - rise if after else None, early, late,
        )
        assert offered >= 0.9 * span, f"{label}: keys offered in only {offered} of {span} cycles"
        assert not after or after[-1] <= rise + FORCED_BUBBLE_LIMIT, (
            f"{label}: a key held {after[-1] - rise} cycles after the completion's tvalid rose"
        )
        assert early == late, f"{label}: BUBBLES rose from {early} to {late} after {FORCED_BUBBLE_LIMIT} clocks"
        assert free_early == free_late, f"{label}: ALLOC_FREE changed from {free_early} to {free_late}"
    free = await alloc_free(env)
    assert free == [depth - ALLOC_RESERVE for depth in alloc_depths()], f"ALLOC_FREE {free} with every trie route deleted"
    await traffic.stop()
    await finish(env)


# SERVICE TIME OF ONE COMMAND
def host_route_add(command):
    if command.opcode != OP_ROUTE_ADD:
        return False
    length, family = command.payload & 0xFF, (command.payload >> 8) & 1
    return length == (32 if family == FAMILY_IPV4 else 128)


def host_bound(budget, moves):
    return 64 * max(budget, 2) + 48 * moves + 400


def unique_routes(rng, vrfs, count, family, length, taken):
    routes = []
    width = 32 if family == FAMILY_IPV4 else 128
    while len(routes) < count:
        if family == FAMILY_IPV4:
            prefix = (10 << 24) | rng.getrandbits(24)
        else:
            prefix = (0x2001_0DB8 << 96) | rng.getrandbits(96)
        prefix = (prefix >> (width - length)) << (width - length)
        route = Route(rng.choice(vrfs), family, length, prefix, KIND_NEXT_HOP, rng.randint(1, 64))
        if route.ident() not in taken:
            taken.add(route.ident())
            routes.append(route)
    return routes


def clustered_hosts(rng, vrf, ways0, ways1, count, taken):
    routes = []
    for address in colliding_host_addresses(rng, vrf, HOST_BUCKETS, set(ways0), set(ways1), count):
        route = Route(vrf, FAMILY_IPV4, 32, address, KIND_NEXT_HOP, rng.randint(1, 64))
        taken.add(route.ident())
        routes.append(route)
    return routes


@cocotb.test()
async def command_time_bound(dut):
    """Service time of every command under full key rate against the bounds of the
    specification, at the reset values and at the largest MOVE_LIMIT and BUCKET_BUDGET."""
    env, _, _ = await setup(dut, seed=1009, edges=False, allow_table_full=True, allow_out_of_memory=True)
    rng = env.rng
    vrfs = [0, 1, 2, 3]
    await TableLoader(env).next_hops({index: random_next_hop(rng) for index in range(1, 65)})
    assert await env.csr_read(CSR_MOVE_LIMIT) == MOVE_LIMIT_RESET
    assert await env.csr_read(CSR_BUCKET_BUDGET) == BUCKET_BUDGET_RESET
    regions = [(vrf, FAMILY_IPV4, ipv4(10, 0, 0, 0), 8) for vrf in vrfs]
    regions += [(vrf, FAMILY_IPV6, 0x2001_0DB8 << 96, 32) for vrf in vrfs]
    traffic = Traffic(env, AimedKeys(rng, regions, vrfs=vrfs), depth=64).start()
    await env.clocks(200)
    first = len(env.sb.completed)

    taken = set()
    trie = unique_routes(rng, vrfs, 24, FAMILY_IPV4, 24, taken) + unique_routes(rng, vrfs, 8, FAMILY_IPV4, 12, taken)
    trie += unique_routes(rng, vrfs, 10, FAMILY_IPV6, 48, taken) + unique_routes(rng, vrfs, 4, FAMILY_IPV6, 64, taken)
    long_prefix = unique_routes(rng, vrfs, 10, FAMILY_IPV6, 96, taken)

    # Host routes crowded into 8 + 8 buckets (64 slots) reach the search and TABLE_FULL
    # after a few dozen inserts
    order = list(range(HOST_BUCKETS))
    rng.shuffle(order)
    hosts = clustered_hosts(rng, 1, order[:8], order[8:16], 72, taken)
    hosts += unique_routes(rng, vrfs, 30, FAMILY_IPV6, 128, taken)
    commands = [route.add() for route in trie + long_prefix]
    commands += [ecmp_member(10 + n, 1 + n) for n in range(4)] + [ecmp_group(2, 10, 4)]
    commands += [route.add() for route in hosts]
    commands += [route_mod(r.vrf, r.family, r.length, r.prefix, index=7) for r in trie[:6] + long_prefix[:3] + hosts[:6]]
    commands += [route_del(r.vrf, r.family, r.length, r.prefix) for r in trie[6:16] + long_prefix[3:6] + hosts[6:30]]
    commands += [
        mem_read(MEM_HOST_SLOT0 + 3, 5),
        mem_read(0, 7),
        mem_inject(MEM_NEXT_HOP, 900, 4),
        mem_write(MEM_NEXT_HOP, 900, 0),
        counter_read(43, 3),
        counter_read(42, 9, clear=True),
        acl_root(3, 1, 0),
        acl_switch(3),
        acl_switch(3),
        nh_write(64, random_next_hop(rng)),
        malformed(nh_write(63, 0), beats=2),
        sync(),
    ]
    for start in range(0, len(commands), 16):
        chunk = commands[start : start + 16]
        await env.run_commands(chunk, limit=2 * host_bound(BUCKET_BUDGET_RESET, MOVE_LIMIT_RESET) * len(chunk))

    # The largest values, for host routes crowded into other buckets
    await env.wait_until(lambda: not env.sb.commands, 20_000, "completion of the commands")
    assert await env.csr_write(CSR_MOVE_LIMIT, 15) == 0
    assert await env.csr_write(CSR_BUCKET_BUDGET, 255) == 0
    middle = len(env.sb.completed)
    hosts = clustered_hosts(rng, 2, order[16:24], order[24:32], 66, taken)
    limit = 2 * host_bound(255, 15)
    for number, route in enumerate(hosts):
        record = env.send_command(route.add(tag=0x900 + number))
        await env.wait_until(lambda: record.done.is_set(), limit, f"completion of {record.command}, twice its bound")
    assert await env.csr_write(CSR_MOVE_LIMIT, MOVE_LIMIT_RESET) == 0
    assert await env.csr_write(CSR_BUCKET_BUDGET, BUCKET_BUDGET_RESET) == 0

    failures = []
    longest = {}
    for part, records, budget, moves in (
        ("reset values", env.sb.completed[first:middle], BUCKET_BUDGET_RESET, MOVE_LIMIT_RESET),
        ("largest values", env.sb.completed[middle:], 255, 15),
    ):
        bound = host_bound(budget, moves)
        for record, clocks in service_times(records):
            host = host_route_add(record.command)
            limit = bound if host else OTHER_COMMAND_LIMIT
            name = "host ROUTE_ADD" if host else record.command.name
            key = (part, name, record.completion.status_name)
            longest[key] = max(longest.get(key, 0), clocks)
            if clocks > limit:
                failures.append(f"{part}: {record.command} completed {record.completion.status_name} after {clocks} clocks, bound {limit}")
    for key, clocks in sorted(longest.items()):
        env.log.info("longest service time, %s, %s %s: %d clocks", *key, clocks)
    for text in failures[:10]:
        env.log.error(text)
    statuses = [record.completion.status_name for record in env.sb.completed[first:] if host_route_add(record.command)]
    env.log.info("host adds: %d OK, %d TABLE_FULL", statuses.count("OK"), statuses.count("TABLE_FULL"))
    assert not failures, f"{len(failures)} commands over their service-time bound, first: {failures[0]}"
    await traffic.stop()
    await finish(env)


# SCRUBBER ENABLED IN THE FIRST CYCLE AFTER RESET
@cocotb.test()
async def scrub_enabled_during_init(dut):
    """SCRUB_CONTROL.ENABLE written in the first cycle after reset: no scrub read before
    STATUS.INIT_DONE."""
    env = UaruEnv(dut, size="small", seed=1010)
    log = EdgeLog(dut, env)
    pins = PinCsr(dut, env, log)
    await env.start(wait_init=False)
    release = env.cycle
    record = await pins.write(CSR_SCRUB_CONTROL, 1, immediate=True)
    accepted = max(record.aw_edge, record.w_edge)
    env.log.info("SCRUB_CONTROL written: reset released after edge %d, handshakes at %d and %d", release, record.aw_edge, record.w_edge)
    assert accepted - (release + 1) < 4, f"write presented in the first cycle after reset accepted at edge {accepted}"
    assert (await pins.write(CSR_SCRUB_INTERVAL, 1)).response == 0

    # Status and scrub registers in turn until init is done
    readings = []
    while True:
        status, _, status_edge = await pins.read(CSR_STATUS)
        readings.append(("STATUS", status_edge, status))
        if status & STATUS_INIT_DONE:
            break
        for address, name in ((CSR_SCRUB_POSITION, "SCRUB_POSITION"), (CSR_SCRUB_PASSES, "SCRUB_PASSES")):
            value, _, edge = await pins.read(address)
            readings.append((name, edge, value))
        if env.cycle - release > 10_000:
            raise AssertionError("STATUS.INIT_DONE not set 10,000 cycles after reset")
    undone = max(edge for name, edge, value in readings if name == "STATUS" and not value & STATUS_INIT_DONE)
    early = [(name, edge, value) for name, edge, value in readings if name != "STATUS" and edge <= undone and value]
    env.log.info("init done between edges %d and %d, %d scrub register reads before", undone, status_edge, len(readings))
    assert len(readings) > 100
    assert not early, f"scrub registers moved before init was done: {early[:4]}"
    assert log.first_key_ready is None or log.first_key_ready > undone

    # The scrubber runs once init is done, and the words it reads were all cleared
    await env.wait_init()
    assert await env.csr_read(CSR_SCRUB_CONTROL) == 1
    await env.clocks(3_000)
    position = await env.csr_read(CSR_SCRUB_POSITION)
    assert position, "SCRUB_POSITION did not move after init with the scrubber enabled"
    errors = [await env.csr_read(address) for address in (CSR_ECC_CORRECTED, CSR_ECC_UNCORRECTABLE, CSR_ERRLOG_STATUS)]
    assert errors == [0, 0, 0], f"ECC_CORRECTED, ECC_UNCORRECTABLE, ERRLOG_STATUS {errors} after scrubbing cleared tables"
    assert await env.csr_write(CSR_SCRUB_CONTROL, 0) == 0
    await finish(env)
