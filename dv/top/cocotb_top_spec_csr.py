import cocotb
from cocotb.triggers import FallingEdge, RisingEdge

from builder import Route, TableLoader, random_next_hop
from env import UaruEnv
from pin_access import EdgeLog, PinCsr
from review_support import ALLOCATORS, AimedKeys, Traffic, alloc_free, double_error, errlog_entry, find_trie_node, ipv4, key_to, read_word, single_bit_syndrome
from uaru_model import malformed, mem_inject, mem_read, mem_write, route_del, secded, sync
from uaru_model.consts import (
    CSR_ALLOC_FREE_BASE,
    CSR_CONTROL,
    CSR_ECC_CORRECTED,
    CSR_ECC_UNCORRECTABLE,
    CSR_ERRLOG_ENTRY0,
    CSR_ERRLOG_ENTRY1,
    CSR_ERRLOG_POP,
    CSR_ERRLOG_STATUS,
    CSR_ID,
    CSR_IRQ_ENABLE,
    CSR_IRQ_STATUS,
    CSR_KEYS_LO,
    CSR_MOVE_LIMIT,
    CSR_PROFILE_BASE,
    CSR_RESULTS_LO,
    CSR_SCRUB_CONTROL,
    CSR_SCRUB_INTERVAL,
    CSR_SCRUB_TIMER,
    FAMILY_IPV4,
    ID_VALUE,
    KIND_NEXT_HOP,
    MEM_ECMP_MEMBER,
    MEM_NEXT_HOP,
    NUM_MEMS,
    NUM_PROFILE,
    PROFILE_RESET,
    RES_LOOKUP_ERROR,
    ST_BAD_COMMAND,
    ST_ECC_ERROR,
    ST_OK,
    mem_data_bits,
)

OKAY, SLVERR = 0, 2
CSR_BUCKET_BUDGET = 0x01C
CSR_UNMAPPED = 0x028
IRQ_CORRECTED, IRQ_UNCORRECTABLE, IRQ_OVERFLOW, IRQ_BAD_COMMAND = 1, 2, 4, 8
UNCORRECTABLE_OVERFLOW, CORRECTED_OVERFLOW = 1 << 16, 1 << 17
SOURCE_KEY, SOURCE_COMMAND = 0, 1
REPEAT_MAX = 0x7FFF
MAX_DATA_BITS = 512

# Registers that software writes, with their reset values
WRITABLE_RESET = {
    CSR_CONTROL: 0,
    CSR_MOVE_LIMIT: 8,
    CSR_BUCKET_BUDGET: 64,
    CSR_IRQ_STATUS: 0,
    CSR_IRQ_ENABLE: 0,
    CSR_ERRLOG_POP: 0,
    CSR_SCRUB_CONTROL: 0,
    CSR_SCRUB_INTERVAL: 64,
    CSR_SCRUB_TIMER: 0,
    **{CSR_PROFILE_BASE + 4 * number: PROFILE_RESET for number in range(NUM_PROFILE)},
}

# Read-write registers and the bits their fields cover
RW_FIELDS = {
    CSR_MOVE_LIMIT: 0x0000_000F,
    CSR_BUCKET_BUDGET: 0x0000_00FF,
    CSR_IRQ_ENABLE: 0x0000_000F,
    CSR_SCRUB_CONTROL: 0x0000_0001,
    CSR_SCRUB_INTERVAL: 0x0000_FFFF,
    CSR_SCRUB_TIMER: 0x0000_FFFF,
    CSR_PROFILE_BASE: 0xFFFF_FFFF,
    CSR_PROFILE_BASE + 4 * (NUM_PROFILE - 1): 0xFFFF_FFFF,
}


async def setup(dut, seed, pins=False):
    env = UaruEnv(dut, size="small", seed=seed)
    log = EdgeLog(dut, env) if pins else None
    await env.start()
    return env, log, (PinCsr(dut, env, log) if pins else None)


async def finish(env):
    await env.drain()
    await env.check_counters()
    env.finish()


def word_syndrome(data, check, width):
    return secded.decode(data, check, width)[1]


# ERROR LOG ACCESS
def entry_tuple(entry):
    return (entry["mem"], entry["addr"], entry["syndrome"], entry["uncorrectable"], entry["source"], entry["repeat"])


def entry_value(mem, addr, syndrome, uncorrectable, source, repeat):
    return mem | addr << 6 | syndrome << 30 | uncorrectable << 46 | source << 47 | repeat << 49


async def pop_all(env, limit=40):
    """Every entry, head first, each read as ENTRY0, ENTRY1 and then popped."""
    entries = []
    for _ in range(limit):
        if not await env.csr_read(CSR_ERRLOG_STATUS) & 0xFFFF:
            break
        entry = errlog_entry(await env.csr_read(CSR_ERRLOG_ENTRY0), await env.csr_read(CSR_ERRLOG_ENTRY1))
        entries.append(entry_tuple(entry))
        assert await env.csr_write(CSR_ERRLOG_POP, 1) == OKAY
    return entries


async def command_reads(env, words):
    """One MEM_READ per (memory, address), each completing OK."""
    records = await env.run_commands([mem_read(mem, addr, tag=0x700 + n) for n, (mem, addr) in enumerate(words)])
    assert all(record.completion.status == ST_OK for record in records)


# RESET VALUES AND FIELD WIDTHS
@cocotb.test()
async def csr_writable_reset_and_fields(dut):
    """Every register that software writes, all 64 PROFILE classes included, reads its reset
    value with OKAY after init, and irq is low. Ones written to every read-write register read
    back only in its fields. IRQ_ENABLE all ones with IRQ_STATUS clear keeps irq low."""
    env, _, _ = await setup(dut, seed=4401)
    wrong = []
    for offset, want in WRITABLE_RESET.items():
        value, response = await env.csr_read_response(offset)
        if (value, response) != (want, OKAY):
            wrong.append(f"{offset:#05x}: {value:#x} response {response}, expected {want:#x}")
    assert not wrong, "registers away from their reset values after init:\n" + "\n".join(wrong)
    assert str(dut.irq.value) == "0"

    for offset, mask in RW_FIELDS.items():
        assert await env.csr_write(offset, 0xFFFF_FFFF) == OKAY
        value = await env.csr_read(offset)
        if value != mask:
            wrong.append(f"{offset:#05x}: reads {value:#010x} after all ones, fields {mask:#010x}")
    await env.clocks(4)
    assert str(dut.irq.value) == "0", "irq high with IRQ_STATUS clear"
    assert await env.csr_read(CSR_IRQ_STATUS) == 0

    # Back to the reset values, so the scrubber stops and profiles route again
    for offset in RW_FIELDS:
        assert await env.csr_write(offset, WRITABLE_RESET[offset]) == OKAY
        assert await env.csr_read(offset) == WRITABLE_RESET[offset]
    assert not wrong, "bits outside the fields do not read as zero:\n" + "\n".join(wrong)
    await finish(env)


# W1C AND BYTE STROBES
@cocotb.test()
async def csr_w1c_and_strobes(dut):
    """IRQ_STATUS clears only the bits written as 1 with wstrb[0] set. CONTROL and ERRLOG_POP
    do nothing with wstrb[0] clear or with bit 0 of CONTROL clear, and ERRLOG_POP pops whatever
    its data. irq follows the enabled bits."""
    env, log, pins = await setup(dut, seed=4403, pins=True)
    loader = TableLoader(env)
    await loader.next_hops({index: random_next_hop(env.rng) for index in range(1, 40)})

    # All four IRQ_STATUS bits
    await loader.run([mem_inject(MEM_NEXT_HOP, 2, 5)] + [double_error(MEM_NEXT_HOP, 10 + n, 0x1111 * n) for n in range(17)])
    await command_reads(env, [(MEM_NEXT_HOP, 2)] + [(MEM_NEXT_HOP, 10 + n) for n in range(17)])
    bad = env.send_command(malformed(sync(tag=0x7F0), opcode=0x7E))
    await env.wait_event(bad.done, 2_000, "BAD_COMMAND completion")
    assert bad.completion.status == ST_BAD_COMMAND
    await env.clocks(4)
    assert await env.csr_read(CSR_IRQ_STATUS) == IRQ_CORRECTED | IRQ_UNCORRECTABLE | IRQ_OVERFLOW | IRQ_BAD_COMMAND
    assert await env.csr_read(CSR_ERRLOG_STATUS) == 16 | (1 << 8) | UNCORRECTABLE_OVERFLOW

    # W1C of IRQ_STATUS
    assert await env.csr_write(CSR_IRQ_ENABLE, IRQ_OVERFLOW) == OKAY
    await env.clocks(2)
    assert str(dut.irq.value) == "1", "irq low with IRQ_STATUS bit 2 set and enabled"
    steps = [
        (0x0000_0000, 0b1111, 0xF),
        (0x0000_000F, 0b1110, 0xF),
        (0xFFFF_FFF0, 0b1111, 0xF),
        (0x0000_0001, 0b1111, 0xE),
        (0x0000_0004, 0b1111, 0xA),
        (0xFFFF_FF0A, 0b0001, 0x0),
    ]
    for value, strobe, want in steps:
        assert (await pins.write(CSR_IRQ_STATUS, value, strobe=strobe)).response == OKAY
        read = await env.csr_read(CSR_IRQ_STATUS)
        assert read == want, f"IRQ_STATUS {read:#x} after {value:#010x} with strobes {strobe:04b}, expected {want:#x}"
        await env.clocks(2)
        level = int(str(dut.irq.value))
        assert level == int(bool(want & IRQ_OVERFLOW)), f"irq {level} with IRQ_STATUS {want:#x} and bit 2 enabled"

    # ERRLOG_POP strobes and data
    status = await env.csr_read(CSR_ERRLOG_STATUS)
    assert (await pins.write(CSR_ERRLOG_POP, 0xFFFF_FFFF, strobe=0b1110)).response == OKAY
    assert await env.csr_read(CSR_ERRLOG_STATUS) == status, "ERRLOG_POP with wstrb[0] clear popped"
    assert (await pins.write(CSR_ERRLOG_POP, 0x0000_0100, strobe=0b0001)).response == OKAY
    status -= 1
    assert await env.csr_read(CSR_ERRLOG_STATUS) == status, "ERRLOG_POP with data 0x100 and wstrb[0] did not pop"

    # CONTROL strobes and data
    for value, strobe in ((0xFFFF_FFFF, 0b1110), (0xFFFF_FFFE, 0b1111), (0x0000_0000, 0b0001)):
        assert (await pins.write(CSR_CONTROL, value, strobe=strobe)).response == OKAY
        read = await env.csr_read(CSR_ERRLOG_STATUS)
        assert read == status, f"CONTROL {value:#010x} with strobes {strobe:04b} changed ERRLOG_STATUS to {read:#x}"
    assert (await pins.write(CSR_CONTROL, 0x0000_0001, strobe=0b0001)).response == OKAY
    assert await env.csr_read(CSR_ERRLOG_STATUS) == 0, "ERRLOG_CLEAR left entries or overflow flags"
    assert await env.csr_read(CSR_IRQ_STATUS) == 0, "ERRLOG_CLEAR set an IRQ_STATUS bit"
    assert await env.csr_read(CSR_ECC_UNCORRECTABLE) == 17 and await env.csr_read(CSR_ECC_CORRECTED) == 1, "ERRLOG_CLEAR changed a counter"
    await finish(env)


# MERGE RULE
@cocotb.test()
async def csr_errlog_merge_newest(dut):
    """Errors merge only into the newest entry of their log and only with the same memory and
    address. A merge keeps the entry's syndrome, an error in the other log does not end it,
    and the same address in another memory is a new entry."""
    env, _, _ = await setup(dut, seed=4404)
    loader = TableLoader(env)
    await loader.next_hops({index: random_next_hop(env.rng) for index in range(1, 30)})
    a, b, u = (MEM_NEXT_HOP, 20), (MEM_NEXT_HOP, 21), (MEM_NEXT_HOP, 22)
    m = (MEM_ECMP_MEMBER, 20)
    await loader.run([mem_inject(*a, 3), mem_inject(*b, 5), double_error(*u, 0x5A5A), mem_inject(*m, 9)])

    await command_reads(env, [a, b, a, a])

    # A single-bit error at another bit of the newest entry's word. The read of the inject
    # that undoes bit 3 is logged too, and merges.
    await loader.run([mem_inject(*a, 3), mem_inject(*a, 11)])
    await command_reads(env, [a, m, u, m])

    await command_reads(env, [u])
    width = mem_data_bits(MEM_NEXT_HOP)
    want_uncorrectable = [(*u, word_syndrome(0x5A5A ^ 0b11, secded.encode(0x5A5A, width), width), 1, SOURCE_COMMAND, 2)]
    want_corrected = [
        (*a, single_bit_syndrome(MEM_NEXT_HOP, 3), 0, SOURCE_COMMAND, 1),
        (*b, single_bit_syndrome(MEM_NEXT_HOP, 5), 0, SOURCE_COMMAND, 1),
        (*a, single_bit_syndrome(MEM_NEXT_HOP, 3), 0, SOURCE_COMMAND, 4),
        (*m, single_bit_syndrome(MEM_ECMP_MEMBER, 9), 0, SOURCE_COMMAND, 2),
    ]
    assert await env.csr_read(CSR_ECC_CORRECTED) == 8
    assert await env.csr_read(CSR_ECC_UNCORRECTABLE) == 2
    status = await env.csr_read(CSR_ERRLOG_STATUS)
    assert status == 1 | (4 << 8), f"ERRLOG_STATUS {status:#x}, expected one uncorrectable and four corrected entries"
    entries = await pop_all(env)
    assert entries == want_uncorrectable + want_corrected, f"log entries\n{entries}\nexpected\n{want_uncorrectable + want_corrected}"
    assert await env.csr_read(CSR_IRQ_STATUS) == IRQ_CORRECTED | IRQ_UNCORRECTABLE
    await finish(env)


# CORRECTED LOG FULL
@cocotb.test()
async def csr_errlog_corrected_full(dut):
    """Twenty distinct corrected errors fill the corrected log with the first sixteen in order,
    set its overflow flag and IRQ_STATUS bit 2, and are all counted. An uncorrectable error
    after them is still logged and shown first. Pops keep the overflow flag, and ERRLOG_CLEAR
    clears it and leaves the counters and IRQ_STATUS."""
    env, _, _ = await setup(dut, seed=4405)
    loader = TableLoader(env)
    await loader.next_hops({index: random_next_hop(env.rng) for index in range(1, 60)})
    words = [(MEM_NEXT_HOP, 30 + n) for n in range(20)]
    bits = [(7 * n) % 39 for n in range(20)]
    await loader.run([mem_inject(*word, bit) for word, bit in zip(words, bits)] + [double_error(MEM_NEXT_HOP, 55, 0x33)])
    await command_reads(env, words)
    status = await env.csr_read(CSR_ERRLOG_STATUS)
    assert status == (16 << 8) | CORRECTED_OVERFLOW, f"ERRLOG_STATUS {status:#x} after 20 corrected errors"
    assert await env.csr_read(CSR_IRQ_STATUS) == IRQ_CORRECTED | IRQ_OVERFLOW
    assert await env.csr_read(CSR_ECC_CORRECTED) == 20

    await command_reads(env, [(MEM_NEXT_HOP, 55)])
    status = await env.csr_read(CSR_ERRLOG_STATUS)
    assert status == 1 | (16 << 8) | CORRECTED_OVERFLOW, f"ERRLOG_STATUS {status:#x} after the uncorrectable error"
    head = errlog_entry(await env.csr_read(CSR_ERRLOG_ENTRY0), await env.csr_read(CSR_ERRLOG_ENTRY1))
    assert (head["mem"], head["addr"], head["uncorrectable"]) == (MEM_NEXT_HOP, 55, 1), f"entry shown {head}"
    assert await env.csr_read(CSR_IRQ_STATUS) == IRQ_CORRECTED | IRQ_UNCORRECTABLE | IRQ_OVERFLOW

    entries = await pop_all(env)
    want = [(*word, single_bit_syndrome(MEM_NEXT_HOP, bit), 0, SOURCE_COMMAND, 1) for word, bit in zip(words[:16], bits[:16])]
    assert entries[1:] == want, f"corrected log\n{entries[1:]}\nexpected\n{want}"
    assert await env.csr_read(CSR_ERRLOG_STATUS) == CORRECTED_OVERFLOW, "pops cleared the corrected overflow flag"
    assert await env.csr_write(CSR_CONTROL, 1) == OKAY
    assert await env.csr_read(CSR_ERRLOG_STATUS) == 0, "ERRLOG_CLEAR left the overflow flag"
    assert await env.csr_read(CSR_ECC_CORRECTED) == 20 and await env.csr_read(CSR_ECC_UNCORRECTABLE) == 1
    assert await env.csr_read(CSR_IRQ_STATUS) == IRQ_CORRECTED | IRQ_UNCORRECTABLE | IRQ_OVERFLOW

    # The log takes entries again after the clear
    await command_reads(env, [words[19]])
    assert await pop_all(env) == [(*words[19], single_bit_syndrome(MEM_NEXT_HOP, bits[19]), 0, SOURCE_COMMAND, 1)]
    await finish(env)


# SNAPSHOTS
@cocotb.test()
async def csr_errlog_snapshot_rules(dut):
    """A snapshot of empty logs gives 0 in ERRLOG_ENTRY1 and a pop that removes nothing, even
    when an entry arrives after it. Without a snapshot ERRLOG_ENTRY1 shows the entry shown and a
    pop removes it. A snapshot keeps its repeat count while repeats merge, and its pop removes
    them with the entry, so the next error is a new entry."""
    env, _, _ = await setup(dut, seed=4406)
    loader = TableLoader(env)
    await loader.next_hops({index: random_next_hop(env.rng) for index in range(1, 10)})
    a = (MEM_NEXT_HOP, 6)
    await loader.run([mem_inject(*a, 13)])
    syndrome = single_bit_syndrome(MEM_NEXT_HOP, 13)

    # Snapshot of empty logs
    assert await env.csr_read(CSR_ERRLOG_ENTRY0) == 0
    await command_reads(env, [a])
    assert await env.csr_read(CSR_ERRLOG_STATUS) == 1 << 8
    assert await env.csr_read(CSR_ERRLOG_ENTRY1) == 0, "ERRLOG_ENTRY1 of a snapshot of empty logs is not 0"
    assert await env.csr_write(CSR_ERRLOG_POP, 1) == OKAY
    assert await env.csr_read(CSR_ERRLOG_STATUS) == 1 << 8, "a pop after a snapshot of empty logs removed an entry"

    # No snapshot after a pop
    high = await env.csr_read(CSR_ERRLOG_ENTRY1)
    low = await env.csr_read(CSR_ERRLOG_ENTRY0)
    assert entry_tuple(errlog_entry(low, high)) == (*a, syndrome, 0, SOURCE_COMMAND, 1)
    assert await env.csr_write(CSR_CONTROL, 1) == OKAY
    await command_reads(env, [a])
    high = await env.csr_read(CSR_ERRLOG_ENTRY1)
    want = entry_value(*a, syndrome, 0, SOURCE_COMMAND, 1) >> 32
    assert high == want, f"ERRLOG_ENTRY1 {high:#x} without a snapshot, the entry shown has {want:#x}"
    assert await env.csr_write(CSR_ERRLOG_POP, 1) == OKAY
    assert await env.csr_read(CSR_ERRLOG_STATUS) == 0, "a pop without a snapshot left the entry shown"

    # Repeats after the snapshot
    await command_reads(env, [a])
    low = await env.csr_read(CSR_ERRLOG_ENTRY0)
    assert await env.csr_write(CSR_IRQ_STATUS, 0xF) == OKAY
    await command_reads(env, [a, a, a])
    assert await env.csr_read(CSR_IRQ_STATUS) == IRQ_CORRECTED, "repeats after the snapshot did not set IRQ_STATUS bit 0"
    assert await env.csr_read(CSR_ECC_CORRECTED) == 6
    assert await env.csr_read(CSR_ERRLOG_STATUS) == 1 << 8
    entry = errlog_entry(low, await env.csr_read(CSR_ERRLOG_ENTRY1))
    assert entry_tuple(entry) == (*a, syndrome, 0, SOURCE_COMMAND, 1), f"snapshot entry {entry}, expected repeat 1"
    assert await env.csr_write(CSR_ERRLOG_POP, 1) == OKAY
    assert await env.csr_read(CSR_ERRLOG_STATUS) == 0, "the pop left the repeats of the snapshot entry"
    await command_reads(env, [a])
    assert await pop_all(env) == [(*a, syndrome, 0, SOURCE_COMMAND, 1)]
    await finish(env)


# REPEAT COUNT SATURATION
@cocotb.test()
async def csr_errlog_repeat_saturates(dut):
    """A corrected next-hop word read by 32,800 keys in a row gives one entry whose repeat count
    stops at 0x7FFF, while ECC_CORRECTED counts every key."""
    env, _, _ = await setup(dut, seed=4407)
    loader = TableLoader(env)
    await loader.next_hops({index: random_next_hop(env.rng) for index in range(1, 4)})
    await loader.routes([Route(0, FAMILY_IPV4, 8, ipv4(10, 0, 0, 0), KIND_NEXT_HOP, 2)])
    await loader.run([mem_inject(MEM_NEXT_HOP, 2, 17)])
    keys = REPEAT_MAX + 33
    for first in range(0, keys, 1024):
        batch = [key_to(n, 0, FAMILY_IPV4, ipv4(10, n >> 16 & 0xFF, n >> 8 & 0xFF, n & 0xFF), env.rng) for n in range(first, min(first + 1024, keys))]
        env.send_keys(batch)
        await env.wait_until(lambda: env.keys_queued() < 512, 20_000, "key intake", step=64)
    await env.drain(limit=100_000)
    assert await env.csr_read(CSR_ECC_CORRECTED) == keys
    entries = await pop_all(env)
    assert entries == [(MEM_NEXT_HOP, 2, single_bit_syndrome(MEM_NEXT_HOP, 17), 0, SOURCE_KEY, REPEAT_MAX)], f"log {entries}"
    await finish(env)


# SECDED LAYOUT
def above_codeword(position, r):
    """Check field of a zero word whose syndrome names position, with syndrome bit r set."""
    return position | (1 - (bin(position).count("1") & 1)) << r


@cocotb.test()
async def csr_secded_layout(dut):
    """In the last word of every memory, random data written with encode, with ones above the
    data width, reads back as the data under the check bits of the SECDED layout. With c_r
    flipped it reads as a corrected error of syndrome bit r alone, with two data bits flipped
    as an uncorrectable one with bit r clear, and a zero word whose check bits name a position
    above W + r as an uncorrectable one with bit r set. Every error is counted and logged with
    its syndrome. Keys through a next hop holding the last kind get LOOKUP_ERROR."""
    env, _, _ = await setup(dut, seed=4408)
    rng = env.rng
    mems = [mem for mem in range(NUM_MEMS) if env.model.depth(mem)]
    wrong = []
    for mem in mems:
        addr = env.model.depth(mem) - 1
        width = mem_data_bits(mem)
        r = secded.hamming_bits(width)
        data = rng.getrandbits(width)
        clean = secded.encode(data, width)
        first, second = sorted(rng.sample(range(width), 2))
        double = data ^ (1 << first) ^ (1 << second)
        position = rng.randrange(width + r + 1, 1 << r)
        plants = [
            ("encoded", mem_write(mem, addr, data | rng.getrandbits(MAX_DATA_BITS) >> width << width), (data, clean, 0, 0, 0)),
            ("c_r flipped", mem_write(mem, addr, data, check=clean ^ 1 << r, encode=False), (data, clean ^ 1 << r, 1 << r, 1, 0)),
            ("two data bits", mem_write(mem, addr, double, check=clean, encode=False), (double, clean, word_syndrome(double, clean, width), 0, 1)),
            (f"position {position}", mem_write(mem, addr, 0, check=above_codeword(position, r), encode=False), (0, above_codeword(position, r), position | 1 << r, 0, 1)),
        ]
        for label, command, want in plants:
            assert (await env.command(command)).status == ST_OK
            word = await read_word(env, mem, addr, tag=0x7A1)
            seen = (word.data, word.check, word.syndrome, word.corrected, word.uncorrectable)
            if seen != want:
                wrong.append(f"memory {mem} {label}: data, check, syndrome, flags {tuple(hex(value) for value in seen)}, expected {tuple(hex(value) for value in want)}")
        assert (await env.command(mem_write(mem, addr, 0, tag=0x7A2))).status == ST_OK

        # One corrected entry, and the second uncorrectable read merged into the first
        want = [
            (mem, addr, word_syndrome(double, clean, width), 1, SOURCE_COMMAND, 2),
            (mem, addr, 1 << r, 0, SOURCE_COMMAND, 1),
        ]
        entries = await pop_all(env)
        if entries != want:
            wrong.append(f"memory {mem}: log {entries}, expected {want}")
    assert not wrong, "words against the SECDED layout:\n" + "\n".join(wrong)
    assert await env.csr_read(CSR_ECC_CORRECTED) == len(mems)
    assert await env.csr_read(CSR_ECC_UNCORRECTABLE) == 2 * len(mems)
    assert await env.csr_read(CSR_IRQ_STATUS) == IRQ_CORRECTED | IRQ_UNCORRECTABLE

    # Positions above W + r met by keys
    width = mem_data_bits(MEM_NEXT_HOP)
    r = secded.hamming_bits(width)
    loader = TableLoader(env)
    await loader.next_hops({5: random_next_hop(rng)})
    await loader.routes([Route(0, FAMILY_IPV4, 16, ipv4(10, 5, 0, 0), KIND_NEXT_HOP, 5)])
    for position in (width + r + 1, (1 << r) - 1):
        assert (await env.command(mem_write(MEM_NEXT_HOP, 5, 0, check=above_codeword(position, r), encode=False))).status == ST_OK
        before = await env.csr_read(CSR_ECC_UNCORRECTABLE)
        first = env.sb.keys_accepted
        env.send_keys([key_to(n, 0, FAMILY_IPV4, ipv4(10, 5, 1, n), rng) for n in range(20)])
        await env.drain()
        statuses = {record.result.status for record in env.sb.records if record.number >= first}
        assert statuses == {RES_LOOKUP_ERROR}, f"position {position}: key results {statuses}"
        assert await env.csr_read(CSR_ECC_UNCORRECTABLE) - before == 20
        entries = await pop_all(env)
        assert entries == [(MEM_NEXT_HOP, 5, position | 1 << r, 1, SOURCE_KEY, 20)], f"position {position}: log {entries}"
    await finish(env)


# READ CHANNEL
class ReadChannel:
    """Read channel signals at every rising edge: (arvalid, arready, rvalid, rready, rdata, rresp)."""

    def __init__(self, dut, env):
        self.dut = dut
        self.env = env
        self.samples = {}
        cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            self.samples[self.env.cycle] = (
                str(dut.s_csr_axil_arvalid.value) == "1",
                str(dut.s_csr_axil_arready.value) == "1",
                str(dut.s_csr_axil_rvalid.value) == "1",
                str(dut.s_csr_axil_rready.value) == "1",
                str(dut.s_csr_axil_rdata.value),
                str(dut.s_csr_axil_rresp.value),
            )

    def transfer_after(self, edge):
        return next(cycle for cycle in sorted(self.samples) if cycle > edge and self.samples[cycle][2] and self.samples[cycle][3])


async def read_pair(env, channel, first, second, hold):
    """Read first on the pins with rready held low for hold edges after rvalid rises (None:
    rready high throughout), with second presented from the edge after first's AR handshake.
    Returns [(AR edge, R edge, value, response)] of both."""
    dut = env.dut
    r_sink = env.csr.read_if.r_channel
    await FallingEdge(dut.clk)
    if hold is not None:
        r_sink.pause = True
        await env.clocks(2)
        await FallingEdge(dut.clk)
        assert str(dut.s_csr_axil_rready.value) == "0", "rready still high with the R sink paused"
    dut.s_csr_axil_araddr.value = first
    dut.s_csr_axil_arprot.value = 0
    dut.s_csr_axil_arvalid.value = 1
    handshakes = []
    rising = None
    start = env.cycle
    while len(handshakes) < 2:
        await RisingEdge(dut.clk)
        if rising is None and str(dut.s_csr_axil_rvalid.value) == "1":
            rising = env.cycle
        if str(dut.s_csr_axil_arready.value) == "1":
            handshakes.append(env.cycle)
            if len(handshakes) == 1:
                dut.s_csr_axil_araddr.value = second
            else:
                dut.s_csr_axil_arvalid.value = 0
        if hold is not None and r_sink.pause and rising is not None and env.cycle >= rising + hold:
            r_sink.pause = False
        assert env.cycle - start < 200, f"watchdog: reads of {first:#05x} and {second:#05x} not both accepted"
    await env.wait_until(lambda: any(cycle > handshakes[1] and sample[2] and sample[3] for cycle, sample in channel.samples.items()), 64, "second R transfer")
    await FallingEdge(dut.clk)
    r_sink.clear()

    reads = []
    for handshake in handshakes:
        transfer = channel.transfer_after(handshake)
        sample = channel.samples[transfer]
        reads.append((handshake, transfer, int(sample[4], 2), int(sample[5], 2)))
    return reads


def check_read_timing(channel, reads, label):
    """rvalid from a + 2 until the R transfer with rdata and rresp held, and arready low from
    a + 1 through that transfer."""
    (first_ar, first_r, _, _), (second_ar, second_r, _, _) = reads
    for handshake, transfer in ((first_ar, first_r), (second_ar, second_r)):
        samples = channel.samples
        assert not samples[handshake + 1][2], f"{label}: rvalid one edge after the AR handshake at {handshake}"
        assert transfer >= handshake + 2
        held = [samples[edge] for edge in range(handshake + 2, transfer + 1)]
        assert all(sample[2] for sample in held), f"{label}: rvalid dropped before the R transfer at {transfer}"
        assert len({sample[4:] for sample in held}) == 1, f"{label}: rdata or rresp changed while rready was low"
        ready = [edge for edge in range(handshake + 1, transfer + 1) if samples[edge][1]]
        assert not ready, f"{label}: arready high at edges {ready}, AR at {handshake}, R at {transfer}"
    assert second_ar > first_r, f"{label}: second AR at {second_ar}, first R at {first_r}"


@cocotb.test()
async def csr_read_channel(dut):
    """Reads driven on the pins, with rready held low from 0 to 40 edges and a second read
    presented behind each. rvalid rises exactly two edges after the AR handshake and holds its
    data until the R transfer, arready stays low from the edge after the handshake through that
    transfer, and a KEYS_LO or RESULTS_LO read held under traffic returns the count before its
    handshake. An unmapped offset answers SLVERR with the same timing."""
    env, _, _ = await setup(dut, seed=4409)
    channel = ReadChannel(dut, env)
    traffic = Traffic(env, AimedKeys(env.rng, [], vrfs=(0, 1))).start()
    await env.clocks(50)

    counted = {CSR_KEYS_LO: 0, CSR_RESULTS_LO: 1}
    pairs = [
        (CSR_KEYS_LO, CSR_RESULTS_LO, None),
        (CSR_RESULTS_LO, CSR_KEYS_LO, 0),
        (CSR_KEYS_LO, CSR_ID, 1),
        (CSR_UNMAPPED, CSR_RESULTS_LO, 3),
        (CSR_RESULTS_LO, CSR_UNMAPPED, 17),
        (CSR_KEYS_LO, CSR_KEYS_LO, 40),
    ]
    for first, second, hold in pairs:
        label = f"{first:#05x} then {second:#05x}, hold {hold}"
        reads = await read_pair(env, channel, first, second, hold)
        env.log.info("%s: (AR, R, value, response) %s", label, reads)
        check_read_timing(channel, reads, label)
        if hold is None:
            assert reads[0][1] == reads[0][0] + 2, f"{label}: R transfer at {reads[0][1]} with rready high, AR at {reads[0][0]}"
        for (handshake, _, value, response), address in zip(reads, (first, second)):
            if address == CSR_UNMAPPED:
                assert response == SLVERR, f"{label}: unmapped read answered {response}"
                continue
            want = ID_VALUE if address == CSR_ID else env.sb.counts_before_cycle(handshake)[counted[address]] & 0xFFFF_FFFF
            assert (value, response) == (want, OKAY), f"{label}: {address:#05x} read {value} response {response}, expected {want}"
        await env.clocks(env.rng.randint(5, 30))
    await traffic.stop()
    await finish(env)


# ALLOC_FREE AFTER AN ABORT
@cocotb.test()
async def csr_alloc_free_abort(dut):
    """A ROUTE_ADD that meets an uncorrectable trie node on its path completes ECC_ERROR, and
    each ALLOC_FREE register read with its AR handshake in the cycle in which that completion's
    tvalid rises holds its value from before the command. With the node repaired, the same
    insert completes OK and takes blocks."""
    env = UaruEnv(dut, size="small", seed=4410, allow_ecc_error=True)
    log = EdgeLog(dut, env)
    await env.start()
    pins = PinCsr(dut, env, log)
    loader = TableLoader(env)
    await loader.next_hops({index: random_next_hop(env.rng) for index in range(1, 8)})
    await loader.routes([
        Route(0, FAMILY_IPV4, 8, ipv4(10, 0, 0, 0), KIND_NEXT_HOP, 1),
        Route(0, FAMILY_IPV4, 16, ipv4(10, 1, 0, 0), KIND_NEXT_HOP, 2),
        Route(0, FAMILY_IPV4, 24, ipv4(10, 1, 2, 0), KIND_NEXT_HOP, 3),
    ])
    await env.clocks(400)
    before = await alloc_free(env)
    insert = Route(0, FAMILY_IPV4, 30, ipv4(10, 1, 2, 4), KIND_NEXT_HOP, 4)

    for level in (2, 3, 4):
        node = await find_trie_node(env, 0, FAMILY_IPV4, insert.prefix, level)
        assert (await env.command(mem_inject(node.mem, node.addr, 0, 1))).status == ST_OK
        for number in range(ALLOCATORS):
            record = env.send_command(insert.add(tag=0x7C0 + number))
            value, response, handshake = await pins.read(
                CSR_ALLOC_FREE_BASE + 4 * number, when=lambda: str(dut.m_cpl_axis_tvalid.value) == "1"
            )
            await env.wait_event(record.done, 5_000, "completion of the insert")
            assert record.completion.status == ST_ECC_ERROR, f"insert through level {level}: {record.completion.status_name}"
            assert handshake == log.edges["cpl"][-1], f"AR handshake at {handshake}, completion handed over at {log.edges['cpl'][-1]}"
            assert (value, response) == (before[number], OKAY), (
                f"level {level}: ALLOC_FREE[{number}] read {value} at the ECC_ERROR completion, {before[number]} before"
            )
        assert (await env.command(mem_inject(node.mem, node.addr, 0, 1))).status == ST_OK

    # The same insert on clean nodes takes blocks
    assert (await env.command(insert.add(tag=0x7D0))).status == ST_OK
    after = await alloc_free(env)
    env.log.info("ALLOC_FREE %s before the inserts, %s after the one that completed OK", before, after)
    assert sum(after) < sum(before), f"ALLOC_FREE {after} after the insert, {before} before"
    assert (await env.command(route_del(0, FAMILY_IPV4, 30, insert.prefix, tag=0x7D1))).status == ST_OK
    await finish(env)
