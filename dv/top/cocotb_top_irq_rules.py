import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from env import UaruEnv
from pin_access import EdgeLog, PinCsr
from review_support import ipv4
from uaru_model import Command, malformed, mem_read, nh_write, route_add, sync
from uaru_model.consts import (
    CSR_COMMANDS,
    CSR_COMPLETIONS,
    CSR_IRQ_ENABLE,
    CSR_IRQ_STATUS,
    CSR_MOVE_LIMIT,
    CSR_PROFILE_BASE,
    CSR_SCRUB_INTERVAL,
    CSR_STATUS,
    FAMILY_IPV4,
    OP_SYNC,
    PROFILE_RESET,
    SIZES,
    ST_BAD_COMMAND,
    ST_OK,
)

OKAY = 0
BAD_COMMAND_BIT = 1 << 3
CSR_BUCKET_BUDGET = 0x01C
CPL_STALLED = 1 << 2
PARK_LIMIT = 5_000
FIRST_ACCESS_CYCLES = 4  # a CSR access presented in the first cycle after reset is accepted within this


# COMPLETION PORT
class CompletionPort:
    """m_cpl_axis_tready driven by the test, so that a handover lands on a chosen edge. The
    sink of the environment is paused first, and a paused sink sleeps and leaves tready
    alone until its pause changes."""

    def __init__(self, dut, env):
        self.dut = dut
        self.env = env

    async def take(self):
        sink = self.env.cpl_sink
        sink.clear_pause_generator()
        sink.pause = True
        await self.env.clocks(3)
        await FallingEdge(self.dut.clk)
        self.dut.m_cpl_axis_tready.value = 0

    def give_back(self):
        self.env.cpl_sink.pause = False

    async def before(self, edge):
        """Return at the falling edge just before rising edge edge."""
        while True:
            await FallingEdge(self.dut.clk)
            coming = self.env.cycle + 1
            if coming == edge:
                return
            assert coming < edge, f"completion port aimed at edge {edge} found edge {coming} already"

    async def drive(self, edges):
        """tready high at exactly the given edges. It is written before every edge in their
        span, because the paused sink can still wake and drive it low."""
        edges = set(edges)
        await self.before(min(edges))
        for edge in range(min(edges), max(edges) + 1):
            if edge != min(edges):
                await FallingEdge(self.dut.clk)
            self.dut.m_cpl_axis_tready.value = 1 if edge in edges else 0
        await FallingEdge(self.dut.clk)
        self.dut.m_cpl_axis_tready.value = 0


# EXPECTED BIT 3 AND IRQ
def bit3_rules(origin, end, status, enable, events=(), clears=(), enables=None):
    """Bit 3 of IRQ_STATUS after each edge, and irq at each edge, from origin to end.

    status and enable are the bits as they stand before edge origin. An event at edge x sets
    the bit whatever a W1C taking effect at x does. irq after edge x is the bit after x and
    IRQ_ENABLE bit 3 after x - 1, so irq follows an enable write one cycle late. irq sampled
    at edge x + 1 is irq after edge x.
    """
    enables = enables or {}
    status_after = {}
    irq_at = {}
    for edge in range(origin, end + 1):
        enable_before = enable
        enable = enables.get(edge, enable)
        if edge in events:
            status = 1
        elif edge in clears:
            status = 0
        status_after[edge] = status
        irq_at[edge + 1] = status & enable_before
    return status_after, irq_at


def check_irq(log, irq_at, label):
    recorded = log.irq_start + len(log.irq) - 1
    assert recorded >= max(irq_at), f"{label}: irq recorded only to edge {recorded}"
    wrong = [(edge, log.irq_at(edge), want) for edge, want in sorted(irq_at.items()) if log.irq_at(edge) != want]
    assert not wrong, f"{label}: irq (edge, seen, expected) {wrong[:6]}"


# SETUP
async def setup(dut, seed, enable=True):
    env = UaruEnv(dut, size="small", seed=seed)
    log = EdgeLog(dut, env)
    await env.start()
    pins = PinCsr(dut, env, log)
    port = CompletionPort(dut, env)
    if enable:
        assert await env.csr_write(CSR_IRQ_ENABLE, BAD_COMMAND_BIT) == OKAY
    log.watch_irq()
    await port.take()
    return env, log, pins, port


async def park(env, command, settle=12):
    """Send command behind the held completion port and return once its completion waits."""
    dut = env.dut
    record = env.send_command(command)
    start = env.cycle
    while True:
        await FallingEdge(dut.clk)
        if str(dut.m_cpl_axis_tvalid.value) == "1":
            break
        assert env.cycle - start < PARK_LIMIT, f"no completion offered for {command}"
    await env.clocks(settle)
    return record


async def hand_over(env, log, port, record, edge, label):
    """Open the port for the one edge edge and check that the completion left there."""
    before = len(log.edges["cpl"])
    await port.drive([edge])
    await env.clocks(8)
    moved = log.edges["cpl"][before:]
    assert moved == [edge], f"{label}: completion beats handed over at {moved}, the port was open at edge {edge} only"
    await env.wait_event(record.done, 100, f"{label}: completion record")
    return edge


async def clear_bit(env, pins):
    record = await pins.write(CSR_IRQ_STATUS, BAD_COMMAND_BIT)
    assert record.response == OKAY
    await env.clocks(2)


async def finish(env, port):
    port.give_back()
    await env.drain()
    await env.check_counters()
    env.finish()


# W1C AT THE HANDOVER
@cocotb.test()
async def irq_w1c_meets_handover(dut):
    """A W1C of bit 3 taking effect one cycle before, in, and one cycle after the edge that
    hands over a BAD_COMMAND completion, with the bit set before and with it clear."""
    env, log, pins, port = await setup(dut, seed=4301)

    # (offset of the W1C from the handover, bit set before, AR edge of the check read from the handover)
    for offset, set_before, read_offset in ((0, True, 0), (0, False, 0), (0, True, 1), (-1, True, -1), (1, True, 1)):
        label = f"W1C at handover{offset:+d}, bit {'set' if set_before else 'clear'} before"
        if set_before:
            record = await park(env, malformed(sync(tag=0x100), opcode=0x7F))
            await hand_over(env, log, port, record, env.cycle + 6, label)
        status = int(set_before)
        assert await env.csr_read(CSR_IRQ_STATUS) == (BAD_COMMAND_BIT if set_before else 0), f"{label}: bit 3 before"

        record = await park(env, malformed(sync(tag=0x200 + offset), opcode=0x7E))
        origin = env.cycle + 2
        handover = env.cycle + 12
        effect = handover + offset
        writer = cocotb.start_soon(pins.write(CSR_IRQ_STATUS, BAD_COMMAND_BIT, at=effect - 1))
        reader = cocotb.start_soon(pins.read(CSR_IRQ_STATUS, at=handover + read_offset))
        await hand_over(env, log, port, record, handover, label)
        written = await writer
        value, response, read_edge = await reader
        assert record.completion.status == ST_BAD_COMMAND
        assert written.effect == effect, f"{label}: the W1C took effect at edge {written.effect}, aimed at {effect}"
        assert read_edge == handover + read_offset and response == OKAY

        status_after, irq_at = bit3_rules(origin, handover + 4, status, 1, events={handover}, clears={effect})
        want = status_after[read_edge]
        assert value == want * BAD_COMMAND_BIT, (
            f"{label}: IRQ_STATUS read at edge {read_edge} gave {value:#x}, expected bit 3 = {want}"
        )
        check_irq(log, irq_at, label)
        final = await env.csr_read(CSR_IRQ_STATUS)
        assert final == status_after[handover + 4] * BAD_COMMAND_BIT, f"{label}: IRQ_STATUS {final:#x} afterwards"
        if final:
            await clear_bit(env, pins)
    await finish(env, port)


# IRQ_ENABLE AT THE HANDOVER
@cocotb.test()
async def irq_enable_meets_handover(dut):
    """IRQ_ENABLE bit 3 set, or cleared, by a write taking effect one cycle before, in, and one
    cycle after the handover of a BAD_COMMAND completion. irq follows the status bit in its
    own cycle and an enable write one cycle after it takes effect."""
    env, log, pins, port = await setup(dut, seed=4302, enable=False)

    for enable_before in (0, 1):
        for offset in (-1, 0, 1, 2):
            label = f"IRQ_ENABLE {1 - enable_before} at handover{offset:+d}"
            assert await env.csr_write(CSR_IRQ_ENABLE, enable_before * BAD_COMMAND_BIT) == OKAY
            record = await park(env, malformed(nh_write(5, 0, tag=0x300 + offset), beats=3))
            origin = env.cycle + 2
            handover = env.cycle + 12
            effect = handover + offset
            writer = cocotb.start_soon(pins.write(CSR_IRQ_ENABLE, (1 - enable_before) * BAD_COMMAND_BIT, at=effect - 1))
            reader = cocotb.start_soon(pins.read(CSR_IRQ_STATUS, at=handover))
            await hand_over(env, log, port, record, handover, label)
            written = await writer
            value, _, _ = await reader
            assert record.completion.status == ST_BAD_COMMAND
            assert written.effect == effect, f"{label}: the write took effect at edge {written.effect}, aimed at {effect}"
            assert value == BAD_COMMAND_BIT, f"{label}: IRQ_STATUS read in the handover cycle gave {value:#x}"
            _, irq_at = bit3_rules(origin, handover + 5, 0, enable_before, events={handover}, enables={effect: 1 - enable_before})
            check_irq(log, irq_at, label)
            await clear_bit(env, pins)
    await finish(env, port)


# TWO BAD COMMANDS
@cocotb.test()
async def irq_two_bad_commands(dut):
    """Two BAD_COMMAND completions handed over back to back by a ready port, then two handed
    over four cycles apart with a W1C taking effect between them, and one in the second
    handover's cycle."""
    env, log, pins, port = await setup(dut, seed=4303)

    # Back to back, port ready from the first handover on
    label = "back to back"
    records = [await park(env, malformed(sync(tag=0x400), opcode=0x7D))]
    records.append(env.send_command(malformed(sync(tag=0x401), beats=2)))
    await env.clocks(200)
    origin = env.cycle + 2
    first = env.cycle + 6
    before = len(log.edges["cpl"])
    reader = cocotb.start_soon(pins.read(CSR_IRQ_STATUS, at=first))
    await port.drive(range(first, first + 40))
    await env.wait_until(lambda: all(record.done.is_set() for record in records), 200, label)
    await env.clocks(8)
    moved = log.edges["cpl"][before:]
    assert len(moved) == 2 and moved[0] == first, f"{label}: handovers at {moved}"
    env.log.info("%s: BAD_COMMAND completions handed over at edges %s", label, moved)
    assert [record.completion.status for record in records] == [ST_BAD_COMMAND] * 2
    value, _, _ = await reader
    assert value == BAD_COMMAND_BIT, f"{label}: IRQ_STATUS read at the first handover gave {value:#x}"
    _, irq_at = bit3_rules(origin, moved[1] + 3, 0, 1, events=set(moved))
    check_irq(log, irq_at, label)
    await clear_bit(env, pins)
    await port.take()

    # Apart, with a W1C between, and with a W1C on the second
    for clear_offset in (2, 4):
        label = f"four cycles apart, W1C at first+{clear_offset}"
        records = [await park(env, malformed(sync(tag=0x410 + clear_offset), opcode=0x7C))]
        records.append(env.send_command(malformed(sync(tag=0x420 + clear_offset), opcode=0x7B)))
        await env.clocks(200)
        origin = env.cycle + 2
        first = env.cycle + 12
        second = first + 4
        effect = first + clear_offset
        before = len(log.edges["cpl"])
        writer = cocotb.start_soon(pins.write(CSR_IRQ_STATUS, BAD_COMMAND_BIT, at=effect - 1))
        reader = cocotb.start_soon(pins.read(CSR_IRQ_STATUS, at=second - 1))
        await port.drive([first, second])
        await env.clocks(8)
        written = await writer
        value, _, read_edge = await reader
        moved = log.edges["cpl"][before:]
        assert moved == [first, second], f"{label}: handovers at {moved}, the port was open at {first} and {second}"
        await env.wait_until(lambda: all(record.done.is_set() for record in records), 100, label)
        assert [record.completion.status for record in records] == [ST_BAD_COMMAND] * 2
        assert written.effect == effect, f"{label}: the W1C took effect at edge {written.effect}, aimed at {effect}"
        status_after, irq_at = bit3_rules(origin, second + 4, 0, 1, events={first, second}, clears={effect})
        assert value == status_after[read_edge] * BAD_COMMAND_BIT, (
            f"{label}: IRQ_STATUS read at edge {read_edge} gave {value:#x}, expected bit 3 = {status_after[read_edge]}"
        )
        check_irq(log, irq_at, label)
        assert await env.csr_read(CSR_IRQ_STATUS) == BAD_COMMAND_BIT, f"{label}: bit 3 clear after the second handover"
        await clear_bit(env, pins)
    await finish(env, port)


# STALLED PORT AND RESET
@cocotb.test()
async def irq_stalled_then_reset(dut):
    """A BAD_COMMAND completion held 600 cycles by tready low leaves bit 3 clear until its
    handover. A second one held when rst_n is asserted never sets it: irq stays low in reset,
    a read in the first cycle after reset finds IRQ_STATUS 0, every register checked reads its
    reset value, and a malformed command offered at release sets the bit at its own handover."""
    env, log, pins, port = await setup(dut, seed=4304)

    # Long stall
    label = "held 600 cycles"
    record = await park(env, malformed(route_add(0, FAMILY_IPV4, 16, ipv4(10, 1, 0, 0), index=1, tag=0x500), frame_beats=1), settle=2)
    origin = env.cycle + 2
    for _ in range(3):
        assert await env.csr_read(CSR_IRQ_STATUS) == 0, f"{label}: bit 3 set while the completion waits"
        status = await env.csr_read(CSR_STATUS)
        assert status & CPL_STALLED, f"{label}: STATUS {status:#x} without CPL_STALLED while a completion waits"
        await env.clocks(190)
    handover = env.cycle + 10
    reader = cocotb.start_soon(pins.read(CSR_IRQ_STATUS, at=handover))
    await hand_over(env, log, port, record, handover, label)
    value, _, _ = await reader
    assert handover - origin > 550
    assert record.completion.status == ST_BAD_COMMAND
    assert value == BAD_COMMAND_BIT, f"{label}: IRQ_STATUS read in the handover cycle gave {value:#x}"
    _, irq_at = bit3_rules(origin, handover + 3, 0, 1, events={handover})
    check_irq(log, irq_at, label)
    await clear_bit(env, pins)

    # Registers away from their reset values
    for address, value in ((CSR_MOVE_LIMIT, 3), (CSR_BUCKET_BUDGET, 9), (CSR_SCRUB_INTERVAL, 7), (CSR_PROFILE_BASE + 4, 0x1234)):
        assert await env.csr_write(address, value) == OKAY

    # Reset while a BAD_COMMAND completion waits
    label = "reset while held"
    await park(env, malformed(sync(tag=0x600), opcode=0x7A), settle=100)
    assert str(dut.irq.value) == "0"
    in_reset = []

    async def watch_reset():
        while env.in_reset or not in_reset:
            await FallingEdge(dut.clk)
            await ReadOnly()
            if env.in_reset:
                in_reset.append((str(dut.irq.value), str(dut.m_cpl_axis_tvalid.value)))

    watcher = cocotb.start_soon(watch_reset())
    await FallingEdge(dut.clk)
    await env.reset(6, wait_init=False)
    release = env.cycle
    reader = cocotb.start_soon(pins.read(CSR_IRQ_STATUS, immediate=True))
    port.give_back()
    waiting = env.send_command(malformed(nh_write(7, 0, tag=0x601), frame_beats=2))
    value, response, read_edge = await reader
    await watcher
    assert in_reset and all(sample == ("0", "0") for sample in in_reset), f"{label}: irq or completion tvalid in reset {in_reset}"
    assert read_edge - release <= FIRST_ACCESS_CYCLES, f"{label}: first-cycle read accepted at edge {read_edge}, release at {release}"
    assert (value, response) == (0, OKAY), f"{label}: IRQ_STATUS read {value:#x} right after reset"
    log.watch_irq()

    resets = [
        (CSR_IRQ_STATUS, 0),
        (CSR_IRQ_ENABLE, 0),
        (CSR_MOVE_LIMIT, 8),
        (CSR_BUCKET_BUDGET, 64),
        (CSR_SCRUB_INTERVAL, 64),
        (CSR_PROFILE_BASE + 4, PROFILE_RESET),
        (CSR_COMMANDS, 0),
        (CSR_COMPLETIONS, 0),
    ]
    for address, want in resets:
        seen = await env.csr_read(address)
        assert seen == want, f"{label}: register {address:#05x} reads {seen:#x} after reset, reset value {want:#x}"
    assert await env.csr_write(CSR_IRQ_ENABLE, BAD_COMMAND_BIT) == OKAY
    await env.wait_init()

    await env.wait_event(waiting.done, PARK_LIMIT, f"{label}: completion of the command offered at release")
    await env.clocks(4)
    moved = [edge for edge in log.edges["cpl"] if edge > release]
    assert len(moved) == 1, f"{label}: {len(moved)} completion beats after reset, expected only the new command's"
    assert waiting.completion.status == ST_BAD_COMMAND and waiting.completion.tag == 0x601
    _, irq_at = bit3_rules(log.irq_start, moved[0] + 3, 0, 1, events={moved[0]})
    check_irq(log, {edge: want for edge, want in irq_at.items() if edge >= log.irq_start}, label)
    assert await env.csr_read(CSR_IRQ_STATUS) == BAD_COMMAND_BIT
    await env.drain()
    await env.check_counters()
    env.finish()


# EACH MALFORMATION
def reserved_sync(tag):
    return Command(OP_SYNC, tag, reserved_header=0xF)


SMALL = SIZES["small"]
MALFORMED = [
    ("unknown opcode", malformed(sync(tag=0x700), opcode=0x7F), ST_BAD_COMMAND),
    ("beats field above the table", malformed(nh_write(3, 0, tag=0x701), beats=2), ST_BAD_COMMAND),
    ("beats field below the table", malformed(route_add(0, FAMILY_IPV4, 8, ipv4(10, 0, 0, 0), index=1, tag=0x702), beats=1), ST_BAD_COMMAND),
    ("tlast early", malformed(route_add(0, FAMILY_IPV4, 8, ipv4(10, 0, 0, 0), index=1, tag=0x703), frame_beats=1), ST_BAD_COMMAND),
    ("tlast late", malformed(nh_write(3, 0, tag=0x704), frame_beats=3), ST_BAD_COMMAND),
    ("opcode and beats both wrong", malformed(sync(tag=0x705), opcode=0x7F, beats=4), ST_BAD_COMMAND),
    ("next-hop index at the depth", nh_write(SMALL["next_hop"], 0, tag=0x706), ST_BAD_COMMAND),
    ("IPv4 length 33", route_add(0, FAMILY_IPV4, 33, ipv4(10, 0, 0, 0), index=1, tag=0x707), ST_BAD_COMMAND),
    ("invalid route result kind", route_add(0, FAMILY_IPV4, 8, ipv4(10, 0, 0, 0), kind=2, index=1, tag=0x708), ST_BAD_COMMAND),
    ("memory id with no memory", mem_read(63, 0, tag=0x709), ST_BAD_COMMAND),
    ("reserved header bits set", reserved_sync(0x70A), ST_OK),
]


@cocotb.test()
async def irq_each_malformation(dut):
    """Every malformation that the command checks list completes BAD_COMMAND and sets bit 3
    exactly at its handover. A SYNC with reserved header bits set is not malformed and leaves
    the bit clear."""
    env, log, pins, port = await setup(dut, seed=4305)

    for label, command, status in MALFORMED:
        record = await park(env, command)
        origin = env.cycle + 2
        handover = env.cycle + 8
        reader = cocotb.start_soon(pins.read(CSR_IRQ_STATUS, at=handover))
        await hand_over(env, log, port, record, handover, label)
        value, _, _ = await reader
        assert record.completion.status == status, f"{label}: status {record.completion.status}, expected {status}"
        bad = int(status == ST_BAD_COMMAND)
        assert value == bad * BAD_COMMAND_BIT, f"{label}: IRQ_STATUS read in the handover cycle gave {value:#x}"
        _, irq_at = bit3_rules(origin, handover + 3, 0, 1, events={handover} if bad else set())
        check_irq(log, irq_at, label)
        if bad:
            await clear_bit(env, pins)
    await finish(env, port)
