import cocotb
from cocotbext.axi import AxiProt

from builder import Route, TableLoader, random_next_hop
from env import UaruEnv, ready_random
from pin_access import EdgeLog, PinCsr
from review_support import double_error, errlog_entry, ipv4, key_to, stall_phases
from uaru_model import malformed, mem_inject, mem_read, nh_write, profile_word, sync
from uaru_model.consts import (
    CSR_ALLOC_FREE_BASE,
    CSR_CONFIG,
    CSR_CONTROL,
    CSR_ECC_CORRECTED,
    CSR_ECC_UNCORRECTABLE,
    CSR_ERRLOG_ENTRY0,
    CSR_ERRLOG_ENTRY1,
    CSR_ERRLOG_POP,
    CSR_ERRLOG_STATUS,
    CSR_ID,
    CSR_INIT_PROGRESS,
    CSR_IRQ_ENABLE,
    CSR_IRQ_STATUS,
    CSR_MOVE_LIMIT,
    CSR_PROFILE_BASE,
    CSR_SCRUB_CONTROL,
    CSR_SCRUB_INTERVAL,
    CSR_SCRUB_PASSES,
    CSR_SCRUB_POSITION,
    FAMILY_IPV4,
    ID_VALUE,
    KIND_NEXT_HOP,
    MEM_NEXT_HOP,
    MEM_TRIE_ROOT,
    PROFILE_RESET,
    RES_BYPASS,
    RES_FORWARD,
    SIZES,
    ST_BAD_COMMAND,
    ST_OK,
    VERSION_VALUE,
)

OKAY, SLVERR = 0, 2
IRQ_BAD_COMMAND = 1 << 3
CONFIG_SMALL = 0x00014038
TRIE_DEPTHS = SIZES["small"]["trie"][1:] + [SIZES["small"]["result"]]

# Read-only registers with the value each holds on an idle block after init, by the
# specification, or None where only the value before the write is known
READ_ONLY = {
    0x000: ID_VALUE,
    0x004: VERSION_VALUE,
    0x00C: 1,  # STATUS.INIT_DONE
    0x010: 2048,  # INIT_PROGRESS, the deepest table of the small build
    0x014: CONFIG_SMALL,
    0x030: 0,
    0x034: 0,
    0x038: 0,
    0x03C: 0,
    0x040: None,  # BUBBLES
    0x044: 0,
    0x048: 0,
    0x050: 0,
    0x054: 0,
    0x060: 0,
    0x064: 0,
    0x068: 0,
    0x07C: 0,
    0x0B0: 0,
    0x0B4: 0,
    0x0B8: 0,
    0x0BC: 0,
    0x0C0: 0,
    0x0C4: 0,
    **{CSR_ALLOC_FREE_BASE + 4 * number: depth - 127 for number, depth in enumerate(TRIE_DEPTHS)},
}

# Offsets with no register, several of which a decoder that drops address bits would fold
# onto MOVE_LIMIT, IRQ_ENABLE, SCRUB_INTERVAL or PROFILE[0]
UNMAPPED = [0x028, 0x02C, 0x04C, 0x058, 0x05C, 0x0AC, 0x0C8, 0x0FC, 0x200, 0x218, 0x224, 0x300, 0x818, 0xF74, 0xFFC]
RW_RESET = {CSR_MOVE_LIMIT: 8, CSR_IRQ_ENABLE: 0, CSR_SCRUB_INTERVAL: 64, CSR_PROFILE_BASE: PROFILE_RESET}


async def setup(dut, seed, pins=False):
    env = UaruEnv(dut, size="small", seed=seed)
    log = EdgeLog(dut, env) if pins else None
    await env.start()
    return env, log, (PinCsr(dut, env, log) if pins else None)


async def finish(env):
    await env.drain()
    await env.check_counters()
    env.finish()


# UNMAPPED AND READ-ONLY
@cocotb.test()
async def regs_unmapped_and_read_only(dut):
    """Unmapped offsets answer SLVERR to reads and writes and change nothing. Writes of ones to
    every read-only register answer OKAY and change nothing. Reads of ERRLOG_POP and CONTROL
    return 0 with OKAY and leave both error logs as they were."""
    env, _, _ = await setup(dut, seed=4201)
    for offset in UNMAPPED:
        _, response = await env.csr_read_response(offset)
        assert response == SLVERR, f"read of unmapped offset {offset:#05x} answered {response}"
        response = await env.csr_write(offset, 0xFFFF_FFFF)
        assert response == SLVERR, f"write of unmapped offset {offset:#05x} answered {response}"
    for offset, value in RW_RESET.items():
        assert await env.csr_read(offset) == value, f"register {offset:#05x} changed by writes to unmapped offsets"

    for offset, value in READ_ONLY.items():
        if value is None:
            value = await env.csr_read(offset)
        response = await env.csr_write(offset, 0xFFFF_FFFF)
        assert response == OKAY, f"write of read-only register {offset:#05x} answered {response}"
        read = await env.csr_read(offset)
        assert read == value, f"read-only register {offset:#05x} reads {read:#x} after a write, expected {value:#x}"

    # Two uncorrectable and one corrected log entry, from keys
    loader = TableLoader(env)
    await loader.next_hops({index: random_next_hop(env.rng) for index in range(1, 5)})
    await loader.routes([Route(0, FAMILY_IPV4, 16, ipv4(10, n, 0, 0), KIND_NEXT_HOP, n) for n in (1, 2, 3)])
    await loader.run([mem_inject(MEM_NEXT_HOP, 1, 4), double_error(MEM_NEXT_HOP, 2, 0x55), double_error(MEM_NEXT_HOP, 3, 0x66)])
    keys = [key_to(env.rng.getrandbits(16), 0, FAMILY_IPV4, ipv4(10, n, 0, 9), env.rng) for n in (1, 2, 3)]
    env.send_keys(keys)
    await env.drain()
    status = await env.csr_read(CSR_ERRLOG_STATUS)
    assert status & 0xFFFF == 0x0102, f"ERRLOG_STATUS {status:#x} after one corrected and two uncorrectable errors"
    head = (await env.csr_read(CSR_ERRLOG_ENTRY0), await env.csr_read(CSR_ERRLOG_ENTRY1))

    for offset in (CSR_ERRLOG_POP, CSR_CONTROL, CSR_ERRLOG_POP, CSR_ERRLOG_POP):
        value, response = await env.csr_read_response(offset)
        assert (value, response) == (0, OKAY), f"read of {offset:#05x} returned {value:#x} with response {response}"
    assert await env.csr_read(CSR_ERRLOG_STATUS) == status, "a read of ERRLOG_POP or CONTROL changed the logs"
    assert (await env.csr_read(CSR_ERRLOG_ENTRY0), await env.csr_read(CSR_ERRLOG_ENTRY1)) == head

    # A written pop does act, so the reads above could have shown one
    assert await env.csr_write(CSR_ERRLOG_POP, 0) == OKAY
    assert await env.csr_read(CSR_ERRLOG_STATUS) == status - 1, "ERRLOG_POP write did not pop"
    await finish(env)


# BYTE STROBES
def merged(old, value, strobe):
    mask = sum(0xFF << (8 * lane) for lane in range(4) if strobe >> lane & 1)
    return (old & ~mask) | (value & mask)


# (register, value, strobe) in order, for PROFILE[5], IRQ_ENABLE and MOVE_LIMIT
PROFILE_CLASS = 5
STROBE_WRITES = [
    (CSR_PROFILE_BASE + 4 * PROFILE_CLASS, 0xFFFF_FF03, 0b0001),
    (CSR_PROFILE_BASE + 4 * PROFILE_CLASS, 0xFFFF_03FF, 0b0010),
    (CSR_PROFILE_BASE + 4 * PROFILE_CLASS, 0x77FF_FFFF, 0b1000),
    (CSR_PROFILE_BASE + 4 * PROFILE_CLASS, 0xFFFF_FFFF, 0b0000),
    (CSR_PROFILE_BASE + 4 * PROFILE_CLASS, 0x0000_0000, 0b0100),
    (CSR_IRQ_ENABLE, 0x0000_000F, 0b1110),
    (CSR_IRQ_ENABLE, 0x0000_000A, 0b0001),
    (CSR_IRQ_ENABLE, 0x0000_0000, 0b1110),
    (CSR_MOVE_LIMIT, 0x0000_0003, 0b1110),
    (CSR_MOVE_LIMIT, 0x0000_0003, 0b0001),
    (CSR_MOVE_LIMIT, 0x0000_000C, 0b0000),
]


@cocotb.test()
async def regs_byte_strobes(dut):
    """Partial strobes on PROFILE, IRQ_ENABLE and MOVE_LIMIT write only their bytes. Keys of
    the class then follow the merged profile (VRF 3 by override)."""
    env, log, pins = await setup(dut, seed=4202, pins=True)
    loader = TableLoader(env)
    await loader.next_hops({index: random_next_hop(env.rng) for index in range(1, 8)})
    await loader.routes([Route(0, FAMILY_IPV4, 8, ipv4(10, 0, 0, 0), KIND_NEXT_HOP, 6), Route(3, FAMILY_IPV4, 8, ipv4(10, 0, 0, 0), KIND_NEXT_HOP, 5)])
    values = dict(RW_RESET)
    values[CSR_PROFILE_BASE + 4 * PROFILE_CLASS] = PROFILE_RESET
    for register, value, strobe in STROBE_WRITES:
        record = await pins.write(register, value, strobe=strobe)
        assert record.response == OKAY
        values[register] = merged(values[register], value, strobe)
        read = await env.csr_read(register)
        assert read == values[register], (
            f"{register:#05x} reads {read:#x} after {value:#010x} with strobes {strobe:04b}, expected {values[register]:#x}"
        )
    profile = values[CSR_PROFILE_BASE + 4 * PROFILE_CLASS]
    assert profile == profile_word(vrf=3, vrf_override=1, route_enable=1, port_class=0x77)
    env.model.set_profile(PROFILE_CLASS, profile, env.sb.keys_accepted, env.sb.keys_accepted)

    keys = [key_to(env.rng.getrandbits(16), 0, FAMILY_IPV4, ipv4(10, 1, 2, n), env.rng, PROFILE_CLASS) for n in range(40)]
    env.send_keys(keys)
    await env.drain()
    hops = {record.result.next_hop for record in env.sb.records if record.key.ingress_class == PROFILE_CLASS}
    assert hops == {5}, f"keys of the merged profile forwarded to {hops}, expected next hop 5 of VRF 3"
    await finish(env)


# BAD_COMMAND INTERRUPT
async def bad_command_irq(dut, seed, exact):
    """A five-beat MEM_READ completion and a BAD_COMMAND completion behind a held completion
    port, twice, with bit 3 alone enabled. With exact, IRQ_STATUS must hold bit 3 at the end of
    the cycle whose edge hands over the BAD_COMMAND beat, and irq must be high from the next edge.
    Without it, irq must stay low through that edge and be high a few cycles later."""
    env, log, pins = await setup(dut, seed=seed, pins=True)
    assert await env.csr_write(CSR_IRQ_ENABLE, IRQ_BAD_COMMAND) == OKAY
    log.watch_irq()
    await env.clocks(2)

    for hold in (300, 40):
        env.set_completion_backpressure(stall_phases(1 << 40, 0))
        before = len(log.edges["cpl"])
        records = [env.send_command(mem_read(MEM_NEXT_HOP, 3)), env.send_command(malformed(sync(), opcode=0x7F))]
        await env.clocks(hold)
        held_edge = env.cycle

        # IRQ_STATUS read aimed at the edge after the MEM_READ's last beat, which with the port
        # ready from then on is the edge that hands over the BAD_COMMAND completion
        def moved(before=before):
            return len(log.edges["cpl"]) >= before + 5

        reader = cocotb.start_soon(pins.read(CSR_IRQ_STATUS, when=moved)) if exact else None
        env.set_completion_backpressure(None if exact else ready_random(env.rng, 0.4))
        await env.wait_until(lambda: all(record.done.is_set() for record in records), 5_000, "completions after the hold")
        env.set_completion_backpressure(None)
        await env.clocks(4)
        assert [record.completion.status for record in records] == [ST_OK, ST_BAD_COMMAND]
        beats = log.edges["cpl"][before:]
        assert len(beats) == 6, f"{len(beats)} completion beats handed over, expected 5 and 1"
        last = beats[5]
        assert last > held_edge, "the completion left while the port was held"
        high = [edge for edge in range(log.irq_start, last + 1) if log.irq_at(edge)]
        assert not high, f"irq high at edges {high[:5]}, before the BAD_COMMAND completion moved at edge {last}"
        if exact:
            status, response, read_edge = await reader
            assert (read_edge, response) == (last, OKAY), f"IRQ_STATUS read at edge {read_edge}, aimed at {last}"
            assert status == IRQ_BAD_COMMAND, (
                f"IRQ_STATUS read {status:#x} with its AR handshake in the cycle in which the BAD_COMMAND "
                f"completion moved (edge {last})"
            )
            rise = next((edge for edge in range(last, env.cycle - 1) if log.irq_at(edge)), None)
            assert log.irq_at(last + 1) == 1, f"irq rose at edge {rise}, expected {last + 1}"
        else:
            assert log.irq_at(last + 4) == 1, "irq still low 4 cycles after the BAD_COMMAND completion moved"
        assert await env.csr_read(CSR_IRQ_STATUS) == IRQ_BAD_COMMAND

        # A good command leaves the bit clear
        assert await env.csr_write(CSR_IRQ_STATUS, IRQ_BAD_COMMAND) == OKAY
        await env.clocks(2)
        assert log.irq_at(env.cycle - 1) == 0, "irq stayed high after the W1C of bit 3"
        assert (await env.command(nh_write(3, random_next_hop(env.rng)))).status == ST_OK
        await env.clocks(4)
        assert await env.csr_read(CSR_IRQ_STATUS) == 0, "a good completion set IRQ_STATUS"
        log.watch_irq()
        await env.clocks(2)
    await finish(env)


@cocotb.test()
async def regs_bad_command_irq(dut):
    """IRQ_STATUS bit 3 is set by a BAD_COMMAND completion only once it is handed over."""
    await bad_command_irq(dut, 4203, exact=False)


@cocotb.test()
async def regs_bad_command_irq_cycle(dut):
    """IRQ_STATUS bit 3 is set in the cycle whose edge hands over the BAD_COMMAND completion."""
    await bad_command_irq(dut, 4206, exact=True)


# SCRUBBER PAUSE
def position(value):
    return (value >> 24) & 0x3F, value & 0xFFFFFF


def next_word(word):
    mem, addr = word
    depth = SIZES["small"]["trie"][0] if mem == MEM_TRIE_ROOT else None
    assert depth is not None and addr + 1 < depth, f"scrub position {word} is not inside the trie roots"
    return mem, addr + 1


async def corrected_entries(env):
    """Every corrected log entry, oldest first, popped."""
    entries = []
    for _ in range(20):
        status = await env.csr_read(CSR_ERRLOG_STATUS)
        if not status >> 8 & 0xFF:
            break
        entry = errlog_entry(await env.csr_read(CSR_ERRLOG_ENTRY0), await env.csr_read(CSR_ERRLOG_ENTRY1))
        entries.append(entry)
        assert await env.csr_write(CSR_ERRLOG_POP, 1) == OKAY
    return entries


@cocotb.test()
async def regs_scrub_pause(dut):
    """Clearing SCRUB_CONTROL.ENABLE stops the walk after the access in progress, and setting
    it again resumes at SCRUB_POSITION: single-bit errors planted at that word, at the word
    before it and at the start of the walk show which word is read first."""
    env, _, _ = await setup(dut, seed=4204)
    assert await env.csr_write(CSR_SCRUB_INTERVAL, 1) == OKAY
    assert await env.csr_write(CSR_SCRUB_CONTROL, 1) == OKAY
    await env.clocks(600)
    assert await env.csr_write(CSR_SCRUB_CONTROL, 0) == OKAY
    stopped = position(await env.csr_read(CSR_SCRUB_POSITION))
    await env.clocks(2_000)
    held = position(await env.csr_read(CSR_SCRUB_POSITION))
    env.log.info("scrubber stopped at %s, then reads %s", stopped, held)
    assert held in (stopped, next_word(stopped)), f"SCRUB_POSITION moved from {stopped} to {held} with ENABLE clear"
    assert held[1] >= 4, f"the scrubber covered only {held} in 600 clocks"
    await env.clocks(2_000)
    assert position(await env.csr_read(CSR_SCRUB_POSITION)) == held, "SCRUB_POSITION moved with ENABLE clear"
    assert await env.csr_read(CSR_ECC_CORRECTED) == 0

    # Single-bit errors around the resume point and at the start of the walk
    mem, addr = held
    planted = [(MEM_TRIE_ROOT, 0), (mem, addr - 1), held, next_word(held)]
    loader = TableLoader(env)
    await loader.run([mem_inject(word[0], word[1], 7) for word in planted])
    assert await env.csr_read(CSR_ECC_CORRECTED) == 0, "MEM_INJECT raised an error event"

    # One slow step, then the next few words
    assert await env.csr_write(CSR_SCRUB_INTERVAL, 400) == OKAY
    assert await env.csr_write(CSR_SCRUB_CONTROL, 1) == OKAY
    start = env.cycle
    while not await env.csr_read(CSR_ECC_CORRECTED):
        assert env.cycle - start < 3_000, "no corrected error found after ENABLE was set again"
    assert await env.csr_write(CSR_SCRUB_CONTROL, 0) == OKAY
    first = await corrected_entries(env)
    assert [(entry["mem"], entry["addr"], entry["source"]) for entry in first] == [(mem, addr, 2)], (
        f"after the resume the scrubber logged {first}, expected word {held} first"
    )
    assert await env.csr_write(CSR_SCRUB_INTERVAL, 1) == OKAY
    assert await env.csr_write(CSR_SCRUB_CONTROL, 1) == OKAY
    await env.clocks(100)
    assert await env.csr_write(CSR_SCRUB_CONTROL, 0) == OKAY
    later = [(entry["mem"], entry["addr"]) for entry in await corrected_entries(env)]
    assert later == [next_word(held)], f"the resumed walk logged {later}, expected only {next_word(held)}"
    assert await env.csr_read(CSR_SCRUB_PASSES) == 0
    assert await env.csr_read(CSR_ECC_UNCORRECTABLE) == 0
    await finish(env)


# AWPROT AND ARPROT
@cocotb.test()
async def regs_prot_ignored(dut):
    """Every awprot and arprot value reaches the same registers with the same responses, and
    a profile written with awprot 7 is the one keys use."""
    env, _, _ = await setup(dut, seed=4205)
    loader = TableLoader(env)
    await loader.next_hops({1: random_next_hop(env.rng)})
    await loader.routes([Route(0, FAMILY_IPV4, 8, ipv4(10, 0, 0, 0), KIND_NEXT_HOP, 1)])
    written = {}
    for prot in range(8):
        ingress_class = 8 + prot
        value = profile_word(vrf=prot, route_enable=prot & 1, port_class=0x10 * prot + 1)
        response = await env.csr.write(CSR_PROFILE_BASE + 4 * ingress_class, value.to_bytes(4, "little"), prot=AxiProt(prot))
        assert int(response.resp) == OKAY, f"write with awprot {prot} answered {response.resp}"
        written[ingress_class] = value
        response = await env.csr.write(CSR_SCRUB_INTERVAL, (100 + prot).to_bytes(4, "little"), prot=AxiProt(prot))
        assert int(response.resp) == OKAY
        for arprot in range(8):
            reads = [
                (CSR_ID, ID_VALUE, OKAY),
                (CSR_SCRUB_INTERVAL, 100 + prot, OKAY),
                (CSR_PROFILE_BASE + 4 * ingress_class, value, OKAY),
                (CSR_CONFIG, CONFIG_SMALL, OKAY),
                (CSR_INIT_PROGRESS, 2048, OKAY),
            ]
            for offset, want, want_response in reads:
                response = await env.csr.read(offset, 4, prot=AxiProt(arprot))
                got = (int.from_bytes(response.data, "little"), int(response.resp))
                assert got == (want, want_response), (
                    f"read of {offset:#05x} with arprot {arprot} after a write with awprot {prot} gave {got}"
                )
        response = await env.csr.read(0x0AC, 4, prot=AxiProt(prot))
        assert int(response.resp) == SLVERR, f"unmapped read with arprot {prot} answered {response.resp}"
    for ingress_class, value in written.items():
        env.model.set_profile(ingress_class, value, env.sb.keys_accepted, env.sb.keys_accepted)

    keys = [key_to(env.rng.getrandbits(16), 0, FAMILY_IPV4, ipv4(10, 0, 0, n), env.rng, 8 + n % 8) for n in range(64)]
    env.send_keys(keys)
    await env.drain()
    for record in env.sb.records:
        if record.key.ingress_class >= 8:
            prot = record.key.ingress_class - 8
            assert record.result.status == (RES_FORWARD if prot & 1 else RES_BYPASS), (
                f"key of class {record.key.ingress_class} gave status {record.result.status}"
            )
    await finish(env)
