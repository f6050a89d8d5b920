import bisect

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge

from builder import Route, TableLoader, random_next_hop
from env import UaruEnv
from pin_access import EdgeLog, PinCsr
from review_support import AimedKeys, CompletionHold, Traffic, check_counters, double_error, hold_pattern, ipv4
from uaru_model import (
    Command,
    counter_read,
    malformed,
    mem_read,
    mem_write,
    nh_write,
    route_add,
    route_del,
    route_mod,
    sync,
)
from uaru_model.consts import (
    CSR_COMMANDS,
    CSR_COMPLETIONS,
    CSR_STATUS,
    FAMILY_IPV4,
    FAMILY_IPV6,
    KIND_NEXT_HOP,
    LATENCY,
    MEM_NEXT_HOP,
    MEM_NH_COUNTER,
    MEM_RULE_COUNTER,
    OP_MEM_WRITE,
    OP_NH_WRITE,
    OP_ROUTE_ADD,
    OP_ROUTE_DEL,
    OP_ROUTE_MOD,
    SIZES,
    ST_BAD_COMMAND,
    ST_ECC_ERROR,
    ST_EXISTS,
    ST_NOT_FOUND,
    ST_OK,
    ST_OUT_OF_MEMORY,
    ST_TABLE_FULL,
    ST_UNSUPPORTED,
    STATUS_CMD_BUSY,
    STATUS_CPL_STALLED,
)

NEXT_HOPS = 8
REGION = (0, FAMILY_IPV4, ipv4(10, 0, 0, 0), 8)
SETTLE = 300  # clocks left after each step before the command port is looked at


# COMPLETION PORT
class CompletionPort:
    """Takes m_cpl_axis_tready over from the sink and records the port at every edge.

    The sink is paused once and then sleeps, so only the falling-edge driver here writes
    tready. An edge put in release_edges gets tready high whatever the mode."""

    def __init__(self, dut, env):
        self.dut = dut
        self.env = env
        self.mode = "open"
        self.beats_left = 0
        self.pattern = None
        self.release_edges = set()
        self.first_edge = None
        self.present = bytearray()
        self.waits = bytearray()
        self.lasts = bytearray()
        self.beat_edges = []
        self.last_edges = []
        self.beat_in_frame = 0
        self.hold_check = None

    async def start(self):
        self.env.set_completion_backpressure(None)
        self.env.cpl_sink.pause = True
        await ClockCycles(self.dut.clk, 3)
        cocotb.start_soon(self._drive())
        cocotb.start_soon(self._watch())
        self.hold_check = CompletionHold(self.dut, self.env)
        await ClockCycles(self.dut.clk, 2)

    def hold(self):
        self.mode = "hold"

    def open(self):
        self.mode = "open"

    def follow(self, pattern):
        """tready from a pause generator (True holds the port)."""
        self.pattern = pattern
        self.mode = "pattern"

    async def hand_over(self, count, limit=2_000):
        """Let exactly count beats through, then hold. Returns their edges."""
        before = len(self.beat_edges)
        self.beats_left = count
        self.mode = "beats"
        await self.env.wait_until(lambda: len(self.beat_edges) >= before + count, limit, f"{count} completion beats")
        self.mode = "hold"
        return self.beat_edges[before : before + count]

    def at(self, table, edge):
        index = edge - self.first_edge
        return bool(table[index]) if 0 <= index < len(table) else None

    def last_beats_before(self, edge):
        return bisect.bisect_left(self.last_edges, edge)

    async def _drive(self):
        dut = self.dut
        valid = dut.m_cpl_axis_tvalid._handle.get_signal_val_binstr
        while True:
            await FallingEdge(dut.clk)
            coming = self.env.cycle + 1
            if coming in self.release_edges:
                self.release_edges.discard(coming)
                ready = True
            elif self.mode == "pattern":
                ready = not next(self.pattern)
            elif self.mode == "beats":
                ready = self.beats_left > 0
                if ready and valid() == "1":
                    self.beats_left -= 1
            else:
                ready = self.mode == "open"
            dut.m_cpl_axis_tready.value = int(ready)

    async def _watch(self):
        dut = self.dut
        valid = dut.m_cpl_axis_tvalid._handle.get_signal_val_binstr
        ready = dut.m_cpl_axis_tready._handle.get_signal_val_binstr
        last = dut.m_cpl_axis_tlast._handle.get_signal_val_binstr
        while True:
            await RisingEdge(dut.clk)
            edge = self.env.cycle
            if self.first_edge is None:
                self.first_edge = edge
            offered = valid() == "1"
            taken = offered and ready() == "1"
            final = offered and last() == "1"
            self.present.append(offered)
            self.waits.append(offered and not taken)
            self.lasts.append(final)
            if taken:
                self.beat_edges.append(edge)
                if final:
                    self.last_edges.append(edge)
                    self.beat_in_frame = 0
                else:
                    self.beat_in_frame += 1

    @property
    def stalls(self):
        return self.hold_check.stalls

    @property
    def inner_stalls(self):
        return self.hold_check.inner_stalls

    def check(self):
        errors = self.hold_check.errors
        assert not errors, f"{len(errors)} completion port errors, first: {errors[0]}"


# COMMAND PORT ON THE PINS
class CommandPins:
    """Drives s_cmd_axis beat by beat with idle gaps. The source of the environment must
    hold nothing meanwhile."""

    def __init__(self, dut, env):
        self.dut = dut
        self.env = env

    async def send(self, command, gaps):
        """Each beat held until accepted, then gaps[n] clocks with tvalid low after beat n.
        Returns the record and the acceptance edges."""
        dut = self.dut
        env = self.env
        assert not env.sb.beats_pending, "the command source still holds beats"
        record = env.sb.command_queued(command)
        env.wake_event.set()
        beats = command.beat_values()
        edges = []
        for number, beat in enumerate(beats):
            await FallingEdge(dut.clk)
            dut.s_cmd_axis_tdata.value = beat
            dut.s_cmd_axis_tlast.value = int(number == len(beats) - 1)
            dut.s_cmd_axis_tvalid.value = 1
            start = env.cycle
            while True:
                await RisingEdge(dut.clk)
                if str(dut.s_cmd_axis_tready.value) == "1":
                    edges.append(env.cycle)
                    break
                if env.cycle - start > 20_000:
                    raise AssertionError(f"watchdog: beat {number} of {command} not accepted")
            await FallingEdge(dut.clk)
            dut.s_cmd_axis_tvalid.value = 0
            dut.s_cmd_axis_tlast.value = 0
            if number < len(gaps) and gaps[number]:
                await ClockCycles(dut.clk, gaps[number])
        return record, edges


# SETUP
async def setup(dut, seed, **model_options):
    env = UaruEnv(dut, size="small", seed=seed, **model_options)
    log = EdgeLog(dut, env)
    await env.start()
    port = CompletionPort(dut, env)
    await port.start()
    loader = TableLoader(env)
    await loader.next_hops({index: random_next_hop(env.rng) for index in range(1, NEXT_HOPS + 1)})
    await loader.routes([Route(0, FAMILY_IPV4, 8, ipv4(10, 0, 0, 0), KIND_NEXT_HOP, 1)])
    traffic = Traffic(env, AimedKeys(env.rng, [REGION]), depth=64).start()
    await env.clocks(200)
    return env, log, port, PinCsr(dut, env, log), traffic


async def finish(env, port, traffic):
    port.open()
    await traffic.stop()
    await env.drain()
    await check_counters(env)
    env.finish()
    port.check()


def lasts_since(log, count_before):
    return log.edges["cmd_last"][count_before:]


async def aimed_completions_read(env, port, pins, edge):
    """COMPLETIONS with its AR handshake at edge, compared with the last beats before it."""
    value, response, handshake = await pins.read(CSR_COMPLETIONS, at=edge)
    assert response == 0 and handshake == edge, f"COMPLETIONS read aimed at edge {edge} handshook at {handshake}"
    return value, port.last_beats_before(handshake)


# QUEUE OF FOUR WITH MULTI-BEAT COMPLETIONS
@cocotb.test()
async def cpl_queue_multibeat(dut):
    """A MEM_READ or COUNTER_READ completion stays in the queue until its last beat enters
    the port register. Held from idle, it leaves room for three more completions and one
    command held whole. Each beat is then handed over on its own, with COMPLETIONS read
    in the cycle of that beat."""
    env, log, port, pins, traffic = await setup(dut, seed=4401)
    rng = env.rng
    tag = 0x4400
    for reader, beats in ((mem_read(MEM_NEXT_HOP, 2), 5), (counter_read(MEM_NH_COUNTER, 1), 2)):
        port.hold()
        await env.clocks(4)
        reader.tag = tag
        commands = [reader] + [nh_write(2 + n, random_next_hop(rng), tag=tag + 1 + n) for n in range(6)]
        tag += 16
        before = len(log.edges["cmd_last"])
        records = [env.send_command(command) for command in commands]
        await env.clocks(1_500)

        # Held from idle
        accepted = len(lasts_since(log, before))
        assert accepted == 5, f"{reader.name}: {accepted} commands accepted behind its held completion, expected 5"
        status = await env.csr_read(CSR_STATUS)
        assert status & STATUS_CPL_STALLED and not status & STATUS_CMD_BUSY, f"{reader.name}: STATUS {status:#x}"
        completed = len(port.last_edges)

        # One beat at a time
        edges = []
        for beat in range(beats):
            edge = env.cycle + 6
            port.release_edges.add(edge)
            value, want = await aimed_completions_read(env, port, pins, edge)
            assert edge in port.beat_edges, f"{reader.name}: beat {beat} not handed over at edge {edge}"
            edges.append(edge)
            assert value == want == completed, (
                f"{reader.name}: COMPLETIONS {value} with the AR handshake on beat {beat}, {completed} completions before"
            )
            await env.clocks(SETTLE)
            accepted = len(lasts_since(log, before))
            want_accepted = 5 if beat < beats - 2 else 6 if beat == beats - 2 else 7
            env.log.info("%s beat %d at edge %d: %d commands accepted", reader.name, beat, edge, accepted)
            assert accepted == want_accepted, (
                f"{reader.name}: {accepted} commands accepted after beat {beat} of {beats}, expected {want_accepted}"
            )
        value = await env.csr_read(CSR_COMPLETIONS)
        assert value == completed + 1, f"{reader.name}: COMPLETIONS {value} after its last beat, expected {completed + 1}"

        # The fifth NH_WRITE waits for the last beat to enter the port register, the sixth for the port to move
        assert records[5].first_beat_cycle > edges[beats - 2], (
            f"{reader.name}: command 5 accepted at edge {records[5].first_beat_cycle}, before its last beat "
            f"entered the port register at edge {edges[beats - 2]}"
        )
        assert records[6].first_beat_cycle > edges[beats - 1], (
            f"{reader.name}: command 6 accepted at edge {records[6].first_beat_cycle}, before beat "
            f"{beats - 1} was handed over at edge {edges[beats - 1]}"
        )
        port.open()
        await env.wait_until(lambda: all(record.done.is_set() for record in records), 20_000, "completions")

        # Commit points place NH_WRITE 1 to 3 before the port moved and 4 after its last beat entered
        early = env.sb.keys_before_cycle(edges[0] - LATENCY)
        late = env.sb.keys_before_cycle(edges[beats - 2] - LATENCY)
        points = [record.completion.commit_point for record in records]
        env.log.info("%s: commit points %s, floors %d and %d", reader.name, points, early, late)
        assert all(point < early for point in points[1:4]), f"{reader.name}: commit points {points}, floor {early}"
        assert all(point >= late for point in points[4:]), f"{reader.name}: commit points {points}, floor {late}"
    await finish(env, port, traffic)


# COUNTERS AROUND MULTI-BEAT FRAMES
async def aim_beat(env, port, frame, beat, offset, limit=5_000):
    """Falling edge before the edge that is offset edges after the handover of beat beat
    of completion frame (counted from 0). The port must be open."""
    start = env.cycle
    dut = env.dut
    while True:
        await FallingEdge(dut.clk)
        if len(port.last_edges) == frame and port.beat_in_frame == beat and str(dut.m_cpl_axis_tvalid.value) == "1":
            target = env.cycle + 1 + offset
            break
        if env.cycle - start > limit:
            raise AssertionError(f"watchdog: beat {beat} of completion {frame} not seen")
    while env.cycle + 1 < target:
        await FallingEdge(dut.clk)
    return target


async def aim_command_beat(env, log, beat, offset, limit=5_000):
    """As aim_beat for the next command on s_cmd_axis."""
    start = env.cycle
    dut = env.dut
    while True:
        await FallingEdge(dut.clk)
        cmd, lasts = log.edges["cmd"], log.edges["cmd_last"]
        done = bisect.bisect_right(cmd, lasts[-1]) if lasts else 0
        moving = str(dut.s_cmd_axis_tvalid.value) == "1" and str(dut.s_cmd_axis_tready.value) == "1"
        if moving and len(cmd) - done == beat:
            target = env.cycle + 1 + offset
            break
        if env.cycle - start > limit:
            raise AssertionError(f"watchdog: command beat {beat} not seen")
    while env.cycle + 1 < target:
        await FallingEdge(dut.clk)
    return target


@cocotb.test()
async def cpl_counters_multibeat(dut):
    """COMPLETIONS and COMMANDS read in the cycle of a middle beat, of the last beat and one
    cycle later, on frames of two and five beats with keys flowing."""
    env, log, port, pins, traffic = await setup(dut, seed=4402)
    rng = env.rng
    failures = []
    cases = 0

    # Completions
    for make, beats in ((lambda tag: mem_read(MEM_NEXT_HOP, 3, tag=tag), 5),
                        (lambda tag: counter_read(MEM_NH_COUNTER, 1, tag=tag), 2)):
        for beat, offset in ((beats // 2 if beats > 2 else 0, 0), (beats - 1, 0), (beats - 1, 1)):
            frame = len(port.last_edges)
            record = env.send_command(make(0x4500 + cases))
            target = await aim_beat(env, port, frame, beat, offset)
            value, response, handshake = await pins.read(CSR_COMPLETIONS, immediate=True)
            assert response == 0 and handshake == target, f"COMPLETIONS read aimed at {target} handshook at {handshake}"
            want = frame + (1 if beat == beats - 1 and offset else 0)
            assert port.last_beats_before(handshake) == want
            cases += 1
            if value != want:
                failures.append(f"COMPLETIONS {value} at beat {beat} + {offset} of a {beats}-beat completion, expected {want}")
            await env.wait_event(record.done, 20_000, "completion")

    # Commands
    for make, beats in ((lambda tag: mem_write(MEM_NEXT_HOP, 4, random_next_hop(rng), tag=tag), 5),
                        (lambda tag: route_mod(0, FAMILY_IPV4, 8, ipv4(10, 0, 0, 0), index=rng.randint(1, NEXT_HOPS), tag=tag), 2)):
        for beat, offset in ((beats // 2 if beats > 2 else 0, 0), (beats - 1, 0), (beats - 1, 1)):
            commands = len(log.edges["cmd_last"])
            record = env.send_command(make(0x4600 + cases))
            target = await aim_command_beat(env, log, beat, offset)
            value, response, handshake = await pins.read(CSR_COMMANDS, immediate=True)
            assert response == 0 and handshake == target, f"COMMANDS read aimed at {target} handshook at {handshake}"
            want = commands + (1 if beat == beats - 1 and offset else 0)
            assert bisect.bisect_left(log.edges["cmd_last"], handshake) == want
            cases += 1
            if value != want:
                failures.append(f"COMMANDS {value} at beat {beat} + {offset} of a {beats}-beat command, expected {want}")
            await env.wait_event(record.done, 20_000, "completion")

    env.log.info("%d aimed counter reads, %d wrong", cases, len(failures))
    assert not failures, f"{len(failures)} of {cases} reads wrong, first: {failures[0]}"
    await finish(env, port, traffic)


# STATUS BITS AT EXACT CYCLES
def stalled_expectation(port, edge):
    """CPL_STALLED for a STATUS read with its AR handshake at edge, where the port state
    decides it: set while a completion is refused in that cycle, clear when no completion
    is on the port in that cycle or the next, or its last beat leaves then with none behind
    it. None elsewhere."""
    if port.at(port.waits, edge):
        return True
    present, following = port.at(port.present, edge), port.at(port.present, edge + 1)
    if following is False and (present is False or (port.at(port.lasts, edge) and not port.at(port.waits, edge))):
        return False
    return None


@cocotb.test()
async def cpl_status_bits(dut):
    """STATUS.CPL_STALLED read in the cycles around the first cycle of a held completion,
    the last held cycle, the release and mid-frame holds, and CMD_BUSY in the cycle before
    the last beat of a command on an idle block and in the first cycle in which
    s_cmd_axis_tready is high again."""
    env, log, port, pins, traffic = await setup(dut, seed=4403)
    checked = {True: 0, False: 0}
    failures = []

    async def status_at(edge, what):
        value, response, handshake = await pins.read(CSR_STATUS, at=edge)
        assert response == 0 and handshake == edge, f"{what}: STATUS read aimed at {edge} handshook at {handshake}"
        return value, handshake

    def judge(value, edge, what):
        want = stalled_expectation(port, edge)
        if want is None:
            env.log.info("%s: edge %d not decided by the port state, CPL_STALLED %d", what, edge, bool(value & STATUS_CPL_STALLED))
            return
        checked[want] += 1
        if bool(value & STATUS_CPL_STALLED) != want:
            failures.append(f"{what}: CPL_STALLED {int(not want)} at edge {edge}, expected {int(want)}")
            env.log.error(failures[-1])

    # No completion with tready low
    port.hold()
    for _ in range(4):
        value, edge = await status_at(env.cycle + 3, "idle and held")
        judge(value, edge, "idle and held")

    # One-beat completions held, then released, read from two cycles before to two after
    for offset in (-2, -1, 0, 1, 2):
        record = env.send_command(sync(tag=0x4700 + offset + 8))
        await env.wait_until(lambda: bool(port.waits) and port.waits[-1], 5_000, "held SYNC completion")
        await env.clocks(20)
        release = env.cycle + 8
        port.release_edges.add(release)
        value, edge = await status_at(release + offset, f"release {offset:+d}")
        judge(value, edge, f"release {offset:+d}")
        await env.wait_event(record.done, 2_000, "SYNC completion")
        assert port.beat_edges[-1] == release, f"SYNC completion handed over at {port.beat_edges[-1]}, aimed {release}"

    # First cycle of a held completion, met by back-to-back reads over several tries
    first_cycles = 0
    for delay in range(6):
        record = env.send_command(nh_write(5, random_next_hop(env.rng), tag=0x4710 + delay))
        await env.clocks(delay)
        for _ in range(400):
            value, _, edge = await pins.read(CSR_STATUS)
            if port.at(port.waits, edge):
                if not port.at(port.present, edge - 1):
                    first_cycles += 1
                    judge(value, edge, "first held cycle")
                break
        await port.hand_over(1)
        await env.wait_event(record.done, 2_000, "NH_WRITE completion")
    env.log.info("%d reads in the first cycle of a held completion", first_cycles)

    # Holds inside a MEM_READ completion
    record = env.send_command(mem_read(MEM_NEXT_HOP, 6, tag=0x4720))
    await env.wait_until(lambda: bool(port.waits) and port.waits[-1], 5_000, "held MEM_READ completion")
    await env.clocks(10)
    for beat in range(5):
        release = env.cycle + 10
        port.release_edges.add(release)
        for offset in (0,) if beat == 4 else (-1, 4):
            value, edge = await status_at(release + offset, f"MEM_READ beat {beat} {offset:+d}")
            judge(value, edge, f"MEM_READ beat {beat} {offset:+d}")
        await env.clocks(10)
    await env.wait_event(record.done, 2_000, "MEM_READ completion")

    # CMD_BUSY around the start of a route command on an idle block
    port.open()
    await env.clocks(50)
    for number in range(4):
        command = route_add(10 + number, FAMILY_IPV4, 16, ipv4(10, number, 0, 0), index=2, tag=0x4730 + number)
        record = env.send_command(command)
        if number % 2 == 0:
            header = await aim_command_beat(env, log, 0, 0)
            value, _, edge = await pins.read(CSR_STATUS, immediate=True)
            assert edge == header, f"STATUS read aimed at the header edge {header} handshook at {edge}"
            await env.wait_event(record.done, 20_000, "route completion")
            assert record.last_beat_cycle == edge + 1, f"last beat at {record.last_beat_cycle}, header at {edge}"
            if value & STATUS_CMD_BUSY:
                failures.append(f"CMD_BUSY set at edge {edge}, the cycle before the last beat of {command} on an idle block")
            continue
        start = env.cycle
        while True:
            await FallingEdge(dut.clk)
            if record.last_beat_cycle is not None and str(dut.s_cmd_axis_tready.value) == "1":
                break
            assert env.cycle - start < 5_000, "watchdog: s_cmd_axis_tready stayed low"
        value, _, edge = await pins.read(CSR_STATUS, immediate=True)
        await env.wait_event(record.done, 20_000, "route completion")
        ready = log.edges["cmd_ready"]
        first_ready = ready[bisect.bisect_right(ready, record.last_beat_cycle)]
        env.log.info(
            "%s: last beat %d, tready high again at %d, read at %d, completion valid at %d",
            command, record.last_beat_cycle, first_ready, edge, record.presented_cycle,
        )
        assert edge == first_ready, f"STATUS read at {edge}, first tready edge {first_ready}"
        assert record.presented_cycle > edge + 16, "the route command completed too early to judge CMD_BUSY"
        if not value & STATUS_CMD_BUSY:
            failures.append(f"CMD_BUSY clear at edge {edge}, the first edge with s_cmd_axis_tready high after the last beat of {command}")

    env.log.info("CPL_STALLED checked %d times set and %d times clear", checked[True], checked[False])
    assert not failures, f"{len(failures)} wrong STATUS reads, first: {failures[0]}"
    assert checked[True] >= 8 and checked[False] >= 8, f"too few decided reads: {checked}"
    await finish(env, port, traffic)


# PARTIAL COMMANDS
@cocotb.test()
async def cmd_partial_gaps(dut):
    """Commands sent with long idle gaps between their beats: on an idle block, behind a
    running command, and as the sixth command against a held completion port."""
    env, log, port, pins, traffic = await setup(dut, seed=4404)
    rng = env.rng
    driver = CommandPins(dut, env)
    ready_edges = log.edges["cmd_ready"]

    def ready_throughout(first, last):
        low = bisect.bisect_left(ready_edges, first)
        high = bisect.bisect_right(ready_edges, last)
        return high - low == last - first + 1

    # Idle block, a gap of 1,500 clocks after the header
    commands_before = await env.csr_read(CSR_COMMANDS)
    reads = []

    async def gap_reads():
        await env.clocks(100)
        for _ in range(4):
            reads.append((await env.csr_read(CSR_STATUS), await env.csr_read(CSR_COMMANDS)))
            await env.clocks(250)

    reader = cocotb.start_soon(gap_reads())
    command = route_add(20, FAMILY_IPV4, 12, ipv4(10, 16, 0, 0), index=3, tag=0x4800)
    record, edges = await driver.send(command, [1_500])
    await reader
    assert edges[1] - edges[0] > 1_500
    assert ready_throughout(edges[0] + 1, edges[1]), "s_cmd_axis_tready fell during the gap of a partial command"
    for status, commands in reads:
        assert not status & STATUS_CMD_BUSY, f"STATUS {status:#x} with one beat of a two-beat command received"
        assert commands == commands_before, f"COMMANDS {commands} before the last beat, {commands_before} before the header"
    await env.wait_event(record.done, 20_000, "completion of the gapped ROUTE_ADD")
    assert record.completion.status == ST_OK

    # Behind a running command, gaps after every beat of a MEM_WRITE
    running = env.send_command(route_add(21, FAMILY_IPV4, 20, ipv4(10, 32, 16, 0), index=4, tag=0x4801))
    await env.wait_until(lambda: running.last_beat_cycle is not None, 1_000, "last beat of the running command")
    await env.wait_until(lambda: bool(ready_edges) and ready_edges[-1] > running.last_beat_cycle, 5_000, "start")
    record, edges = await driver.send(mem_write(MEM_NEXT_HOP, 7, random_next_hop(rng), tag=0x4802), [30, 30, 30, 30])
    env.log.info("MEM_WRITE beats at %s, running command completed at %s", edges, running.presented_cycle)
    assert ready_throughout(edges[0] + 1, edges[-1]), "s_cmd_axis_tready fell between beats of the command held ahead"
    await env.wait_event(record.done, 20_000, "completion of the gapped MEM_WRITE")

    # Sixth command against a held port, its header and last beat 1,000 clocks apart
    port.hold()
    await env.clocks(4)
    before = len(log.edges["cmd_last"])
    held = [env.send_command(nh_write(1 + n, random_next_hop(rng), tag=0x4810 + n)) for n in range(5)]
    await env.clocks(1_000)
    assert len(lasts_since(log, before)) == 5, f"{len(lasts_since(log, before))} of 5 commands accepted"
    sixth, edges = await driver.send(route_mod(0, FAMILY_IPV4, 8, ipv4(10, 0, 0, 0), index=5, tag=0x4815), [1_000])
    assert ready_throughout(edges[0] + 1, edges[1]), "s_cmd_axis_tready fell during the gap of the sixth command"
    seventh = env.send_command(sync(tag=0x4816))
    await env.clocks(SETTLE)
    assert seventh.first_beat_cycle is None, f"a seventh command was accepted at edge {seventh.first_beat_cycle}"
    status = await env.csr_read(CSR_STATUS)
    assert status & STATUS_CPL_STALLED and not status & STATUS_CMD_BUSY, f"STATUS {status:#x} with five completions held"
    release = env.cycle
    port.open()
    await env.wait_until(lambda: seventh.done.is_set(), 20_000, "completions after the hold")
    moved = min(edge for edge in port.beat_edges if edge > release)
    assert seventh.first_beat_cycle > moved, "the seventh command was accepted before the completion port moved"
    assert all(record.completion.status == ST_OK for record in held + [sixth, seventh])
    await finish(env, port, traffic)


# EVERY STATUS THROUGH A STALLING PORT
EXHAUST_VRFS = 150  # each /8 takes a level-2 block, and the small bank has 129 words free


@cocotb.test()
async def cpl_every_status(dut):
    """Commands that complete with every status the ports can give, sent at once under key
    traffic while the completion port stalls for up to 400 clocks at a time. Completions
    keep command order, frames hold still while stalled, and commit points never fall."""
    env, log, port, pins, traffic = await setup(dut, seed=4405, allow_out_of_memory=True)
    rng = env.rng
    entries = SIZES["small"]["long_prefix"]
    misc = [
        nh_write(2, random_next_hop(rng)),
        route_add(0, FAMILY_IPV4, 8, ipv4(10, 0, 0, 0), index=3),
        route_del(0, FAMILY_IPV4, 16, ipv4(10, 99, 0, 0)),
        route_mod(0, FAMILY_IPV4, 24, ipv4(10, 99, 1, 0), index=2),
        malformed(nh_write(3, random_next_hop(rng)), beats=2),
        Command(0x7E),
        mem_read(MEM_NEXT_HOP, 2),
        double_error(MEM_RULE_COUNTER, 7, 0),
        counter_read(MEM_RULE_COUNTER, 7),
        counter_read(MEM_RULE_COUNTER, 7, clear=True),
        counter_read(MEM_RULE_COUNTER, 7),
        sync(),
    ]
    long_prefixes = [
        route_add(0, FAMILY_IPV6, 80, (0x2001_0DB8_0000_0000 | n) << 64, index=1 + n % NEXT_HOPS)
        for n in range(entries + 1)
    ]
    exhaust = [route_add(vrf, FAMILY_IPV4, 8, ipv4(10, 0, 0, 0), index=4) for vrf in range(1, EXHAUST_VRFS + 1)]
    commands = []
    for number, command in enumerate(exhaust):
        commands.append(command)
        if number % 8 == 0 and misc:
            commands.append(misc.pop(0))
        if number % 4 == 1 and long_prefixes:
            commands.append(long_prefixes.pop(0))
    commands += misc + long_prefixes
    for number, command in enumerate(commands):
        command.tag = 0x4900 + number

    port.follow(hold_pattern(rng, 50, 400, 5, 40))
    records = [env.send_command(command) for command in commands]
    await env.wait_until(lambda: all(record.done.is_set() for record in records), 400_000, "every completion", step=64)
    port.open()

    seen = {}
    for record in records:
        seen[record.completion.status] = seen.get(record.completion.status, 0) + 1
    env.log.info("statuses %s, %d stalled edges, %d inside a frame", seen, port.stalls, port.inner_stalls)
    for status in (ST_OK, ST_EXISTS, ST_NOT_FOUND, ST_OUT_OF_MEMORY, ST_TABLE_FULL, ST_BAD_COMMAND, ST_ECC_ERROR):
        assert status in seen, f"no completion with status {status}: {seen}"
    assert ST_UNSUPPORTED not in seen
    assert [record.completion.tag for record in records] == [command.tag for command in commands]
    assert port.inner_stalls > 0, "no stall inside a multi-beat completion"

    # Commit points of the commands that changed a table
    writing = (OP_ROUTE_ADD, OP_ROUTE_DEL, OP_ROUTE_MOD, OP_NH_WRITE, OP_MEM_WRITE)
    points = [record.completion.commit_point for record in records
              if record.completion.status == ST_OK and record.command.opcode in writing]
    falls = [(a, b) for a, b in zip(points, points[1:]) if b < a]
    assert not falls, f"commit points fall: {falls[:4]}"
    await finish(env, port, traffic)
