"""Reset with every kind of table loaded: in mid-traffic, in the middle of a route command,
in the middle of a command's beats and with completions held. Each reset is followed by
transfers offered while rst_n is low, a key, a command and a CSR read presented in the first
cycle after its release, and a reload checked against a fresh model, on the small build."""

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge, Timer

from acl_tree import AclSpace, AclTreeBuilder, random_rules
from builder import KeyMaker, MixedKeyMaker, Route, TableLoader, random_next_hop
from cocotb_top_reset import assert_reset
from cocotb_top_unit_faults import first_cycle_release
from env import UaruEnv, ready_random
from review_support import Traffic, check_counters, ipv4, stall_phases
from uaru_model import Key, acl_rule, counter_read, mem_read, nh_write, profile_word, route_add, route_del, sync
from uaru_model.acl import AclAction
from uaru_model.consts import (
    ALL_UNITS,
    CSR_ALLOC_FREE_BASE,
    CSR_CUCKOO_MOVES,
    CSR_ECC_CORRECTED,
    CSR_ECC_UNCORRECTABLE,
    CSR_ERRLOG_STATUS,
    CSR_HOST_ROUTES,
    CSR_ID,
    CSR_IRQ_STATUS,
    CSR_LONG_PREFIX_ROUTES,
    CSR_PROFILE_BASE,
    CSR_STATUS,
    FAMILY_IPV4,
    FAMILY_IPV6,
    ID_VALUE,
    KIND_ECMP,
    KIND_NEXT_HOP,
    MEM_ACL_ROOT,
    MEM_NH_COUNTER,
    MEM_RULE_COUNTER,
    PROFILE_RESET,
    RES_NO_ROUTE,
    SRC_NONE,
    ST_NOT_FOUND,
    ST_OK,
    STATUS_CMD_BUSY,
    STATUS_CPL_STALLED,
    STATUS_INIT_DONE,
)

V4 = FAMILY_IPV4
V6 = FAMILY_IPV6
NEXT_HOPS = 32
DOC6 = 0x2001_0DB8 << 96
CSR_ACL_VERSION_LO = 0x0B8
CSR_ACL_VERSION_HI = 0x0BC
ALLOCATORS = 11
OFFER_CYCLES = 4  # cycles in reset with every input offered
FIRST_ACCEPT_LIMIT = 4  # cycles from release to the CSR read's arready, as specified


# TABLES
def table_set(rng):
    """Routes of every kind, four ECMP groups, and the rules of an IPv4 and an IPv6 ACL."""
    base = DOC6 | (0x0002 << 80)
    routes = [
        Route(0, V4, 0, 0, KIND_NEXT_HOP, 1),
        Route(0, V4, 8, ipv4(10, 0, 0, 0), KIND_NEXT_HOP, 2),
        Route(0, V4, 16, ipv4(10, 1, 0, 0), KIND_ECMP, 1),
        Route(0, V4, 24, ipv4(10, 1, 2, 0), KIND_NEXT_HOP, 3),
        Route(0, V4, 20, ipv4(10, 4, 16, 0), KIND_ECMP, 2),
        Route(0, V6, 0, 0, KIND_NEXT_HOP, 4),
        Route(0, V6, 48, base, KIND_ECMP, 3),
        Route(0, V6, 64, base | (0x0001 << 64), KIND_NEXT_HOP, 5),
    ]
    routes += [Route(0, V4, 32, ipv4(10, 3, 0, n), KIND_NEXT_HOP, 6 + n) for n in range(4)]
    routes += [Route(0, V6, 128, base | (0x77 << 8) | n, KIND_NEXT_HOP, 10 + n) for n in range(2)]
    routes += [Route(0, V6, 80 + 16 * n, base | (0xABC << (40 - 16 * n)), KIND_NEXT_HOP, 12 + n) for n in range(2)]
    groups = {0: [], 1: [20, 21, 21, 22], 2: [23, 24], 3: [25, 26, 27, 28, 29, 30]}
    slot_bases = {0: 0, 1: 0, 2: 4, 3: 6}
    rules4 = random_rules(rng, V4, 16, 1, range(1, NEXT_HOPS + 1), [1, 2])
    rules6 = random_rules(rng, V6, 6, 201, range(1, NEXT_HOPS + 1))
    return routes, groups, slot_bases, rules4, rules6


async def load(env, rng):
    """Program the whole table set. Returns the routes, rules and a key maker."""
    routes, groups, slot_bases, rules4, rules6 = table_set(rng)
    loader = TableLoader(env)
    await loader.next_hops({index: random_next_hop(rng) for index in range(1, NEXT_HOPS + 1)})
    await loader.groups(groups, slot_bases)
    await loader.routes(routes)
    builder = AclTreeBuilder(AclSpace(env.size), rng)
    tree4 = builder.build(1, 0, V4, rules4, AclAction(qos=1, count=1))
    tree6 = builder.build(2, 0, V6, rules6, AclAction(qos=2))
    await loader.run(tree4.commands() + tree6.commands())
    await env.set_profile(0, profile_word(acl4_enable=1, acl4_table=1, acl6_enable=1, acl6_table=2, port_class=0x3C))
    maker = MixedKeyMaker(rng, KeyMaker(rng, routes, [0]), {V4: (rules4, [0]), V6: (rules6, [0])}, acl_share=0.5, vrfs=[0])
    return routes, rules4, maker


async def registers(env):
    """Registers that must return to their value after init: every ALLOC_FREE, the table
    counts, the ACL versions, the error state and PROFILE[0]."""
    values = {f"ALLOC_FREE[{index}]": await env.csr_read(CSR_ALLOC_FREE_BASE + 4 * index) for index in range(ALLOCATORS)}
    for name, address in (
        ("HOST_ROUTES", CSR_HOST_ROUTES),
        ("LONG_PREFIX_ROUTES", CSR_LONG_PREFIX_ROUTES),
        ("CUCKOO_MOVES", CSR_CUCKOO_MOVES),
        ("ACL_VERSION_LO", CSR_ACL_VERSION_LO),
        ("ACL_VERSION_HI", CSR_ACL_VERSION_HI),
        ("ERRLOG_STATUS", CSR_ERRLOG_STATUS),
        ("ECC_CORRECTED", CSR_ECC_CORRECTED),
        ("ECC_UNCORRECTABLE", CSR_ECC_UNCORRECTABLE),
        ("IRQ_STATUS", CSR_IRQ_STATUS),
        ("PROFILE[0]", CSR_PROFILE_BASE),
    ):
        values[name] = await env.csr_read(address)
    return values


# RESET
class ResetOffer:
    """Every input offered while rst_n is low: a key, a command beat, a CSR read, a CSR
    write, and ready on both output ports. Any ready or valid seen is an error."""

    def __init__(self, env):
        self.env = env
        self.seen = []

    async def run(self, cycles, key, command):
        dut = self.env.dut
        dut.s_key_axis_tdata.value = key.encode()
        dut.s_key_axis_tlast.value = 1
        dut.s_key_axis_tvalid.value = 1
        dut.s_cmd_axis_tdata.value = command.beat_values()[0]
        dut.s_cmd_axis_tlast.value = 1
        dut.s_cmd_axis_tvalid.value = 1
        dut.s_csr_axil_araddr.value = CSR_ID
        dut.s_csr_axil_arvalid.value = 1
        dut.s_csr_axil_awaddr.value = CSR_PROFILE_BASE
        dut.s_csr_axil_awvalid.value = 1
        dut.s_csr_axil_wdata.value = 0
        dut.s_csr_axil_wstrb.value = 0xF
        dut.s_csr_axil_wvalid.value = 1
        dut.m_result_axis_tready.value = 1
        dut.m_cpl_axis_tready.value = 1
        names = (
            "s_key_axis_tready",
            "s_cmd_axis_tready",
            "s_csr_axil_arready",
            "s_csr_axil_awready",
            "s_csr_axil_wready",
            "s_csr_axil_rvalid",
            "s_csr_axil_bvalid",
            "m_result_axis_tvalid",
            "m_cpl_axis_tvalid",
            "irq",
        )
        for cycle in range(cycles):
            await RisingEdge(dut.clk)
            await ReadOnly()
            assert int(dut.rst_n.value) == 0
            for name in names:
                if int(getattr(dut, name).value):
                    self.seen.append((cycle, name))
        await RisingEdge(dut.clk)
        for name in ("s_key_axis_tvalid", "s_cmd_axis_tvalid", "s_csr_axil_arvalid", "s_csr_axil_awvalid",
                     "s_csr_axil_wvalid", "m_result_axis_tready", "m_cpl_axis_tready"):
            getattr(dut, name).value = 0


async def reset_and_check(env, label, baseline, first_key, first_command, traffic=None):
    """Reset now, offer every input during reset, release with a key, a one-beat command
    and a CSR read in the first cycle, and check what init must restore."""
    old = env.sb
    assert not old.errors, f"{label}: scoreboard errors before the reset: {old.errors[:2]}"
    env.log.info("%s: reset with %d keys in flight and %d commands outstanding (%d results checked before)",
                 label, len(old.in_flight), len(old.commands), old.results_checked)
    watch = await assert_reset(env, traffic)
    offer = ResetOffer(env)
    await offer.run(OFFER_CYCLES, first_key, first_command)
    watch.stop()
    assert not watch.reset_errors, f"{label}: port active during reset: {watch.reset_errors[:3]}"
    assert not offer.seen, f"{label}: handshake signals high during reset: {offer.seen[:4]}"
    env.set_result_backpressure(None)
    env.set_completion_backpressure(None)

    # First cycle after release
    data, response, arready_after, record = await first_cycle_release(env, first_key, first_command)
    assert response == 0 and data == ID_VALUE, f"{label}: first-cycle ID read gave {data:#x} response {response}"
    assert arready_after <= FIRST_ACCEPT_LIMIT, f"{label}: the first-cycle CSR read was accepted after {arready_after} cycles"
    status = await env.csr_read(CSR_STATUS)
    assert not status & STATUS_INIT_DONE, f"{label}: INIT_DONE read 1 right after reset"
    assert not env.sb.keys_accepted and not env.sb.completed, f"{label}: a key or command was taken before init was done"
    await env.wait_init()
    await env.wait_until(lambda: record.done.is_set(), 5_000, f"{label}: completion of the first-cycle command")
    await env.drain()
    first = env.sb.records[0]
    assert first.key.tag == first_key.tag and first.result.status == RES_NO_ROUTE and first.result.source == SRC_NONE, (
        f"{label}: the first key after reset gave {first.result}"
    )
    seen = await registers(env)
    changed = {name: (value, baseline[name]) for name, value in seen.items() if value != baseline[name]}
    assert not changed, f"{label}: registers after init differ from the first init (now, then): {changed}"
    return record


@cocotb.test()
async def reset_loaded_tables(dut):
    """Four resets with every table loaded, each followed by first-cycle accesses, register
    and table checks, a reload and traffic against a fresh model."""
    env = UaruEnv(dut, seed=4402, units=ALL_UNITS)
    rng = env.rng
    await env.start()
    baseline = await registers(env)
    env.log.info("after init: %s", baseline)
    assert baseline["PROFILE[0]"] == PROFILE_RESET and baseline["HOST_ROUTES"] == 0

    # 1: keys in flight, results held back at random, counters counting
    routes, rules4, maker = await load(env, rng)
    traffic = Traffic(env, maker, depth=48).start()
    env.set_result_backpressure(ready_random(rng, 0.7))
    await env.clocks(1_200)
    await env.run_commands([counter_read(MEM_RULE_COUNTER, rule.rule_id, tag=0x100 + n) for n, rule in enumerate(rules4[:4])])
    await env.wait_until(lambda: len(env.sb.in_flight) > 20, 2_000, "keys in flight")
    assert env.sb.results_checked > 500, f"only {env.sb.results_checked} results checked before the first reset"
    counted = rules4[0].rule_id
    first_key = Key(tag=0x7101, dst_addr=ipv4(10, 1, 2, 9), src_addr=rng.getrandbits(32), proto=6, pkt_len=300)
    record = await reset_and_check(env, "mid-traffic", baseline, first_key,
                                   counter_read(MEM_RULE_COUNTER, counted, tag=0x7102), traffic)
    assert record.completion.status == ST_OK and record.completion.counter_value() == (0, 0), (
        f"mid-traffic: first-cycle COUNTER_READ gave {record.completion.status_name} {record.completion.counter_value()}"
    )
    gone = await env.command(route_del(0, V4, 24, ipv4(10, 1, 2, 0), tag=0x7103))
    assert gone.status == ST_NOT_FOUND, f"mid-traffic: delete of a route loaded before reset completed {gone.status_name}"

    # 2: in the middle of a route insert that builds a path of ten nodes
    routes, rules4, maker = await load(env, rng)
    traffic = Traffic(env, maker, depth=48).start()
    await env.clocks(300)
    deep = route_add(0, V6, 64, (0xFD00_1234_5678_9ABC << 64), index=7, tag=0x7200)
    deep_record = env.send_command(deep)
    await env.wait_until(lambda: deep_record.last_beat_cycle is not None, 2_000, "the deep insert's last beat")
    await env.clocks(rng.randint(20, 60))
    busy = await env.csr_read(CSR_STATUS)
    assert busy & STATUS_CMD_BUSY and not deep_record.done.is_set(), (
        f"mid-command: the deep insert was no longer running (STATUS {busy:#x}), so the case was missed"
    )
    first_key = Key(tag=0x7201, family=V6, dst_addr=(0xFD00_1234_5678_9ABC << 64) | 5, src_addr=rng.getrandbits(128), proto=17)
    record = await reset_and_check(env, "mid-command", baseline, first_key, mem_read(MEM_ACL_ROOT, 2, tag=0x7202), traffic)
    word = read_back(record)
    assert word == (0, 0), f"mid-command: ACL root word reads {word} after init"
    again = await env.command(route_add(0, V6, 64, (0xFD00_1234_5678_9ABC << 64), index=7, tag=0x7203))
    assert again.status == ST_OK, f"mid-command: the interrupted insert sent again completed {again.status_name}"

    # 3: two beats of a five-beat command accepted, the rest not yet
    routes, rules4, maker = await load(env, rng)
    traffic = Traffic(env, maker, depth=48).start()
    await env.clocks(300)
    await traffic.stop()
    partial = acl_rule(3, 5, V4, 0, tag=0x7300)
    await send_beats(env, partial, 2)
    first_key = Key(tag=0x7301, dst_addr=ipv4(10, 3, 0, 1), src_addr=rng.getrandbits(32), proto=17, pkt_len=99)
    record = await reset_and_check(env, "mid-beats", baseline, first_key, nh_write(9, random_next_hop(rng), tag=0x7302))
    assert record.completion.status == ST_OK, f"mid-beats: the first command after reset completed {record.completion.status_name}"

    # 4: completions held until commands back up
    routes, rules4, maker = await load(env, rng)
    traffic = Traffic(env, maker, depth=48).start()
    env.set_completion_backpressure(stall_phases(1_000_000, 0))
    held = [nh_write(20 + n, random_next_hop(rng), tag=0x7400 + n) for n in range(3)]
    held += [counter_read(MEM_NH_COUNTER, 3, tag=0x7403), route_add(0, V4, 16, ipv4(10, 9, 0, 0), index=4, tag=0x7404), sync(tag=0x7405)]
    for command in held:
        env.send_command(command)
    await env.clocks(600)
    stalled = await env.csr_read(CSR_STATUS)
    assert stalled & STATUS_CPL_STALLED and len(env.sb.commands) == len(held), (
        f"completions held: STATUS {stalled:#x}, {len(env.sb.commands)} of {len(held)} commands outstanding"
    )
    first_key = Key(tag=0x7401, dst_addr=ipv4(10, 9, 0, 1), src_addr=rng.getrandbits(32), proto=17, pkt_len=77)
    record = await reset_and_check(env, "completions held", baseline, first_key, sync(tag=0x7402), traffic)
    assert record.completion.status == ST_OK

    # Reload and run checked traffic once more
    routes, rules4, maker = await load(env, rng)
    traffic = Traffic(env, maker, depth=48).start()
    env.set_result_backpressure(ready_random(rng, 0.8))
    await env.clocks(1_500)
    await env.run_commands([counter_read(MEM_RULE_COUNTER, rule.rule_id, clear=True, tag=0x7500 + n) for n, rule in enumerate(rules4[:6])])
    await traffic.stop()
    env.set_result_backpressure(None)
    assert env.sb.results_checked > 1_000, f"only {env.sb.results_checked} results checked after the last reset"
    await check_counters(env)
    env.finish()


def read_back(record):
    """(data, check) of a MEM_READ completion."""
    return record.completion.extra, record.completion.mem_read_fields()[0]


async def send_beats(env, command, count):
    """Present the first count beats of command on the command port and then nothing, so
    the block holds a partial command. Beats are driven just after each clock edge, past
    the command source, which only clears tvalid after a transfer."""
    dut = env.dut
    beats = command.beat_values()
    assert 0 < count < len(beats)
    env.sb.command_queued(command)
    await RisingEdge(dut.clk)
    await Timer(100, unit="ps")
    sent = 0
    dut.s_cmd_axis_tdata.value = beats[0]
    dut.s_cmd_axis_tlast.value = 0
    dut.s_cmd_axis_tvalid.value = 1
    for _ in range(2_000):
        await RisingEdge(dut.clk)
        if int(dut.s_cmd_axis_tready.value):
            sent += 1
        await Timer(100, unit="ps")
        if sent == count:
            dut.s_cmd_axis_tvalid.value = 0
            return
        dut.s_cmd_axis_tdata.value = beats[sent]
        dut.s_cmd_axis_tvalid.value = 1
    raise AssertionError(f"watchdog: {count} beats of {command} not accepted within 2000 cycles")
