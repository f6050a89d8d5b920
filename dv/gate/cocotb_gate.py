"""Routes and keys of both families through the synthesized netlist, checked against the model."""

import os

import cocotb
from cocotb.triggers import FallingEdge

from builder import KeyMaker, Route, TableLoader, random_next_hop
from env import UaruEnv, ready_random
from uaru_model import ecmp_group, ecmp_member
from uaru_model.consts import FAMILY_IPV4, FAMILY_IPV6, KIND_ECMP, KIND_NEXT_HOP

VRFS = [0, 5]
NEXT_HOPS = 8
GROUP_MEMBERS = [1, 2, 3]
KEYS = int(os.environ.get("UARU_GATE_KEYS", "300"))
MAX_CYCLES = 200_000

CONTROL_OUTPUTS = [
    "s_key_axis_tready",
    "m_result_axis_tvalid",
    "m_result_axis_tlast",
    "s_cmd_axis_tready",
    "m_cpl_axis_tvalid",
    "m_cpl_axis_tlast",
    "s_csr_axil_awready",
    "s_csr_axil_wready",
    "s_csr_axil_bvalid",
    "s_csr_axil_arready",
    "s_csr_axil_rvalid",
    "irq",
]


def ipv4(text, length, kind=KIND_NEXT_HOP, index=1, vrf=0):
    value = 0
    for part in text.split("."):
        value = (value << 8) | int(part)
    return Route(vrf, FAMILY_IPV4, length, value, kind, index)


def ipv6(top, length, kind=KIND_NEXT_HOP, index=1, vrf=0):
    """top holds the leading 64 bits of the address."""
    return Route(vrf, FAMILY_IPV6, length, top << 64, kind, index)


# Trie routes nested down to /24 and /48, host routes inside them, and one ECMP route
ROUTES = [
    ipv4("0.0.0.0", 0, index=1),
    ipv4("10.0.0.0", 8, index=2),
    ipv4("10.1.0.0", 16, KIND_ECMP, 0),
    ipv4("10.1.2.0", 24, index=3),
    ipv4("10.1.2.77", 32, index=4),
    ipv4("192.168.1.0", 24, index=5, vrf=5),
    ipv6(0x2001_0DB8_0000_0000, 32, index=6),
    ipv6(0x2001_0DB8_0001_0000, 48, index=7),
    Route(0, FAMILY_IPV6, 128, (0x2001_0DB8_0001_0000 << 64) | 5, KIND_NEXT_HOP, 8),
    ipv6(0, 0, index=5, vrf=5),
]


class ControlWatch:
    """Counts the cycles after reset in which a control output is not 0 or 1."""

    def __init__(self, dut):
        self.handles = [getattr(dut, name) for name in CONTROL_OUTPUTS]
        self.dut = dut
        self.cycles = 0
        self.unknown = []
        cocotb.start_soon(self._run())

    async def _run(self):
        while True:
            await FallingEdge(self.dut.clk)
            if str(self.dut.rst_n.value) != "1":
                continue
            self.cycles += 1
            for name, handle in zip(CONTROL_OUTPUTS, self.handles):
                if not handle.value.is_resolvable:
                    self.unknown.append((self.cycles, name))


@cocotb.test()
async def gate_routes_and_keys(dut):
    env = UaruEnv(dut, size="small", seed=41, max_cycles=MAX_CYCLES)
    watch = ControlWatch(dut)
    await env.start()
    env.log.info("init took %d cycles, L is %d", env.init_cycles, env.latency)

    # Next hops, one ECMP group and the routes
    loader = TableLoader(env, batch=16)
    start = env.cycle
    await loader.next_hops({index: random_next_hop(env.rng) for index in range(1, NEXT_HOPS + 1)})
    commands = [ecmp_member(slot, member) for slot, member in enumerate(GROUP_MEMBERS)]
    await loader.run(commands + [ecmp_group(0, 0, len(GROUP_MEMBERS))])
    await loader.routes(ROUTES)
    env.log.info("%d commands in %d cycles", NEXT_HOPS + len(GROUP_MEMBERS) + 1 + len(ROUTES), env.cycle - start)

    # Keys, the first third with the result port always ready and the rest with random backpressure
    maker = KeyMaker(env.rng, ROUTES, VRFS, classes=[0], hit_share=0.9)
    keys = [maker() for _ in range(KEYS)]
    families = {family: sum(key.family == family for key in keys) for family in (FAMILY_IPV4, FAMILY_IPV6)}
    start = env.cycle
    env.send_keys(keys[: KEYS // 3])
    await env.drain(limit=20 * KEYS + 1_000)
    env.set_result_backpressure(ready_random(env.rng, 0.6))
    env.send_keys(keys[KEYS // 3 :])
    await env.drain(limit=20 * KEYS + 1_000)
    env.log.info("%d keys (%d IPv4, %d IPv6) in %d cycles", KEYS, families[FAMILY_IPV4], families[FAMILY_IPV6], env.cycle - start)
    env.set_result_backpressure(None)

    await env.check_counters()
    env.finish()
    env.log.info("gate: %s, %d cycles in all", env.sb.summary(), env.cycle)
    assert env.sb.results_seen == KEYS, f"{env.sb.results_seen} results for {KEYS} keys"
    assert families[FAMILY_IPV4] > 0 and families[FAMILY_IPV6] > 0
    assert env.sb.latency_checked > 0, "no key left with the result port ready"
    assert env.sb.latency_stalled > 0, "the result port never stalled"
    assert not watch.unknown, f"{len(watch.unknown)} unknown control outputs after reset, first {watch.unknown[0]}"
