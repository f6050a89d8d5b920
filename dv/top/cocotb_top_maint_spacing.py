"""Maintenance reads that meet on the read path: a counter read beside a long-prefix repair, and raw
reads of other memories while the scrubber walks the counters."""

import cocotb
from cocotb.triggers import RisingEdge

from builder import Route, TableLoader, random_next_hop
from env import UaruEnv
from review_support import key_to, service_times
from uaru_model import counter_read, mem_inject, mem_read, mem_write, secded
from uaru_model.consts import (
    ALL_UNITS,
    CSR_ECC_CORRECTED,
    CSR_ECC_UNCORRECTABLE,
    CSR_SCRUB_CONTROL,
    CSR_SCRUB_INTERVAL,
    CSR_SCRUB_POSITION,
    CSR_STATUS,
    FAMILY_IPV4,
    FAMILY_IPV6,
    KIND_NEXT_HOP,
    MEM_LP_ARRAY,
    MEM_LP_GOLDEN,
    MEM_NH_COUNTER,
    MEM_RULE_COUNTER,
    OPCODE_NAMES,
    SIZES,
    ST_OK,
    mem_data_bits,
    mem_depth,
)
from uaru_model.hostlp import LONG_PREFIX_BITS

SIZE = "small"
OKAY = 0

# Service-time bound of every command other than a host ROUTE_ADD, and its allowances
COMMAND_LIMIT = 3_000
SCRUB_WAIT_ALLOWANCE = 64
REPAIR_ACCESS_ALLOWANCE = 8
REPAIR_ACCESSES = 2  # golden read and array write
WATCHDOG_FACTOR = 2

# Counter read beside a repair
NEXT_HOPS = 8
ROUTE_NEXT_HOP = 2
COUNTER_INDEX = 2
KEY_SHARE = 0.36  # chance per cycle with the source empty, about 0.3 offered
INJECT_TO_KEY = 20
OFFSETS = range(4, 12)
COUNTER_MEMS = (MEM_RULE_COUNTER, MEM_NH_COUNTER)
SWEEPS = 6
LP_ENTRIES = SIZES[SIZE]["long_prefix"]

# Raw reads while the scrubber walks the counters
READ_MEMS = tuple(range(MEM_RULE_COUNTER))
PLANTED_WORDS = 2
SCRUB_PASSES = 2
PASS_LIMIT = 120_000
POSITION_POLL = 256


def position(value):
    return (value >> 24) & 0x3F, value & 0xFFFFFF


def check_bounds(env, bounds):
    """Every completed command against its bound, bounds[n] for command number n."""
    failures = []
    longest = {}
    for record, clocks in service_times(env.sb.completed):
        bound = bounds[record.number]
        name = OPCODE_NAMES.get(record.command.opcode, "?")
        longest[name] = max(longest.get(name, 0), clocks)
        if clocks > bound:
            failures.append(f"command {record.number} ({record.command}) took {clocks} clocks, bound {bound}")
    for name, clocks in sorted(longest.items()):
        env.log.info("longest service time of %s: %d clocks", name, clocks)
    assert not failures, f"{len(failures)} commands over their service-time bound, first: {failures[0]}"


async def run_bounded(env, command, bound, bounds, what):
    """Send one command and wait for its completion for twice its bound. A command that never
    completes fails with the STATUS read at the watchdog."""
    record = env.send_command(command)
    bounds[record.number] = bound
    limit = WATCHDOG_FACTOR * bound
    await env.wait_until(lambda: record.last_beat_cycle is not None, limit, f"last beat of {what}")
    while not record.done.is_set():
        waited = env.cycle - record.last_beat_cycle
        if waited >= limit:
            status = await env.csr_read(CSR_STATUS)
            raise AssertionError(
                f"watchdog: {what} ({command}) has no completion {waited} cycles after its last beat "
                f"in cycle {record.last_beat_cycle}, STATUS reads {status:#x}, bound {bound}"
            )
        await env.clocks(1)
    completion = record.completion
    assert completion.status == ST_OK, f"{what} ({command}) completed {completion.status_name}"
    return record


# COUNTER READ BESIDE A LONG-PREFIX REPAIR
class SparseKeys:
    """IPv4 keys offered in about KEY_SHARE of the cycles, so that idle intake cycles leave
    bubbles at every stage. A key put in urgent goes out next. At most one key waits in the
    source behind the one on the port."""

    def __init__(self, env):
        self.env = env
        self.rng = env.rng
        self.running = True
        self.urgent = []
        self.sent = []  # records of the urgent keys
        self.tag = 0
        self.offered = 0
        self.first_cycle = env.cycle

    def key(self, family):
        width = 32 if family == FAMILY_IPV4 else 128
        key = key_to(self.tag, 0, family, self.rng.getrandbits(width), self.rng)
        self.tag += 1
        return key

    async def run(self):
        source = self.env.key_source
        while self.running:
            await RisingEdge(self.env.dut.clk)
            if not source.empty():
                continue
            if self.urgent:
                self.env.send_keys([self.urgent.pop(0)])
                self.sent.append(self.env.sb.sent_keys[-1])
            elif self.rng.random() < KEY_SHARE:
                self.env.send_keys([self.key(FAMILY_IPV4)])
            else:
                continue
            self.offered += 1

    def accepted(self, index):
        """Acceptance cycle of urgent key index, None until it is accepted."""
        return self.sent[index].accept_cycle if index < len(self.sent) else None

    def share(self):
        return self.offered / max(1, self.env.cycle - self.first_cycle)


@cocotb.test()
async def counter_read_beside_repair(dut):
    """Sparse IPv4 keys with the scrubber off. Each round plants a single-bit error in one
    long-prefix compare entry, offers one IPv6 key that meets it and starts its repair, and
    sends COUNTER_READ of next-hop or rule counter 2, with or without clear, 4 to 11 cycles after
    that key. Every command must complete OK within the specification's bound, each counter word
    must equal the model's, and the entry must read back clean with its golden data."""
    env = UaruEnv(dut, size=SIZE, seed=6061, max_cycles=400_000)
    await env.start()
    rng = env.rng
    bounds = {}
    assert await env.csr_read(CSR_SCRUB_CONTROL) == 0

    # Table
    loader = TableLoader(env)
    await loader.next_hops({index: random_next_hop(rng) for index in range(NEXT_HOPS)})
    await loader.routes([Route(0, family, 0, 0, KIND_NEXT_HOP, ROUTE_NEXT_HOP) for family in (FAMILY_IPV4, FAMILY_IPV6)])
    for record in env.sb.completed:
        bounds[record.number] = COMMAND_LIMIT
    corrected_before = await env.csr_read(CSR_ECC_CORRECTED)
    first_key = env.sb.keys_accepted

    keys = SparseKeys(env)
    cocotb.start_soon(keys.run())
    await env.clocks(200)

    # Rounds
    round_bound = COMMAND_LIMIT + REPAIR_ACCESS_ALLOWANCE * REPAIR_ACCESSES
    plan = [(offset, mem, clear) for offset in OFFSETS for mem in COUNTER_MEMS for clear in (False, True)] * SWEEPS
    rng.shuffle(plan)
    lag = 2
    seen = {}
    counter_reads = 0
    for number, (offset, mem, clear) in enumerate(plan):
        entry = rng.randrange(LP_ENTRIES)
        bit = rng.randrange(LONG_PREFIX_BITS)
        await run_bounded(env, mem_inject(MEM_LP_ARRAY, entry, bit, tag=number), round_bound, bounds, "MEM_INJECT")
        await env.clocks(INJECT_TO_KEY)

        # One IPv6 key meets the error at stage 6
        keys.urgent.append(keys.key(FAMILY_IPV6))
        await env.wait_until(lambda: keys.accepted(number) is not None, 200, "acceptance of the IPv6 key")
        accepted = keys.accepted(number)

        # Counter read the chosen cycles after that key
        await env.clocks(max(0, accepted + offset - lag - env.cycle))
        sent = env.cycle
        command = counter_read(mem, COUNTER_INDEX, clear=clear, tag=number)
        what = f"round {number} COUNTER_READ (entry {entry} bit {bit}, IPv6 key accepted in cycle {accepted})"
        record = await run_bounded(env, command, round_bound, bounds, what)
        counter_reads += 1
        lag = record.last_beat_cycle - sent
        spacing = record.last_beat_cycle - accepted
        seen[spacing] = seen.get(spacing, 0) + 1
        if number < 4 or spacing != offset:
            env.log.info(
                "round %d: entry %d bit %d, key in cycle %d, %s %d cycles after it, value %s",
                number, entry, bit, accepted, command, spacing, record.completion.counter_value(),
            )

        # The entry was repaired from its golden word
        read = await run_bounded(env, mem_read(MEM_LP_ARRAY, entry, tag=number), round_bound, bounds, "MEM_READ")
        check, syndrome, _, _ = read.completion.mem_read_fields()
        golden = secded.decode(*env.model.head.word(MEM_LP_GOLDEN, entry), LONG_PREFIX_BITS)[0]
        assert (read.completion.extra, check, syndrome) == (golden, secded.encode(golden, LONG_PREFIX_BITS), 0), (
            f"round {number}: compare entry {entry} reads data {read.completion.extra:#x} check {check:#x} "
            f"syndrome {syndrome:#x} after its repair, golden data {golden:#x}"
        )
        await env.clocks(rng.randint(0, 40))

    keys.running = False
    await env.drain()
    env.log.info("keys offered in %.2f of the cycles, %d keys", keys.share(), env.sb.keys_accepted - first_key)
    env.log.info("COUNTER_READ spacing after the IPv6 key (cycles: rounds): %s", dict(sorted(seen.items())))
    assert set(OFFSETS) <= set(seen), f"spacings {sorted(seen)} do not cover {list(OFFSETS)}"
    check_bounds(env, bounds)

    # One corrected event per IPv6 key, none uncorrectable
    fewest, most = env.model.long_prefix_event_bounds()
    corrected = await env.csr_read(CSR_ECC_CORRECTED) - corrected_before
    assert fewest <= corrected <= most, f"ECC_CORRECTED rose by {corrected}, the model expects {fewest} to {most}"
    assert await env.csr_read(CSR_ECC_UNCORRECTABLE) == 0
    env.finish()
    assert env.model.counter_reads_checked == counter_reads, (
        f"{env.model.counter_reads_checked} of {counter_reads} counter reads checked against the model"
    )


# RAW READS WHILE THE SCRUBBER WALKS THE COUNTERS
@cocotb.test()
async def mem_read_beside_counter_scrub(dut):
    """No keys, SCRUB_INTERVAL 0 and the scrubber on. While SCRUB_POSITION is in the rule or
    next-hop counters, MEM_READ of words of the other memories, one after another. Each must
    complete OK within the specification's bound with the word the model holds."""
    env = UaruEnv(dut, size=SIZE, seed=6062, max_cycles=600_000)
    await env.start()
    rng = env.rng
    bounds = {}
    bound = COMMAND_LIMIT + SCRUB_WAIT_ALLOWANCE

    # Planted words, so that a read that returns another word's data is seen
    words = []
    for mem in READ_MEMS:
        for _ in range(PLANTED_WORDS):
            addr = rng.randrange(mem_depth(SIZE, mem, ALL_UNITS))
            data = rng.getrandbits(mem_data_bits(mem))
            await run_bounded(env, mem_write(mem, addr, data), COMMAND_LIMIT, bounds, "MEM_WRITE")
            words.append((mem, addr))

    assert await env.csr_write(CSR_SCRUB_INTERVAL, 0) == OKAY
    assert await env.csr_write(CSR_SCRUB_CONTROL, 1) == OKAY
    reads = 0
    for scrub_pass in range(SCRUB_PASSES):
        start = env.cycle
        while position(await env.csr_read(CSR_SCRUB_POSITION))[0] != MEM_RULE_COUNTER:
            assert env.cycle - start < PASS_LIMIT, f"SCRUB_POSITION did not reach memory {MEM_RULE_COUNTER}"
            await env.clocks(POSITION_POLL)
        env.log.info("pass %d: scrubber at memory %d in cycle %d", scrub_pass, MEM_RULE_COUNTER, env.cycle)

        while position(await env.csr_read(CSR_SCRUB_POSITION))[0] in COUNTER_MEMS:
            if rng.random() < 0.5:
                mem, addr = rng.choice(words)
            else:
                mem = rng.choice(READ_MEMS)
                addr = rng.randrange(mem_depth(SIZE, mem, ALL_UNITS))
            record = await run_bounded(env, mem_read(mem, addr, tag=reads), bound, bounds, f"MEM_READ {reads}")
            reads += 1
            completion = record.completion
            check, syndrome, _, _ = completion.mem_read_fields()
            want = env.model.head.word(mem, addr)
            assert (completion.extra, check, syndrome) == (*want, 0), (
                f"MEM_READ of memory {mem} word {addr} returned data {completion.extra:#x} check {check:#x} "
                f"syndrome {syndrome:#x}, the model holds data {want[0]:#x} check {want[1]:#x}"
            )
            await env.clocks(rng.randint(0, 3))
        env.log.info("pass %d: %d reads so far, scrubber past the counters in cycle %d", scrub_pass, reads, env.cycle)

    assert await env.csr_write(CSR_SCRUB_CONTROL, 0) == OKAY
    await env.drain()
    check_bounds(env, bounds)
    errors = [await env.csr_read(address) for address in (CSR_ECC_CORRECTED, CSR_ECC_UNCORRECTABLE)]
    assert errors == [0, 0], f"ECC_CORRECTED and ECC_UNCORRECTABLE read {errors} with every word clean"
    env.finish()
