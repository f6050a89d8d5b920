"""Top-level test environment for uaru_top.

Typical use in a cocotb test::

    env = UaruEnv(dut)
    await env.start()                      # clock, reset, wait for STATUS.INIT_DONE
    await env.run_commands([nh_write(1, entry), route_add(...)])
    env.send_keys(keys)                    # queued on the key port in order
    await env.drain()                      # every key has its result, every command its completion
    env.finish()                           # end-of-test checks, fails on any scoreboard error

Every wait is bounded in clock cycles, and a global watchdog fails a test that runs past
max_cycles. Keys are numbered from 0 after each reset, as the specification numbers them.
"""

import logging
import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import ClockCycles, Event, First, ReadOnly, RisingEdge, Timer
from cocotb.utils import get_sim_time
from cocotbext.axi import AxiLiteBus, AxiLiteMaster, AxiStreamBus, AxiStreamSink, AxiStreamSource

from runner import VERILATOR_SEED, run_seed
from scoreboard import Scoreboard
from uaru_model import UaruModel, consts

CLOCK_PERIOD_PS = 2500
UNKNOWN_AS_ZERO = str.maketrans("xzXZuUwWlLhH-", "0000000000110")
INIT_LIMIT = {"full": 140_000, "small": 4_000}


# STIMULUS SEED
def stimulus_random(seed):
    """Generator of a test whose own seed is seed, moved by the run seed of UARU_SEED.

    With no run seed it is random.Random(seed), the stimulus of the suite. A run seed is mixed in
    through a string seed, which Python hashes with SHA-512, so the generators of two tests stay
    apart on every run seed.
    """
    run = run_seed()
    if run is None:
        return random.Random(seed)
    return random.Random(f"uaru:{run}:{seed}")


def seed_note(seed):
    """Log line with the seeds of a run, to rerun it."""
    run = run_seed()
    prefix = VERILATOR_SEED[1:]
    named = [name[len(prefix) :] for name in cocotb.plusargs if name.startswith(prefix)]
    return (
        f"seeds: UARU_SEED={'unset' if run is None else run}, test seed {seed}, "
        f"Verilator seed {named[-1] if named else 'not given'}"
    )


# BACKPRESSURE PATTERNS
def ready_always():
    """Pause generator that never pauses."""
    while True:
        yield False


def ready_random(rng, ready_fraction):
    """Pause generator that is ready in about ready_fraction of the cycles."""
    while True:
        yield rng.random() >= ready_fraction


def ready_bursts(rng, ready_fraction=0.5, stall_max=40, free_max=200):
    """Alternating phases: random backpressure for a while, then none at all."""
    while True:
        for _ in range(rng.randint(1, stall_max)):
            yield rng.random() >= ready_fraction
        for _ in range(rng.randint(1, free_max)):
            yield False


class Window:
    """Per-cycle key port record between start_window() and stop_window()."""

    def __init__(self, first_cycle):
        self.first_cycle = first_cycle
        self.offered = bytearray()
        self.accepted = bytearray()
        self.result_stalled = bytearray()

    @property
    def cycles(self):
        return len(self.accepted)

    def rate(self):
        """Keys accepted per clock over the whole window."""
        return sum(self.accepted) / max(1, self.cycles)

    def offered_rate(self):
        """Keys accepted per clock in which a key was offered."""
        return sum(self.accepted) / max(1, sum(self.offered))

    def min_accepts(self, span=8):
        """Fewest keys accepted in any span consecutive cycles in which a key was offered
        every cycle and the result port never stalled (None if there is no such run)."""
        best = None
        run = 0
        accepted_in_span = 0
        for index in range(self.cycles):
            if self.offered[index] and not self.result_stalled[index]:
                run += 1
                accepted_in_span += self.accepted[index]
                if run > span:
                    accepted_in_span -= self.accepted[index - span]
                if run >= span:
                    best = accepted_in_span if best is None else min(best, accepted_in_span)
            else:
                run = 0
                accepted_in_span = 0
        return best


class UaruEnv:
    """Clock, reset, the five AXI agents, the cycle monitor, the model and the scoreboard.

    size is "full" or "small" (default from the UARU_SIZE variable that run_top sets).
    model_options go to UaruModel (allow_out_of_memory, allow_ecc_error, allow_table_full,
    units).
    """

    def __init__(self, dut, size=None, seed=1, max_cycles=2_000_000, max_errors=25, **model_options):
        self.dut = dut
        self.size = size or os.environ.get("UARU_SIZE", "full")
        self.rng = stimulus_random(seed)
        self.max_cycles = max_cycles
        self.max_errors = max_errors
        self.log = logging.getLogger("cocotb.uaru")
        self.log.info(seed_note(seed))
        # One lane per beat keeps the agents to one Python step per beat.
        self.model_options = model_options
        self.latency = None
        self.in_reset = True
        self.release_cycle = 0
        self.window = None
        self.wake_event = Event()

        for name in ("s_key_axis", "m_result_axis", "s_cmd_axis", "m_cpl_axis", "s_csr_axil"):
            logging.getLogger(f"cocotb.{dut._name}.{name}").setLevel(logging.WARNING)
        self.key_source = AxiStreamSource(
            AxiStreamBus.from_prefix(dut, "s_key_axis"), dut.clk, dut.rst_n, reset_active_level=False, byte_lanes=1
        )
        self.result_sink = AxiStreamSink(
            AxiStreamBus.from_prefix(dut, "m_result_axis"), dut.clk, dut.rst_n, reset_active_level=False, byte_lanes=1
        )
        self.cmd_source = AxiStreamSource(
            AxiStreamBus.from_prefix(dut, "s_cmd_axis"), dut.clk, dut.rst_n, reset_active_level=False, byte_lanes=1
        )
        self.cpl_sink = AxiStreamSink(
            AxiStreamBus.from_prefix(dut, "m_cpl_axis"), dut.clk, dut.rst_n, reset_active_level=False, byte_lanes=1
        )
        self.csr = AxiLiteMaster(AxiLiteBus.from_prefix(dut, "s_csr_axil"), dut.clk, dut.rst_n, reset_active_level=False)
        self.new_scoreboard()
        # Written before the simulator's first evaluation, which compares each port with an
        # internal copy that starts at its own random value. With clk low and rst_n high, that
        # evaluation finds neither a rising clock edge nor a falling reset edge.
        dut.clk.value = Immediate(0)
        dut.rst_n.value = Immediate(1)

    @property
    def cycle(self):
        """Clock cycles since time 0."""
        return int(get_sim_time("ps")) // CLOCK_PERIOD_PS

    # SETUP
    def new_scoreboard(self):
        """Fresh model and scoreboard, as after a reset."""
        self.model = UaruModel(self.size, **self.model_options)
        self.sb = Scoreboard(self.model, self.latency, self.log, Event, self.max_errors)
        if os.environ.get("UARU_DUMP"):
            self.sb.dump = open(os.environ["UARU_DUMP"], "w")

    async def start(self, reset_cycles=8, wait_init=True):
        """Start the clock and the monitor, reset the block and wait for init."""
        # Drop rst_n a quarter period after time 0 and raise the clock first at one period.
        # The falling edge clears the reset synchronizer before any clock edge, as a
        # level-sensitive clear would in silicon whatever state the flops powered up in.
        await Timer(CLOCK_PERIOD_PS // 4, unit="ps")
        self.dut.rst_n.value = Immediate(0)
        self.in_reset = True
        await Timer(CLOCK_PERIOD_PS // 4, unit="ps")
        Clock(self.dut.clk, CLOCK_PERIOD_PS, unit="ps").start(start_high=False)
        cocotb.start_soon(self._monitor())
        if os.environ.get("UARU_PORT_TRACE"):
            cocotb.start_soon(self._trace_ports(os.environ["UARU_PORT_TRACE"]))
        self.set_result_backpressure(None)
        self.set_completion_backpressure(None)
        await self.reset(reset_cycles, wait_init)

    async def reset(self, cycles=8, wait_init=True):
        """Assert rst_n for cycles clocks, drop everything queued, and wait for init."""
        self.dut.rst_n.value = 0
        self.in_reset = True
        self.key_source.clear()
        self.cmd_source.clear()
        await self.clocks(cycles)
        self.new_scoreboard()
        self.dut.rst_n.value = 1
        self.in_reset = False
        self.release_cycle = self.cycle
        if wait_init:
            await self.wait_init()

    async def wait_init(self):
        """Poll STATUS until INIT_DONE, then read CONFIG.LATENCY."""
        limit = INIT_LIMIT[self.size]
        start = self.cycle
        while not (await self.csr_read(consts.CSR_STATUS)) & consts.STATUS_INIT_DONE:
            if self.cycle - start > limit:
                raise AssertionError(f"STATUS.INIT_DONE not set {limit} cycles after reset")
            await self.clocks(256 if self.size == "full" else 16)
        self.init_cycles = self.cycle - start
        self.config = await self.csr_read(consts.CSR_CONFIG)
        self.latency = self.config & 0xFF
        self.sb.latency = self.latency

    def set_result_backpressure(self, pattern):
        """Pause generator for m_result_axis (None: always ready)."""
        if pattern is None:
            self.result_sink.clear_pause_generator()
            self.result_sink.pause = False
        else:
            self.result_sink.set_pause_generator(pattern)

    def set_completion_backpressure(self, pattern):
        """Pause generator for m_cpl_axis (None: always ready)."""
        if pattern is None:
            self.cpl_sink.clear_pause_generator()
            self.cpl_sink.pause = False
        else:
            self.cpl_sink.set_pause_generator(pattern)

    # CYCLES
    async def clocks(self, count):
        if count > 0:
            await ClockCycles(self.dut.clk, count)

    async def wait_until(self, condition, limit, what, step=1):
        """Wait until condition() holds, checking every step cycles, for at most limit cycles."""
        start = self.cycle
        while not condition():
            if self.cycle - start >= limit:
                raise AssertionError(f"watchdog: {what} not reached within {limit} cycles")
            await self.clocks(step)

    async def wait_event(self, event, limit, what):
        """Wait for event, for at most limit cycles."""
        if not event.is_set():
            await First(event.wait(), ClockCycles(self.dut.clk, limit))
        if not event.is_set():
            raise AssertionError(f"watchdog: {what} not reached within {limit} cycles")

    # MONITOR

    async def _monitor(self):
        dut = self.dut
        edge = RisingEdge(dut.clk)

        # Raw reads skip the Logic objects of handle.value, which cost more than the rest
        # of the monitor. The cocotb version is pinned, so its handle layout is known.
        def bit(handle):
            read = handle._handle.get_signal_val_binstr
            return lambda: read() == "1"

        # A data beat with unknown bits is an error, which only a four-state simulator can show
        def word(handle):
            read = handle._handle.get_signal_val_binstr
            name = handle._name

            def value():
                text = read()
                try:
                    return int(text, 2)
                except ValueError:
                    self.sb.error(f"cycle {self.cycle}: {name} has unknown bits")
                    return int(text.translate(UNKNOWN_AS_ZERO), 2)

            return value

        res_valid, cpl_valid = dut.m_result_axis_tvalid, dut.m_cpl_axis_tvalid
        key_valid, cmd_valid = dut.s_key_axis_tvalid, dut.s_cmd_axis_tvalid
        key_offered, key_ready = bit(key_valid), bit(dut.s_key_axis_tready)
        res_offered, res_ready, res_data = bit(res_valid), bit(dut.m_result_axis_tready), word(dut.m_result_axis_tdata)
        res_last = bit(dut.m_result_axis_tlast)
        cmd_offered, cmd_ready, cmd_last = bit(cmd_valid), bit(dut.s_cmd_axis_tready), bit(dut.s_cmd_axis_tlast)
        cpl_offered, cpl_ready = bit(cpl_valid), bit(dut.m_cpl_axis_tready)
        cpl_data, cpl_last = word(dut.m_cpl_axis_tdata), bit(dut.m_cpl_axis_tlast)
        cmd_ready_handle = dut.s_cmd_axis_tready
        wake = [
            RisingEdge(res_valid),
            RisingEdge(cpl_valid),
            RisingEdge(key_valid),
            RisingEdge(cmd_valid),
            RisingEdge(cmd_ready_handle),
        ]
        result_head = None
        cpl_head = None
        cpl_beats = []
        while True:
            # Sleep through stretches with no transfer possible (init, a long command)
            # until a tvalid or the command tready rises, so idle cycles cost no Python.
            if self.window is None and result_head is None and cpl_head is None and not cpl_beats:
                await ReadOnly()
                busy = res_offered() or cpl_offered() or key_offered() or (cmd_offered() and cmd_ready())
                if not busy:
                    await First(*wake, self.wake_event.wait())
                    self.wake_event.clear()
            await edge
            cycle = self.cycle
            if cycle > self.max_cycles:
                raise AssertionError(f"watchdog: test ran past {self.max_cycles} cycles")
            if self.in_reset:
                result_head = cpl_head = None
                cpl_beats = []
                continue
            sb = self.sb

            # Keys
            offered = key_offered()
            accepted = offered and key_ready()
            keys_before = sb.keys_accepted
            if accepted:
                sb.on_key_accepted(cycle)

            # Results
            stalled = 0
            if res_offered():
                if result_head is None:
                    result_head = cycle
                if res_ready():
                    if not res_last():
                        sb.error(f"cycle {cycle}: result beat without tlast")
                    sb.on_result(res_data(), result_head, cycle)
                    result_head = None
                else:
                    stalled = 1
                    sb.on_stall(cycle)
                if sb.outstanding() > self.latency_bound():
                    sb.error(f"cycle {cycle}: {sb.outstanding()} keys outstanding, above L + 1")

            # Commands
            if cmd_offered() and cmd_ready():
                sb.on_command_beat(cycle, cmd_last(), keys_before)

            # Completions
            if cpl_offered():
                if cpl_head is None:
                    cpl_head = cycle
                if cpl_ready():
                    cpl_beats.append(cpl_data())
                    if cpl_last():
                        sb.on_completion(cpl_beats, cpl_head, cycle, sb.keys_accepted)
                        cpl_beats = []
                        cpl_head = None

            if self.window is not None:
                self.window.offered.append(1 if offered else 0)
                self.window.accepted.append(1 if accepted else 0)
                self.window.result_stalled.append(stalled)
            if self.result_sink.queue_occupancy_frames > 1024:
                self.result_sink.clear()
            if self.cpl_sink.queue_occupancy_frames > 1024:
                self.cpl_sink.clear()

    async def _trace_ports(self, path):
        """Every port after each rising edge, one line per cycle, so that two runs can be
        compared with diff. Cycles count from the last release of rst_n, and cycles in reset
        are marked reset."""
        prefixes = ("s_key_axis_", "m_result_axis_", "s_cmd_axis_", "m_cpl_axis_", "s_csr_axil_")
        ports = [handle for handle in self.dut if handle._name in ("rst_n", "irq") or handle._name.startswith(prefixes)]
        ports.sort(key=lambda handle: handle._name)
        with open(path, "w", buffering=1) as trace:
            trace.write(" ".join(["cycle"] + [handle._name for handle in ports]) + "\n")
            while True:
                await RisingEdge(self.dut.clk)
                await ReadOnly()
                values = ["reset" if self.in_reset else str(self.cycle - self.release_cycle)]
                for handle in ports:
                    text = handle._handle.get_signal_val_binstr()
                    try:
                        values.append(format(int(text, 2), "x"))
                    except ValueError:
                        values.append(text)
                trace.write(" ".join(values) + "\n")

    def latency_bound(self):
        return (self.latency if self.latency is not None else consts.LATENCY) + 1

    def start_window(self):
        """Start recording the key port cycle by cycle."""
        self.window = Window(self.cycle + 1)
        self.wake_event.set()
        return self.window

    def stop_window(self):
        window, self.window = self.window, None
        return window

    # KEYS
    def send_keys(self, keys):
        """Queue keys on the key port, in order."""
        for key in keys:
            self.sb.key_queued(key)
            self.key_source.send_nowait([key.encode()])
        self.wake_event.set()

    def keys_queued(self):
        """Keys waiting in the key source."""
        return len(self.sb.sent_keys)

    async def stream_keys(self, make_key, stop, depth=64):
        """Keep between depth and 2 * depth keys queued, each from make_key(), until stop()
        is true. depth must exceed 16, the refill interval in cycles."""
        while not stop():
            if len(self.sb.sent_keys) < depth:
                self.send_keys([make_key() for _ in range(depth)])
            await self.clocks(16)

    # COMMANDS
    def send_command(self, command):
        """Queue one command. Returns its CommandRecord (record.done is set on completion)."""
        record = self.sb.command_queued(command)
        self.cmd_source.send_nowait(command.beat_values())
        self.wake_event.set()
        return record

    async def run_commands(self, commands, limit=None):
        """Queue commands and wait until all are complete. Returns their CommandRecords."""
        records = [self.send_command(command) for command in commands]
        limit = limit if limit is not None else 5_000 + 3_000 * len(records)
        if records:
            await self.wait_event(records[-1].done, limit, f"completion of {records[-1].command}")
        return records

    async def command(self, command, limit=20_000):
        """Send one command and return its Completion."""
        (record,) = await self.run_commands([command], limit)
        return record.completion

    # REGISTERS
    async def csr_read(self, address):
        """Read a register; fails on a non-OKAY response."""
        response = await self.csr.read(address, 4)
        if int(response.resp) != 0:
            raise AssertionError(f"CSR read of {address:#05x} answered {response.resp}")
        return int.from_bytes(response.data, "little")

    async def csr_read_response(self, address):
        """(value, response code) of a register read."""
        response = await self.csr.read(address, 4)
        return int.from_bytes(response.data, "little"), int(response.resp)

    async def csr_write(self, address, value):
        """Write a register; returns the response code."""
        response = await self.csr.write(address, (value & 0xFFFFFFFF).to_bytes(4, "little"))
        return int(response.resp)

    async def set_profile(self, ingress_class, value):
        """Write PROFILE[ingress_class] and tell the model which keys may see it."""
        key_lo = self.sb.keys_accepted
        await self.csr_write(consts.CSR_PROFILE_BASE + 4 * ingress_class, value)
        self.model.set_profile(ingress_class, value, key_lo, self.sb.keys_accepted)

    async def csr_read_edge(self, address):
        """A register read and the cycle of its AR handshake. No other read may be in flight."""
        dut = self.dut
        edges = []

        async def watch():
            while not edges:
                await RisingEdge(dut.clk)
                if str(dut.s_csr_axil_arvalid.value) == "1" and str(dut.s_csr_axil_arready.value) == "1":
                    edges.append(self.cycle)

        watcher = cocotb.start_soon(watch())
        value = await self.csr_read(address)
        watcher.cancel()
        if not edges:
            raise AssertionError(f"CSR read of {address:#05x} answered with no AR handshake seen")
        return value, edges[0]

    async def read_counters(self):
        """KEYS, RESULTS, COMMANDS and COMPLETIONS as read, and as the monitor counted them.

        A counter read returns the events of the cycles before its AR handshake, so each
        count is taken up to that cycle, and the reads may overlap traffic.
        """
        sb = self.sb
        keys, keys_edge = await self.csr_read_edge(consts.CSR_KEYS_LO)
        keys |= (await self.csr_read(consts.CSR_KEYS_HI)) << 32
        results, results_edge = await self.csr_read_edge(consts.CSR_RESULTS_LO)
        results |= (await self.csr_read(consts.CSR_RESULTS_HI)) << 32
        commands, commands_edge = await self.csr_read_edge(consts.CSR_COMMANDS)
        completions, completions_edge = await self.csr_read_edge(consts.CSR_COMPLETIONS)
        read = (keys, results, commands, completions)
        edges = (keys_edge, results_edge, commands_edge, completions_edge)
        masks = ((1 << 64) - 1, (1 << 64) - 1, 0xFFFFFFFF, 0xFFFFFFFF)
        counted = tuple(sb.counts_before_cycle(edge)[n] & masks[n] for n, edge in enumerate(edges))
        return read, counted

    # END OF TEST
    async def check_counters(self):
        """Compare KEYS, RESULTS, COMMANDS and COMPLETIONS with the monitor's counts."""
        read, counted = await self.read_counters()
        for name, got, want in zip(("KEYS", "RESULTS", "COMMANDS", "COMPLETIONS"), read, counted):
            if got != want:
                self.sb.error(f"{name} reads {got}, the testbench counted {want}")

    async def drain(self, limit=50_000):
        """Wait until every queued key has its result and every command its completion."""
        sb = self.sb
        await self.wait_until(
            lambda: not sb.sent_keys and not sb.in_flight and not sb.commands,
            limit,
            "drain of keys and commands",
            step=8,
        )

    def finish(self):
        """Final scoreboard checks. Fails the test on any error seen."""
        self.sb.final_check()
        self.log.info("scoreboard: %s", self.sb.summary())
        if self.sb.errors:
            raise AssertionError(f"{len(self.sb.errors)} scoreboard errors, first: {self.sb.errors[0]}")
