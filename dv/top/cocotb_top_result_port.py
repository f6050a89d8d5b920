import bisect

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge

from builder import KeyMaker, TableLoader, random_plan
from env import UaruEnv
from pin_access import PinCsr
from review_support import StreamHold, Traffic
from uaru_model.consts import CSR_BUBBLES, CSR_KEYS_LO, CSR_RESULTS_LO, FAMILY_IPV4, FAMILY_IPV6, LATENCY

VRFS = [0, 5]
LIMIT = LATENCY + 1  # keys accepted and not yet handed over, at most
TOGGLE_KEYS = 2_500
DRAIN_LIMIT = 100_000
SETTLE = 300  # clocks for the forced bubbles of the last load command to end
MAX_PORT_ERRORS = 20


# READY POLICIES
# A policy gives m_result_axis_tready for the coming edge. It is asked at the falling edge before
# that edge, where tvalid already shows the coming cycle, and it sees the port record up to the
# edge before.
def always_ready(port, coming, valid):
    return True


def never_ready(port, coming, valid):
    return False


def toggle(phase):
    return lambda port, coming, valid: coming % 2 == phase


def stall_first_valid(port, coming, valid):
    return not (valid and not port.valid_before)


def ready_with_valid(port, coming, valid):
    return valid


class SingleStalls:
    """Low for one edge at random, never for two edges in a row."""

    def __init__(self, rng, chance):
        self.rng = rng
        self.chance = chance

    def __call__(self, port, coming, valid):
        return not (port.ready_before and self.rng.random() < self.chance)


class HoldAfter:
    """Ready until count more results have left, then low for length edges."""

    def __init__(self, port, count, length):
        self.target = port.handed + count
        self.length = length
        self.start = None

    @property
    def release(self):
        return None if self.start is None else self.start + self.length

    def __call__(self, port, coming, valid):
        if port.handed < self.target:
            return True
        if self.start is None:
            self.start = coming
        return coming >= self.start + self.length


# PORT DRIVER AND CHECKER
class ResultPort:
    """Drives m_result_axis_tready on the pins and checks both stream ports at every edge.

    With strict set, s_key_axis_tready must be high exactly while fewer than LIMIT keys are
    outstanding, which is the rule while no maintenance is pending.
    """

    def __init__(self, dut, env):
        self.dut = dut
        self.env = env
        self.policy = always_ready
        self.strict = False
        self.accepted = 0
        self.handed = 0
        self.max_outstanding = 0
        self.valid_before = False
        self.ready_before = False
        self.key_edges = []  # key accepted
        self.refused = []  # key offered, tready low
        self.transfers = []  # result handed over
        self.rises = []  # (edge, tready) where tvalid rose
        self.errors = []
        self.hold = StreamHold(dut, "m_result_axis", self.error)
        # The sink sleeps while paused, so only the falling-edge writes below reach tready
        env.result_sink.pause = True
        cocotb.start_soon(self._watch())
        cocotb.start_soon(self._drive())

    @property
    def stalls(self):
        """Edges with tvalid high and tready low."""
        return self.hold.stall_edges

    def error(self, text):
        self.errors.append(text)
        if len(self.errors) <= MAX_PORT_ERRORS:
            self.env.log.error(text)

    def count(self, name, first, last):
        """Edges of a record from first to last inclusive."""
        edges = getattr(self, name)
        return bisect.bisect_right(edges, last) - bisect.bisect_left(edges, first)

    def has(self, name, edge):
        return self.count(name, edge, edge) == 1

    def after(self, name, edge):
        """First edge of a record after edge, or None."""
        edges = getattr(self, name)
        index = bisect.bisect_right(edges, edge)
        return edges[index] if index < len(edges) else None

    def check(self, label):
        assert not self.errors, f"{label}: {len(self.errors)} port errors, first: {self.errors[0]}"

    async def _drive(self):
        env = self.env
        valid = self.dut.m_result_axis_tvalid._handle.get_signal_val_binstr
        ready = self.dut.m_result_axis_tready
        while True:
            await FallingEdge(self.dut.clk)
            if env.in_reset:
                continue
            ready.value = 1 if self.policy(self, env.cycle + 1, valid() == "1") else 0

    async def _watch(self):
        dut = self.dut
        env = self.env

        def reader(handle):
            return handle._handle.get_signal_val_binstr

        key_valid, key_ready = reader(dut.s_key_axis_tvalid), reader(dut.s_key_axis_tready)
        while True:
            await RisingEdge(dut.clk)
            if env.in_reset:
                self.hold.clear()
                continue
            edge = env.cycle
            offered, taken = key_valid() == "1", key_ready() == "1"

            # Key intake against the keys outstanding before this edge
            outstanding = self.accepted - self.handed
            if self.strict and taken != (outstanding < LIMIT):
                self.error(f"edge {edge}: s_key_axis_tready {int(taken)} with {outstanding} keys outstanding")

            # Stream rules of the result port
            shown, moved = self.hold.sample(edge)
            if shown and not self.valid_before:
                self.rises.append((edge, moved))

            if offered:
                if taken:
                    self.accepted += 1
                    self.key_edges.append(edge)
                else:
                    self.refused.append(edge)
            if shown and moved:
                self.handed += 1
                self.transfers.append(edge)
            self.max_outstanding = max(self.max_outstanding, self.accepted - self.handed)
            self.valid_before, self.ready_before = shown, moved


# SETUP
async def setup(dut, seed):
    """Reset, a table of both families, and the port driver. Returns the env, a key maker, the
    port and BUBBLES."""
    env = UaruEnv(dut, size="small", seed=seed)
    await env.start()
    assert env.latency == LATENCY, f"CONFIG.LATENCY reads {env.latency}, the specification gives {LATENCY}"
    plan = random_plan(env.rng, 80, VRFS, next_hops=32, groups=8, ipv6_share=0.5)
    await TableLoader(env).load(plan)
    maker = KeyMaker(env.rng, plan.routes, VRFS)
    port = ResultPort(dut, env)
    await env.clocks(SETTLE)
    bubbles = await env.csr_read(CSR_BUBBLES)
    port.strict = True
    return env, maker, port, bubbles


async def finish(env, port, bubbles, label):
    port.policy = always_ready
    await env.drain(DRAIN_LIMIT)
    port.strict = False
    after = await env.csr_read(CSR_BUBBLES)
    await env.check_counters()
    env.finish()
    assert after == bubbles, f"{label}: BUBBLES rose from {bubbles} to {after} with no maintenance pending"
    port.check(label)
    families = {record.key.family for record in env.sb.records}
    assert families == {FAMILY_IPV4, FAMILY_IPV6}, f"{label}: keys of families {sorted(families)} only"
    env.log.info("%s: %s", label, env.sb.summary())


async def send_burst(env, maker, count):
    """Queue count keys and wait until the key port has taken them all."""
    env.send_keys([maker() for _ in range(count)])
    await env.wait_until(lambda: not env.sb.sent_keys, 40 * count + 2 * LIMIT, "key intake", step=1)


# TESTS
@cocotb.test()
async def result_ready_toggle(dut):
    """m_result_axis_tready toggling every clock, in both phases, with keys offered every clock."""
    env, maker, port, bubbles = await setup(dut, seed=601)
    for phase in (0, 1):
        port.policy = toggle(phase)
        first_key, first_transfer, first_stall = len(port.key_edges), len(port.transfers), len(port.stalls)
        refused_before = len(port.refused)
        env.send_keys([maker() for _ in range(TOGGLE_KEYS)])
        await env.drain(DRAIN_LIMIT)

        keys = port.key_edges[first_key:]
        transfers = port.transfers[first_transfer:]
        span = keys[-1] - keys[0] + 1
        refused = len(port.refused) - refused_before
        idle = span - len(keys) - port.count("refused", keys[0], keys[-1])
        env.log.info(
            "phase %d: %d keys in %d clocks (%.3f per clock), %d offered keys refused, %d stalled edges",
            phase, len(keys), span, len(keys) / span, refused, len(port.stalls) - first_stall,
        )
        assert len(keys) == TOGGLE_KEYS and len(transfers) == TOGGLE_KEYS
        assert idle == 0, f"phase {phase}: no key offered in {idle} clocks of the run"
        assert all(edge % 2 == phase for edge in transfers), f"phase {phase}: a result moved with tready low"
        assert len(port.stalls) - first_stall > TOGGLE_KEYS // 2, f"phase {phase}: too few stalled edges"
        assert refused > 0, f"phase {phase}: the key port never pushed back"
        port.check(f"toggle phase {phase}")
    await finish(env, port, bubbles, "toggle")


@cocotb.test()
async def result_port_full_hold(dut):
    """m_result_axis_tready held low until the key port pushes back, then released: from full
    key rate for 2 to 1,000 clocks, and from idle."""
    env, maker, port, bubbles = await setup(dut, seed=602)
    traffic = Traffic(env, maker, depth=64).start()
    await env.clocks(400)
    for length, idle in ((2, False), (30, False), (300, False), (1_000, False), (600, True)):
        if idle:
            # The keys are queued after the hold has started
            await traffic.stop()
            hold = HoldAfter(port, 0, length)
            port.policy = hold
            await env.clocks(4)
            env.send_keys([maker() for _ in range(LIMIT + 400)])
            label = "hold from idle"
        else:
            hold = HoldAfter(port, 0, length)
            port.policy = hold
            label = f"hold of {length} at full rate"
        port.max_outstanding = 0
        checked = env.sb.latency_checked
        await env.wait_until(lambda: hold.release is not None and env.cycle > hold.release + 210, length + 1_000, label)
        start, release = hold.start, hold.release

        resumed = port.after("key_edges", release)
        refused = port.count("refused", start, release)
        env.log.info(
            "%s: edges %d to %d, %d keys refused, most outstanding %d, first result at %s, intake again at %s",
            label, start, release - 1, refused, port.max_outstanding, port.after("transfers", start - 1), resumed,
        )
        assert port.max_outstanding == LIMIT, f"{label}: at most {port.max_outstanding} keys outstanding, not {LIMIT}"
        assert port.has("stalls", release - 1), f"{label}: no result waited at the end of the hold"
        assert port.count("transfers", start, release - 1) == 0, f"{label}: a result moved during the hold"
        assert port.has("transfers", release), f"{label}: no result handed over on release at edge {release}"
        assert refused >= length - LIMIT - 8, f"{label}: only {refused} keys refused in the hold"
        assert resumed == release + 1, f"{label}: key intake resumed at edge {resumed}, expected {release + 1}"
        taken = port.count("key_edges", release + 1, release + 200)
        assert taken == 200, f"{label}: {taken} keys accepted in the 200 clocks after intake resumed"
        assert env.sb.latency_checked - checked >= 100, f"{label}: few keys held to exact L after the release"
        port.policy = always_ready
        port.check(label)
        if idle:
            await env.drain(DRAIN_LIMIT)
        else:
            await env.clocks(300)
    await finish(env, port, bubbles, "full hold")


@cocotb.test()
async def result_first_valid_stall(dut):
    """Bursts after idle gaps, with m_result_axis_tready low in the cycle in which the first
    result becomes valid and high one clock later, then rising in that cycle."""
    env, maker, port, bubbles = await setup(dut, seed=603)
    sizes = [1, 2, 3, 4, 8, 16, LATENCY - 1, LATENCY, LIMIT, LIMIT + 1, 100, 200]
    gaps = [1, 2, 3, 5, 10, LATENCY, 100]
    for policy, rounds, label in ((stall_first_valid, 3, "stall on first valid"), (ready_with_valid, 1, "ready with valid")):
        port.policy = policy
        first_rise = len(port.rises)
        first_stall = len(port.stalls)
        checked = env.sb.latency_checked
        for _ in range(rounds):
            for size in env.rng.sample(sizes, len(sizes)):
                await send_burst(env, maker, size)
                await env.clocks(env.rng.choice(gaps))
        await env.drain(DRAIN_LIMIT)
        await env.clocks(4)

        rises = port.rises[first_rise:]
        env.log.info(
            "%s: %d rises of tvalid, %d stalled edges, %d keys held to exact L",
            label, len(rises), len(port.stalls) - first_stall, env.sb.latency_checked - checked,
        )
        assert len(rises) >= 4 * rounds, f"{label}: tvalid rose only {len(rises)} times"
        if policy is stall_first_valid:
            for edge, ready in rises:
                assert not ready, f"{label}: tready was high at the rise of tvalid at edge {edge}"
                assert port.has("transfers", edge + 1), f"{label}: the result valid at edge {edge} did not move at {edge + 1}"
            assert env.sb.latency_checked - checked > 100, f"{label}: few keys held to exact L"
        else:
            assert all(ready for _, ready in rises), f"{label}: tready low at a rise of tvalid"
            assert len(port.stalls) == first_stall, f"{label}: the port stalled"
        port.check(label)
    await finish(env, port, bubbles, "first valid")


@cocotb.test()
async def result_single_stalls(dut):
    """Single-clock drops of m_result_axis_tready at random edges, with keys offered every clock."""
    env, maker, port, bubbles = await setup(dut, seed=604)
    port.policy = SingleStalls(env.rng, 1 / 150)
    first_stall = len(port.stalls)
    checked, stalled = env.sb.latency_checked, env.sb.latency_stalled
    traffic = Traffic(env, maker, depth=64).start()
    await env.clocks(5_000)
    await traffic.stop()

    stalls = port.stalls[first_stall:]
    env.log.info(
        "%d stalled edges, %d keys held to exact L, %d saw a stall",
        len(stalls), env.sb.latency_checked - checked, env.sb.latency_stalled - stalled,
    )
    assert len(stalls) >= 15, f"only {len(stalls)} stalled edges"
    assert all(later - earlier > 1 for earlier, later in zip(stalls, stalls[1:])), "two stalls in a row"
    assert env.sb.latency_checked - checked >= 1_500, "few keys held to exact L"
    assert env.sb.latency_stalled - stalled >= 500, "few keys saw a stall"
    await finish(env, port, bubbles, "single stalls")


COUNTER_BURST = 24
COUNTER_HOLD = 6


@cocotb.test()
async def result_counters_at_stall(dut):
    """RESULTS_LO read on the edges after a result burst is cut by a stall and around its
    restart, and KEYS_LO on the edges after the key port pushes back and around its restart."""
    env, maker, port, bubbles = await setup(dut, seed=605)
    pins = PinCsr(dut, env, None)
    failures = []
    reads = 0

    async def aimed_read(address, when, situation, label):
        nonlocal reads
        aimed = []

        def aim():
            coming = env.cycle + 1
            if when(coming):
                aimed.append(coming)
                return True
            return False

        value, response, edge = await pins.read(address, when=aim)
        want = env.sb.counts_before_cycle(edge)[0 if address == CSR_KEYS_LO else 1] & 0xFFFFFFFF
        env.log.info("%s: AR handshake at edge %d (aimed %d), read %d, counted %d", label, edge, aimed[0], value, want)
        assert response == 0, f"{label}: read answered {response}"
        assert edge == aimed[0], f"{label}: AR handshake at edge {edge}, aimed at {aimed[0]}"
        assert situation(edge), f"{label}: edge {edge} was not the edge aimed at"
        reads += 1
        if value != want:
            failures.append(f"{label}: read {value} with its AR handshake at edge {edge}, {want} counted before it")
            env.log.error(failures[-1])

    async def read_during_hold(hold, keys, address, when, situation, label):
        port.policy = hold
        env.send_keys([maker() for _ in range(keys)])
        await aimed_read(address, when, situation, label)
        await env.drain(DRAIN_LIMIT)
        port.policy = always_ready

    # Results cut by a stall: the first two edges of the stall
    for offset in (1, 2):
        hold = HoldAfter(port, COUNTER_BURST // 2, COUNTER_HOLD)
        await read_during_hold(
            hold,
            COUNTER_BURST,
            CSR_RESULTS_LO,
            lambda coming: port.handed == hold.target and coming == port.transfers[-1] + offset,
            lambda edge: port.has("stalls", edge),
            f"RESULTS_LO at last result before a stall +{offset}",
        )

    # Results again after the stall: the edge of the first transfer and the next
    for offset in (0, 1):
        hold = HoldAfter(port, COUNTER_BURST // 2, COUNTER_HOLD)
        await read_during_hold(
            hold,
            COUNTER_BURST,
            CSR_RESULTS_LO,
            lambda coming: hold.release is not None and coming == hold.release + offset,
            lambda edge: port.has("transfers", edge - offset) and port.has("stalls", edge - offset - 1),
            f"RESULTS_LO at first result after a stall +{offset}",
        )

    # Keys cut by the push-back of a held result port
    for offset in (1, 2):
        await read_during_hold(
            HoldAfter(port, 0, 4 * LIMIT),
            LIMIT + 16,
            CSR_KEYS_LO,
            lambda coming: port.accepted - port.handed == LIMIT and coming == port.key_edges[-1] + offset,
            lambda edge: port.has("refused", edge),
            f"KEYS_LO at last key before push-back +{offset}",
        )

    # Keys again after the release: the edge of the first key taken and the next
    key_valid = dut.s_key_axis_tvalid._handle.get_signal_val_binstr
    key_ready = dut.s_key_axis_tready._handle.get_signal_val_binstr
    for offset in (0, 1):
        hold = HoldAfter(port, 0, 2 * LIMIT)
        if offset == 0:
            # tready comes from flops, so at the falling edge it already shows the coming edge
            def when(coming):
                return (hold.release is not None and coming > hold.release
                        and key_valid() == "1" and key_ready() == "1"
                        and port.after("key_edges", hold.release) is None)
        else:
            def when(coming):
                first = None if hold.release is None else port.after("key_edges", hold.release)
                return first is not None and coming == first + 1
        await read_during_hold(
            hold,
            LIMIT + 16,
            CSR_KEYS_LO,
            when,
            lambda edge: port.after("key_edges", hold.release) == edge - offset,
            f"KEYS_LO at first key after the release +{offset}",
        )

    env.log.info("%d aimed counter reads, %d wrong", reads, len(failures))
    assert not failures, f"{len(failures)} of {reads} counter reads wrong, first: {failures[0]}"
    await finish(env, port, bubbles, "counters")
