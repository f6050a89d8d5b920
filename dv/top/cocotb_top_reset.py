"""Reset in mid-traffic, a CSR access in the first cycle after reset, and init."""

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge, Timer

from builder import Route, TableLoader, random_next_hop
from env import UaruEnv, ready_random
from review_support import AimedKeys, Traffic, check_counters, ipv4, stall_phases
from uaru_model import ecmp_group, ecmp_member, nh_write, profile_word, route_add, route_mod
from uaru_model.consts import (
    CSR_BUBBLES,
    CSR_COMMANDS,
    CSR_COMPLETIONS,
    CSR_CONTROL,
    CSR_ECC_CORRECTED,
    CSR_ECC_UNCORRECTABLE,
    CSR_ERRLOG_STATUS,
    CSR_ID,
    CSR_INIT_PROGRESS,
    CSR_IRQ_ENABLE,
    CSR_IRQ_STATUS,
    CSR_KEYS_LO,
    CSR_MOVE_LIMIT,
    CSR_PROFILE_BASE,
    CSR_RESULTS_LO,
    CSR_STATUS,
    FAMILY_IPV4,
    FAMILY_IPV6,
    ID_VALUE,
    KIND_ECMP,
    KIND_NEXT_HOP,
    PROFILE_RESET,
    ST_OK,
    STATUS_INIT_DONE,
)

NEXT_HOPS = 32
VRF = 4
INIT_POLL_LIMIT = 400
REGISTER_RESET_VALUES = [
    (CSR_CONTROL, 0),
    (CSR_MOVE_LIMIT, 8),
    (CSR_IRQ_STATUS, 0),
    (CSR_IRQ_ENABLE, 0),
    (CSR_KEYS_LO, 0),
    (CSR_RESULTS_LO, 0),
    (CSR_BUBBLES, 0),
    (CSR_COMMANDS, 0),
    (CSR_COMPLETIONS, 0),
    (CSR_ECC_CORRECTED, 0),
    (CSR_ECC_UNCORRECTABLE, 0),
    (CSR_ERRLOG_STATUS, 0),
    (CSR_PROFILE_BASE + 4 * 1, PROFILE_RESET),
    (CSR_PROFILE_BASE + 4 * 63, PROFILE_RESET),
]


class PortWatch:
    """Cycle record of the handshake signals from reset assertion until stop()."""

    def __init__(self, env):
        self.env = env
        self.dut = env.dut
        self.running = True
        self.cycle = 0
        self.rows = []  # (cycle, rst_n, key_ready, cmd_ready, result_valid, cpl_valid, csr_response)
        self.ar_cycles = []
        self.reset_errors = []
        cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.dut
        while self.running:
            await RisingEdge(dut.clk)
            self.cycle += 1
            rst_n = int(dut.rst_n.value)
            row = (
                self.cycle,
                rst_n,
                int(dut.s_key_axis_tready.value),
                int(dut.s_cmd_axis_tready.value),
                int(dut.m_result_axis_tvalid.value),
                int(dut.m_cpl_axis_tvalid.value),
                int(dut.s_csr_axil_rvalid.value) | int(dut.s_csr_axil_bvalid.value),
            )
            self.rows.append(row)
            if rst_n and int(dut.s_csr_axil_arvalid.value) and int(dut.s_csr_axil_arready.value):
                self.ar_cycles.append(self.cycle)
            if not rst_n and any(row[2:]):
                self.reset_errors.append(row)

    def stop(self):
        self.running = False

    def first_active(self, after_cycle):
        """First cycle after after_cycle with key or command tready, or an output tvalid."""
        for cycle, rst_n, key_ready, cmd_ready, result_valid, cpl_valid, _ in self.rows:
            if cycle > after_cycle and rst_n and (key_ready or cmd_ready or result_valid or cpl_valid):
                return cycle
        return None


async def raw_first_read(env, address):
    """Release rst_n and present an AXI4-Lite read of address in the same cycle, so the
    first clock edge with rst_n high also sees arvalid. Returns (data, resp, cycles to
    arready, cycles to rvalid)."""
    dut = env.dut
    await RisingEdge(dut.clk)
    dut.s_csr_axil_araddr.value = address
    dut.s_csr_axil_arprot.value = 0
    dut.s_csr_axil_arvalid.value = 1
    dut.rst_n.value = 1
    env.in_reset = False
    edges = 0
    accepted_after = None
    while accepted_after is None:
        await RisingEdge(dut.clk)
        edges += 1
        if edges == 1:
            assert int(dut.rst_n.value) == 1 and int(dut.s_csr_axil_arvalid.value) == 1
        if int(dut.s_csr_axil_arready.value):
            accepted_after = edges
        if edges > 64:
            raise AssertionError("watchdog: the CSR port did not accept a read within 64 cycles of reset")
    # The master's AR source drops arvalid after the handshake, as it does for its own reads.
    beat = None
    for waited in range(64):
        channel = env.csr.read_if.r_channel
        if not channel.empty():
            beat = channel.recv_nowait()
            break
        await RisingEdge(dut.clk)
    if beat is None:
        raise AssertionError("watchdog: no read response within 64 cycles of the first CSR read after reset")
    return int(beat.rdata), int(beat.rresp), accepted_after, accepted_after + waited


async def assert_reset(env, traffic, cycles=6):
    """Assert rst_n between clock edges, drop every queued key and command, and start a
    fresh model. Returns the PortWatch started at assertion."""
    dut = env.dut
    if traffic is not None:
        traffic.running = False
    await RisingEdge(dut.clk)
    await Timer(900, unit="ps")
    dut.rst_n.value = 0
    env.in_reset = True
    watch = PortWatch(env)
    env.key_source.clear()
    env.cmd_source.clear()
    await ReadOnly()
    for name in ("m_result_axis_tvalid", "m_cpl_axis_tvalid"):
        if int(getattr(dut, name).value):
            watch.reset_errors.append(f"{name} still high after rst_n fell")
    await env.clocks(cycles)
    dut.s_csr_axil_arvalid.value = 0
    latency = env.latency
    env.new_scoreboard()
    env.latency = latency
    return watch


async def release_and_init(env, watch, label, tag_base):
    """Release rst_n with a CSR read in the first cycle, offer a key and a command during
    init, and wait for INIT_DONE. Checks the port rules on the way."""
    dut = env.dut
    release = watch.cycle + 1
    data, resp, accept_cycles, answer_cycles = await raw_first_read(env, CSR_ID)
    env.log.info("%s: first-cycle read of ID gave %#x resp %d, arready after %d, rvalid after %d cycles",
                 label, data, resp, accept_cycles, answer_cycles)
    assert resp == 0, f"{label}: first-cycle read answered {resp}"
    assert data == ID_VALUE, f"{label}: first-cycle read of ID gave {data:#x}"

    # Waiting key and command
    waiting_key = AimedKeys(env.rng, [(VRF, FAMILY_IPV4, ipv4(10, 0, 0, 0), 8)], tag_base=tag_base - 1)()
    env.send_keys([waiting_key])
    waiting_command = env.send_command(nh_write(1, random_next_hop(env.rng), tag=0x7001))

    # Registers at their reset values
    status = await env.csr_read(CSR_STATUS)
    assert not status & STATUS_INIT_DONE, f"{label}: INIT_DONE read 1 a few cycles after reset"
    for address, value in REGISTER_RESET_VALUES:
        seen = await env.csr_read(address)
        assert seen == value, f"{label}: register {address:#05x} reads {seen:#x} after reset, reset value {value:#x}"

    # Poll until init is done
    progress = []
    last_clear_read = 1
    done = False
    for poll in range(INIT_POLL_LIMIT):
        progress.append(await env.csr_read(CSR_INIT_PROGRESS))
        index = len(watch.ar_cycles)
        if (await env.csr_read(CSR_STATUS)) & STATUS_INIT_DONE:
            done = True
            break
        last_clear_read = index
        await env.clocks(4)
    assert done, f"{label}: INIT_DONE not set within {INIT_POLL_LIMIT} polls"
    assert progress == sorted(progress) and progress[-1] > 0, f"{label}: INIT_PROGRESS went {progress[:4]}..{progress[-4:]}"
    last_not_done = watch.ar_cycles[last_clear_read]
    first = watch.first_active(release - 1)
    env.log.info("%s: INIT_DONE seen, last read with it clear accepted in cycle %d, first port activity in %s",
                 label, last_not_done, first)
    assert first is None or first > last_not_done, (
        f"{label}: key or command tready, or an output tvalid, in cycle {first}, before init was done "
        f"(STATUS read accepted in cycle {last_not_done} had INIT_DONE clear)"
    )
    assert not watch.reset_errors, f"{label}: port active during reset: {watch.reset_errors[:3]}"
    env.sb.latency = env.latency

    # The waiting key and command go through
    await env.wait_until(lambda: waiting_command.done.is_set(), 5_000, "completion of the command offered in init")
    assert waiting_command.completion.status == ST_OK
    await env.drain()
    watch.stop()


async def program(env, loader, seed_offset):
    """Next hops, one ECMP group and a few routes in VRF."""
    rng = env.rng
    await loader.next_hops({index: random_next_hop(rng) for index in range(1, NEXT_HOPS + 1)})
    await loader.run([ecmp_member(slot, 1 + (slot + seed_offset) % NEXT_HOPS) for slot in range(4)] + [ecmp_group(2, 0, 4)])
    routes = [
        Route(VRF, FAMILY_IPV4, 0, 0, KIND_NEXT_HOP, 3),
        Route(VRF, FAMILY_IPV4, 8, ipv4(10, 0, 0, 0), KIND_NEXT_HOP, 4 + seed_offset),
        Route(VRF, FAMILY_IPV4, 16, ipv4(10, 1, 0, 0), KIND_ECMP, 2),
        Route(VRF, FAMILY_IPV4, 24, ipv4(10, 1, 2, 0), KIND_NEXT_HOP, 5 + seed_offset),
        Route(VRF, FAMILY_IPV6, 48, 0x2001_0DB8_0001 << 80, KIND_NEXT_HOP, 6),
    ]
    await loader.routes(routes)
    await env.set_profile(1, profile_word(vrf=VRF, vrf_override=1))
    assert await env.csr_write(CSR_MOVE_LIMIT, 3) == 0
    assert await env.csr_write(CSR_IRQ_ENABLE, 0x8) == 0
    return routes


def regions():
    return [
        (VRF, FAMILY_IPV4, ipv4(10, 0, 0, 0), 8),
        (VRF, FAMILY_IPV4, ipv4(10, 1, 0, 0), 16),
        (VRF, FAMILY_IPV4, ipv4(10, 1, 2, 0), 24),
        (VRF, FAMILY_IPV6, 0x2001_0DB8_0001 << 80, 48),
    ]


def busy_commands(rng, base_tag):
    commands = []
    for number in range(12):
        if number % 3 == 0:
            commands.append(route_add(VRF, FAMILY_IPV4, 20, ipv4(10, 2, 16 * (number // 3), 0), index=7, tag=base_tag + number))
        elif number % 3 == 1:
            commands.append(nh_write(1 + number, random_next_hop(rng), tag=base_tag + number))
        else:
            commands.append(route_mod(VRF, FAMILY_IPV4, 24, ipv4(10, 1, 2, 0), index=8 + number, tag=base_tag + number))
    return commands


@cocotb.test()
async def reset_mid_traffic(dut):
    """Three resets: with keys and commands flowing, with both output ports stalled, and
    in the middle of init."""
    env = UaruEnv(dut, seed=401)
    await env.start()
    loader = TableLoader(env)
    await program(env, loader, 0)

    # Moving traffic
    maker = AimedKeys(env.rng, regions(), vrfs=[VRF])
    traffic = Traffic(env, maker).start()
    env.set_result_backpressure(ready_random(env.rng, 0.7))
    env.set_completion_backpressure(ready_random(env.rng, 0.5))
    await env.clocks(300)
    for command in busy_commands(env.rng, 0x100):
        env.send_command(command)
    await env.wait_until(lambda: env.sb.completed and env.sb.commands and env.sb.in_flight, 20_000, "commands in flight")
    in_flight, commands = len(env.sb.in_flight), len(env.sb.commands)
    env.log.info("reset 1 with %d keys and %d commands in flight", in_flight, commands)
    assert in_flight > 10 and commands > 0
    await env.clocks(5)
    watch = await assert_reset(env, traffic)
    env.set_result_backpressure(None)
    env.set_completion_backpressure(None)
    await release_and_init(env, watch, "reset 1", 0x4000)
    await program(env, loader, 1)
    maker = AimedKeys(env.rng, regions(), tag_base=0x4000, vrfs=[VRF])
    traffic = Traffic(env, maker).start()
    await env.clocks(600)

    # Both outputs stalled
    env.set_result_backpressure(stall_phases(1_000_000, 0))
    env.set_completion_backpressure(stall_phases(1_000_000, 0))
    for command in busy_commands(env.rng, 0x200):
        env.send_command(command)
    await env.clocks(400)
    queued = env.sb.outstanding()
    env.log.info("reset 2 with %d results held and %d commands waiting", queued, len(env.sb.commands))
    assert queued >= env.latency and len(env.sb.commands) > 1
    watch = await assert_reset(env, traffic)
    env.set_result_backpressure(None)
    env.set_completion_backpressure(None)

    # Reset again in the middle of init
    dut.rst_n.value = 1
    env.in_reset = False
    await env.clocks(120)
    status = await env.csr_read(CSR_STATUS)
    assert not status & STATUS_INIT_DONE, "init finished in 120 cycles, so the reset in init tests nothing"
    watch.stop()
    watch = await assert_reset(env, None)
    await release_and_init(env, watch, "reset 3", 0x8000)

    # Clean run afterwards
    await program(env, loader, 2)
    maker = AimedKeys(env.rng, regions(), tag_base=0x8000, vrfs=[VRF])
    traffic = Traffic(env, maker).start()
    env.set_result_backpressure(ready_random(env.rng, 0.8))
    for command in busy_commands(env.rng, 0x300):
        env.send_command(command)
    await env.clocks(1_500)
    await traffic.stop()
    env.set_result_backpressure(None)
    assert env.sb.results_checked > 800, f"only {env.sb.results_checked} results checked after the last reset"
    await check_counters(env)
    env.finish()
