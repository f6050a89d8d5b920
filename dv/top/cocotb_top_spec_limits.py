import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer

from builder import Route, TableLoader, random_next_hop
from cocotb_top_spec_alloc import Filler, check_keys, settled_alloc_free, snapshot
from cocotb_top_spec_keys import BAD_COMMAND_BIT, output_levels
from env import CLOCK_PERIOD_PS, UaruEnv, ready_random
from pin_access import EdgeLog, PinCsr
from review_support import ALLOCATORS, AimedKeys, Traffic, ipv4, key_to
from uaru_model import malformed, nh_write, profile_word, route_del, sync
from uaru_model.codec import host_buckets
from uaru_model.consts import (
    CSR_ALLOC_FREE_BASE,
    CSR_COMMANDS,
    CSR_COMPLETIONS,
    CSR_CUCKOO_MOVES,
    CSR_HOST_ROUTES,
    CSR_INIT_PROGRESS,
    CSR_IRQ_ENABLE,
    CSR_IRQ_STATUS,
    CSR_KEYS_LO,
    CSR_LONG_PREFIX_ROUTES,
    CSR_STATUS,
    FAMILY_IPV4,
    FAMILY_IPV6,
    HOST_SLOTS,
    HOST_WAYS,
    KIND_NEXT_HOP,
    MEM_HOST_SLOT0,
    MEM_LP_ARRAY,
    MEM_LP_GOLDEN,
    MEM_ROUTE_RESULT,
    MEM_TRIE_ROOT,
    RES_FORWARD,
    RES_NO_ROUTE,
    SIZES,
    ST_OK,
    ST_OUT_OF_MEMORY,
    ST_TABLE_FULL,
    STATUS_INIT_DONE,
)

SMALL = SIZES["small"]
OKAY = 0
RESERVE_WORDS = 127
NEXT_HOPS = 32
DOC6 = 0x2001_0DB8 << 96
INIT_DEPTH = 2048
INIT_SLACK = 64

LIMIT_REGISTERS = [(f"ALLOC_FREE[{n}]", CSR_ALLOC_FREE_BASE + 4 * n) for n in range(ALLOCATORS)]
LIMIT_REGISTERS += [("HOST_ROUTES", CSR_HOST_ROUTES), ("LONG_PREFIX_ROUTES", CSR_LONG_PREFIX_ROUTES), ("CUCKOO_MOVES", CSR_CUCKOO_MOVES)]


async def setup(dut, seed, **model_options):
    env = UaruEnv(dut, size="small", seed=seed, **model_options)
    log = EdgeLog(dut, env)
    await env.start()
    loader = TableLoader(env)
    await loader.next_hops({index: random_next_hop(env.rng) for index in range(1, NEXT_HOPS + 1)})
    return env, log, PinCsr(dut, env, log), loader


async def read_registers(env):
    return {name: await env.csr_read(address) for name, address in LIMIT_REGISTERS}


async def refused_edge_reads(env, log, pins, route, status, before, tag):
    """Send route's insert once per register, each read with its AR handshake in the cycle in
    which the completion tvalid rises. Returns the registers that read other than before."""
    dut = env.dut
    wrong = []
    for number, (name, address) in enumerate(LIMIT_REGISTERS):
        await env.wait_until(lambda: not env.sb.commands, 20_000, "completion of earlier commands")
        await env.clocks(2)
        assert str(dut.m_cpl_axis_tvalid.value) == "0"
        record = env.send_command(route.add(tag=tag + number))
        value, response, handshake = await pins.read(address, when=lambda: str(dut.m_cpl_axis_tvalid.value) == "1")
        await env.wait_event(record.done, 20_000, f"completion of {record.command}")
        assert record.completion.status == status, f"{record.command} completed {record.completion.status_name}"
        assert handshake == record.presented_cycle, f"AR handshake at {handshake}, completion tvalid rose at {record.presented_cycle}"
        assert handshake == log.edges["cpl"][-1]
        if (value, response) != (before[name], OKAY):
            wrong.append(f"{route}: {name} read {value:#x} response {response} at the completion, {before[name]:#x} before")
    return wrong


def host_mates(rng, vrf, family, buckets, count, taken):
    """count host addresses of family in vrf whose two buckets are exactly buckets."""
    found = []
    for _ in range(2_000_000):
        if family == FAMILY_IPV4:
            address = ipv4(10, 0, 0, 0) | rng.getrandbits(24)
        else:
            address = DOC6 | rng.getrandbits(96)
        if address not in taken and host_buckets(vrf, family, address, SMALL["host_buckets"]) == buckets:
            taken.add(address)
            found.append(address)
            if len(found) == count:
                return found
    raise AssertionError(f"only {len(found)} host addresses share buckets {buckets}")


def host_words():
    depth = SMALL["host_buckets"]
    words = [(MEM_HOST_SLOT0 + slot, addr) for slot in range(HOST_WAYS * HOST_SLOTS) for addr in range(depth)]
    words += [(mem, addr) for mem in (MEM_LP_GOLDEN, MEM_LP_ARRAY) for addr in range(SMALL["long_prefix"])]
    return words


# REGISTERS AT A TABLE_FULL COMPLETION
@cocotb.test()
async def table_full_registers_edge(dut):
    """Both buckets of one IPv4 /32 hold four IPv4 /32 and four IPv6 /128 routes, so a further
    IPv4 or IPv6 host route of those buckets completes TABLE_FULL without a move. The
    long-prefix table is filled with its 16 IPv6 routes, so a 17th completes TABLE_FULL. Each
    refused insert is repeated once per register, and ALLOC_FREE, HOST_ROUTES,
    LONG_PREFIX_ROUTES and CUCKOO_MOVES read with the AR handshake in the cycle in which the
    completion tvalid rises must return the values from before the command. The host slots and
    both long-prefix copies must read the same by MEM_READ, and keys must see the tables
    unchanged."""
    env, log, pins, loader = await setup(dut, seed=8101, allow_table_full=True)
    rng = env.rng
    vrf = 7
    taken = set()

    # Host routes in one bucket pair
    first = ipv4(10, 0, 0, 0) | rng.getrandbits(24)
    taken.add(first)
    buckets = host_buckets(vrf, FAMILY_IPV4, first, SMALL["host_buckets"])
    addresses4 = [first] + host_mates(rng, vrf, FAMILY_IPV4, buckets, 4, taken)
    addresses6 = host_mates(rng, vrf, FAMILY_IPV6, buckets, 5, taken)
    held = [Route(vrf, FAMILY_IPV4, 32, address, KIND_NEXT_HOP, 1 + n) for n, address in enumerate(addresses4[:2] + addresses4[3:5])]
    held += [Route(vrf, FAMILY_IPV6, 128, address, KIND_NEXT_HOP, 5 + n) for n, address in enumerate(addresses6[:4])]
    rng.shuffle(held)
    host_refused = [Route(vrf, FAMILY_IPV4, 32, addresses4[2], KIND_NEXT_HOP, 11), Route(vrf, FAMILY_IPV6, 128, addresses6[4], KIND_NEXT_HOP, 12)]

    # Trie routes, and the long-prefix table to its last entry
    trie = [Route(vrf, FAMILY_IPV4, 8, ipv4(10, 0, 0, 0), KIND_NEXT_HOP, 13), Route(vrf, FAMILY_IPV6, 32, DOC6, KIND_NEXT_HOP, 14)]
    longs = []
    for number in range(SMALL["long_prefix"]):
        length = 65 + (number * 7) % 63
        prefix = (DOC6 | rng.getrandbits(96)) >> (128 - length) << (128 - length)
        longs.append(Route(vrf, FAMILY_IPV6, length, prefix, KIND_NEXT_HOP, 15 + number % 16))
    long_refused = Route(vrf, FAMILY_IPV6, 100, (DOC6 | 0xABCD << 40) >> 28 << 28, KIND_NEXT_HOP, 3)
    await loader.routes(trie + held + longs)

    before = await read_registers(env)
    env.log.info("registers with both tables full %s", before)
    assert before["HOST_ROUTES"] == len(held), f"HOST_ROUTES {before['HOST_ROUTES']} with {len(held)} host routes added"
    assert before["LONG_PREFIX_ROUTES"] == len(longs), f"LONG_PREFIX_ROUTES {before['LONG_PREFIX_ROUTES']} with the table full"
    assert before["CUCKOO_MOVES"] == 0, "host routes placed without a search moved a route"
    words = await snapshot(env, host_words())

    wrong = []
    for number, route in enumerate(host_refused + [long_refused]):
        wrong += await refused_edge_reads(env, log, pins, route, ST_TABLE_FULL, before, 0x7800 + 0x20 * number)
    assert not wrong, "registers moved at TABLE_FULL completions:\n" + "\n".join(wrong)
    await env.run_commands([sync(tag=0x7AF0)])
    await env.clocks(400)
    assert await read_registers(env) == before, "registers moved after the TABLE_FULL completions"

    after = await snapshot(env, list(words))
    changed = [f"memory {mem} word {addr}" for (mem, addr), value in words.items() if after[mem, addr] != value]
    assert not changed, f"{len(changed)} host or long-prefix words changed by refused inserts, first {changed[:8]}"

    # Keys at every route, held or refused
    regions = [(route.vrf, route.family, route.prefix, route.length) for route in trie + held + longs + host_refused + [long_refused]]
    maker = AimedKeys(rng, regions, tag_base=0x4000, vrfs=[vrf])
    env.send_keys([maker() for _ in range(800)])
    await env.drain()
    refused_hits = [
        record.number
        for record in env.sb.records
        if (record.key.family, record.key.dst_addr) in {(route.family, route.prefix) for route in host_refused}
        and record.result.match_len == 32 * (1 + 3 * record.key.family)
    ]
    assert not refused_hits, f"keys {refused_hits[:4]} matched a refused host route"
    await env.check_counters()
    env.finish()


# IPV6 TRIE EXHAUSTION
@cocotb.test()
async def ipv6_trie_out_of_memory(dut):
    """Level 2 is filled with IPv6 /12 routes, 64 per VRF, until an insert completes
    OUT_OF_MEMORY, then with one IPv6 node per VRF until one of those is refused too. The
    refused /12 and a /48 in a fresh VRF are repeated, and ALLOC_FREE read at each completion
    and after settling must hold its value from before. The IPv6 roots, level 2 and the route
    results must read the same by MEM_READ and keys see the table unchanged. Deletes of 8 wide
    and 8 single IPv6 nodes at exhaustion must complete OK, and single nodes that fit the words
    given back then complete OK."""
    env, log, pins, _ = await setup(dut, seed=8102, allow_out_of_memory=True)
    vrfs = list(range(1, 8))
    filler = Filler(env)
    routes = [Route(vrf, FAMILY_IPV6, 12, chunk << 122, KIND_NEXT_HOP, 1 + chunk % NEXT_HOPS) for vrf in vrfs for chunk in range(64)]
    assert await filler.add(routes), f"level 2 never ran out after {len(filler.added)} IPv6 routes"
    refused = filler.refused[0]
    singles = [Route(vrf, FAMILY_IPV6, 12, 5 << 122, KIND_NEXT_HOP, 1 + vrf % NEXT_HOPS) for vrf in range(10, 200)]
    assert await filler.add(singles, batch=4), f"level 2 or the result memory never refused a single IPv6 node after {len(filler.added)} routes"
    fresh = Route(200, FAMILY_IPV6, 48, DOC6 | 0x42 << 80, KIND_NEXT_HOP, 9)
    env.log.info("%d IPv6 routes added, first refused %s", len(filler.added), refused)
    assert all(route.family == FAMILY_IPV6 for route in filler.added)

    before = await settled_alloc_free(env)
    env.log.info("ALLOC_FREE at exhaustion %s", before)
    words = [(MEM_TRIE_ROOT, FAMILY_IPV6 << 8 | vrf) for vrf in vrfs + [fresh.vrf]]
    words += [(1, addr) for addr in range(env.model.depth(1))]
    words += [(MEM_ROUTE_RESULT, addr) for addr in range(env.model.depth(MEM_ROUTE_RESULT))]
    stored = await snapshot(env, words)

    wrong = []
    for number, route in enumerate([refused, fresh]):
        for allocator in (0, 1, ALLOCATORS - 1):
            name = f"ALLOC_FREE[{allocator}]"
            record = env.send_command(route.add(tag=0x7900 + 16 * number + allocator))
            value, response, handshake = await pins.read(
                CSR_ALLOC_FREE_BASE + 4 * allocator, when=lambda: str(dut.m_cpl_axis_tvalid.value) == "1"
            )
            await env.wait_event(record.done, 20_000, "completion of the refused insert")
            assert record.completion.status == ST_OUT_OF_MEMORY, f"{route} completed {record.completion.status_name}"
            assert handshake == log.edges["cpl"][-1]
            if (value, response) != (before[allocator], OKAY):
                wrong.append(f"{route}: {name} read {value} response {response} at the completion, {before[allocator]} before")
    assert not wrong, "ALLOC_FREE moved at IPv6 OUT_OF_MEMORY completions:\n" + "\n".join(wrong)
    assert await settled_alloc_free(env) == before, "ALLOC_FREE moved after the IPv6 OUT_OF_MEMORY completions"
    after = await snapshot(env, list(stored))
    changed = [f"memory {mem} word {addr}" for (mem, addr), value in stored.items() if after[mem, addr] != value]
    assert not changed, f"{len(changed)} trie or result words changed by refused IPv6 inserts, first {changed[:8]}"
    filler.refused.append(fresh)
    await check_keys(env, filler)

    # Deletes at exhaustion
    wide = [route for route in filler.added if route.length == 12 and route.vrf == 1][::8]
    singles = [route for route in filler.added if route.vrf >= 10][:8]
    for number, route in enumerate(wide + singles):
        completion = await env.command(route_del(route.vrf, route.family, route.length, route.prefix, tag=0x7A00 + number))
        assert completion.status == ST_OK, f"delete of {route} at exhaustion completed {completion.status_name}"
        filler.added.remove(route)
    freed = await settled_alloc_free(env)
    env.log.info("ALLOC_FREE after %d deletes %s", len(wide + singles), freed)
    count = min(freed[0], freed[ALLOCATORS - 1], 4)
    assert count > 0, f"ALLOC_FREE {freed} after emptying {len(singles)} VRFs of one node each"
    refill = [Route(250 + n, FAMILY_IPV6, 12, 9 << 122, KIND_NEXT_HOP, 4) for n in range(count)]
    records = await env.run_commands([route.add(tag=0x7A40 + n) for n, route in enumerate(refill)])
    statuses = [record.completion.status_name for record in records]
    assert statuses == ["OK"] * count, f"inserts of one word each with ALLOC_FREE {freed} completed {statuses}"
    filler.added += refill
    await check_keys(env, filler)
    await env.check_counters()
    env.finish()


# VRF DECODING
VRF_PATTERNS = [1 << bit for bit in range(8)] + [0x55, 0xAA]


@cocotb.test()
async def vrf_walking_ones(dut):
    """VRFs 0, 1, 2, 4 to 128, 0x55 and 0xAA each hold the same IPv4 and IPv6 trie, host and
    long-prefix routes with next hops of their own. Keys of these VRFs must get only next hops
    of their own VRF, and keys of VRFs one bit away and of 0xFF NO_ROUTE. The same holds with
    each VRF given by a profile with vrf_override set, for keys that carry another VRF."""
    env, _, _, loader = await setup(dut, seed=8103)
    rng = env.rng
    vrfs = [0] + VRF_PATTERNS
    empty = sorted({vrf ^ (1 << bit) for vrf in VRF_PATTERNS for bit in range(8)} - set(vrfs)) + [0xFF]
    owner = {}
    routes = []
    shapes = [
        (FAMILY_IPV4, 8, ipv4(10, 0, 0, 0)),
        (FAMILY_IPV4, 24, ipv4(10, 1, 2, 0)),
        (FAMILY_IPV4, 32, ipv4(10, 1, 2, 3)),
        (FAMILY_IPV6, 32, DOC6),
        (FAMILY_IPV6, 64, DOC6 | 0x1234 << 64),
        (FAMILY_IPV6, 96, DOC6 | 0x1234 << 64 | 0x5678 << 32),
        (FAMILY_IPV6, 128, DOC6 | 0x1234 << 64 | 0x5678 << 32 | 9),
    ]
    await loader.next_hops({index: random_next_hop(rng) for index in range(NEXT_HOPS + 1, 1 + len(vrfs) * len(shapes) + NEXT_HOPS)})
    for number, vrf in enumerate(vrfs):
        for offset, (family, length, prefix) in enumerate(shapes):
            index = NEXT_HOPS + 1 + number * len(shapes) + offset
            owner[index] = vrf
            routes.append(Route(vrf, family, length, prefix, KIND_NEXT_HOP, index))
    rng.shuffle(routes)
    await loader.routes(routes)
    assert await env.csr_read(CSR_LONG_PREFIX_ROUTES) == len(vrfs)
    assert await env.csr_read(CSR_HOST_ROUTES) == 2 * len(vrfs)

    # Profiles that override the key's VRF
    class_vrf = {1 + number: vrf for number, vrf in enumerate(vrfs + [0xFF])}
    for ingress_class, vrf in class_vrf.items():
        await env.set_profile(ingress_class, profile_word(vrf=vrf, vrf_override=1))

    # Keys by their own VRF, then by profile
    def aimed(vrf, ingress_class=0):
        family, length, prefix = rng.choice(shapes)
        low = (32 if family == FAMILY_IPV4 else 128) - length
        address = prefix | (rng.getrandbits(low) if low else 0)
        return key_to(rng.getrandbits(16), vrf, family, address, rng, ingress_class)

    first = env.sb.keys_accepted
    keys = [aimed(rng.choice(vrfs + empty)) for _ in range(2400)]
    for _ in range(1600):
        ingress_class, vrf = rng.choice(list(class_vrf.items()))
        keys.append(aimed(rng.choice([other for other in vrfs + empty if other != vrf]), ingress_class))
    env.send_keys(keys)
    await env.drain()

    stray = []
    hits = {}
    for record in env.sb.records:
        if record.number < first:
            continue
        vrf = class_vrf.get(record.key.ingress_class, record.key.vrf)
        where = f"key {record.number} of class {record.key.ingress_class} VRF {record.key.vrf:#04x} (used {vrf:#04x})"
        if vrf in empty:
            if record.result.status != RES_NO_ROUTE:
                stray.append(f"{where}: status {record.result.status} next hop {record.result.next_hop}")
        elif record.result.status != RES_FORWARD or owner.get(record.result.next_hop) != vrf:
            stray.append(f"{where}: status {record.result.status} next hop {record.result.next_hop} of VRF {owner.get(record.result.next_hop)}")
        else:
            hits.setdefault((vrf, record.key.ingress_class != 0), set()).add(record.result.match_len)
    assert not stray, f"{len(stray)} keys left their VRF, first:\n" + "\n".join(stray[:8])
    lengths = {8, 24, 32, 64, 96, 128}
    missing = [(vrf, by_profile) for vrf in vrfs for by_profile in (False, True) if not hits.get((vrf, by_profile), set()) >= lengths]
    assert not missing, f"VRFs (VRF, by profile) {missing} did not reach every route length"
    await env.check_counters()
    env.finish()


# RESET WITH THE CLOCK STOPPED
async def stop_clock(env, clock):
    """Stop the clock low after a falling edge. Returns the cycle it stopped in."""
    await FallingEdge(env.dut.clk)
    clock.stop()
    return env.cycle


@cocotb.test()
async def reset_clock_stopped(dut):
    """The clock is stopped low in traffic, with results and completions held, commands waiting
    and irq high. rst_n falls half a period later. Every ready and valid output of the five ports
    and irq must be low in that time step and stay low, with no clock edge, while rst_n is low
    and after it is released. When the clock resumes, no tready and no output tvalid may rise
    before STATUS.INIT_DONE, which must come within 2,048 + 64 cycles with INIT_PROGRESS at
    2,048. The counters and route registers read their reset values, and reloaded routes and
    keys from key 0 must match the model."""
    env = UaruEnv(dut, size="small", seed=8104)

    # Own clock, so it can be stopped
    await Timer(CLOCK_PERIOD_PS // 4, unit="ps")
    dut.rst_n.value = 0
    await Timer(CLOCK_PERIOD_PS // 4, unit="ps")
    clock = Clock(dut.clk, CLOCK_PERIOD_PS, unit="ps")
    clock.start(start_high=False)
    cocotb.start_soon(env._monitor())
    env.set_result_backpressure(None)
    env.set_completion_backpressure(None)
    await env.reset()
    rng = env.rng
    loader = TableLoader(env)
    routes = [Route(0, FAMILY_IPV4, 8, ipv4(10, 0, 0, 0), KIND_NEXT_HOP, 1), Route(0, FAMILY_IPV6, 32, DOC6, KIND_NEXT_HOP, 2)]
    routes += [Route(0, FAMILY_IPV4, 32, ipv4(10, 9, 9, 9), KIND_NEXT_HOP, 3)]
    await loader.next_hops({index: random_next_hop(rng) for index in range(1, 5)})
    await loader.routes(routes)
    regions = [(route.vrf, route.family, route.prefix, route.length) for route in routes]

    # Traffic with every output busy
    assert await env.csr_write(CSR_IRQ_ENABLE, BAD_COMMAND_BIT) == 0
    await env.run_commands([malformed(nh_write(3, 0), beats=2)])
    await env.clocks(2)
    assert int(dut.irq.value) == 1, "irq not raised by a BAD_COMMAND completion"
    traffic = Traffic(env, AimedKeys(rng, regions, vrfs=[0]), depth=48).start()
    env.set_result_backpressure(ready_random(rng, 0.3))
    await env.clocks(300)
    env.set_completion_backpressure(ready_random(rng, 0.0))
    for number in range(8):
        env.send_command(nh_write(20 + number, number, tag=0x5B00 + number))
    await env.clocks(60)
    traffic.running = False

    # Stop the clock, then reset
    stopped = await stop_clock(env, clock)
    await ReadOnly()
    busy = {name: level for name, level in output_levels(dut).items() if level == "1"}
    env.log.info("outputs high when the clock stopped: %s", sorted(busy))
    assert {"irq", "m_cpl_axis_tvalid", "m_result_axis_tvalid"} <= set(busy), f"irq and both output tvalids not all high before reset: {busy}"
    edges = []

    async def count_edges():
        while True:
            await RisingEdge(dut.clk)
            edges.append(env.cycle)

    watcher = cocotb.start_soon(count_edges())
    await Timer(CLOCK_PERIOD_PS // 2, unit="ps")
    dut.rst_n.value = 0
    env.in_reset = True
    env.key_source.clear()
    env.cmd_source.clear()
    await ReadOnly()
    raised = {name: level for name, level in output_levels(dut).items() if level != "0"}
    assert not raised, f"outputs {raised} still up in the time step in which rst_n fell with the clock stopped"
    for _ in range(6):
        await Timer(CLOCK_PERIOD_PS, unit="ps")
        raised = {name: level for name, level in output_levels(dut).items() if level != "0"}
        assert not raised, f"outputs {raised} up with rst_n low and the clock stopped"

    # Release with the clock still stopped
    await Timer(CLOCK_PERIOD_PS // 2, unit="ps")
    dut.rst_n.value = 1
    for _ in range(4):
        await Timer(CLOCK_PERIOD_PS, unit="ps")
        raised = {name: level for name, level in output_levels(dut).items() if level != "0"}
        assert not raised, f"outputs {raised} up after release with the clock stopped"
    assert not edges, f"clock edges at cycles {edges} while the clock was stopped"
    watcher.cancel()

    # Resume on the old grid, so cycle numbers stay whole
    assert env.cycle > stopped
    latency = env.latency
    env.set_result_backpressure(None)
    env.set_completion_backpressure(None)
    env.new_scoreboard()
    env.latency = env.sb.latency = latency
    clock.start(start_high=False)
    await RisingEdge(dut.clk)
    env.in_reset = False
    env.release_cycle = env.cycle
    early = []
    for _ in range(INIT_DEPTH + INIT_SLACK):
        await ReadOnly()
        levels = output_levels(dut)
        if levels["s_key_axis_tready"] == "1" or levels["s_cmd_axis_tready"] == "1":
            break
        up = {name: level for name, level in levels.items() if level != "0" and not name.startswith("s_csr_axil")}
        if up:
            early.append((env.cycle, up))
        await RisingEdge(dut.clk)
    first_ready = env.cycle - env.release_cycle
    assert not early, f"outputs up during init after the clock resumed: {early[:3]}"
    assert first_ready < INIT_DEPTH + INIT_SLACK, f"no tready within {INIT_DEPTH + INIT_SLACK} cycles of the clock resuming"
    await FallingEdge(dut.clk)
    status = await env.csr_read(CSR_STATUS)
    assert status & STATUS_INIT_DONE, f"STATUS {status:#x} after tready rose"
    assert await env.csr_read(CSR_INIT_PROGRESS) == INIT_DEPTH
    env.log.info("first tready %d cycles after the clock resumed", first_ready)
    await env.wait_init()

    # Reset values
    expected = {
        "IRQ_STATUS": (CSR_IRQ_STATUS, 0),
        "IRQ_ENABLE": (CSR_IRQ_ENABLE, 0),
        "KEYS_LO": (CSR_KEYS_LO, 0),
        "HOST_ROUTES": (CSR_HOST_ROUTES, 0),
        "ALLOC_FREE[0]": (CSR_ALLOC_FREE_BASE, SMALL["trie"][1] - RESERVE_WORDS),
        "ALLOC_FREE[10]": (CSR_ALLOC_FREE_BASE + 40, SMALL["result"] - RESERVE_WORDS),
    }
    seen = {name: await env.csr_read(address) for name, (address, _) in expected.items()}
    want = {name: value for name, (_, value) in expected.items()}
    assert seen == want, f"registers after a reset with the clock stopped read {seen}, reset values {want}"
    assert (await env.csr_read(CSR_COMMANDS), await env.csr_read(CSR_COMPLETIONS)) == (0, 0)
    assert int(dut.irq.value) == 0

    # Reload and keys from key 0
    await loader.next_hops({index: random_next_hop(rng) for index in range(1, 5)})
    await loader.routes(routes)
    maker = AimedKeys(rng, regions, vrfs=[0])
    env.send_keys([maker() for _ in range(400)])
    await env.drain()
    assert env.sb.records[0].number == 0
    await env.check_counters()
    env.finish()
