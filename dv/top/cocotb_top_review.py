"""Design-review cases that the built blocks can show, on the small build."""

import statistics

import cocotb

from builder import Route, TableLoader, random_next_hop
from env import UaruEnv, ready_random
from review_support import (
    AimedKeys,
    check_counters,
    Traffic,
    errlog_head,
    find_trie_node,
    flip_bits,
    hold_pattern,
    internal_bit,
    ipv4,
    node_children,
    node_fields,
    read_word,
    stall_phases,
    stride_value,
    use_planted_model,
    write_word,
)
from uaru_model import (
    Command,
    acl_node,
    acl_root,
    acl_rule,
    acl_switch,
    counter_read,
    mem_inject,
    ecmp_group,
    ecmp_group_raw,
    ecmp_member,
    malformed,
    mem_read,
    mem_write,
    nh_write,
    prefix_from_top,
    route_add,
    route_del,
    route_mod,
    route_raw,
    secded,
    sync,
)
from uaru_model.consts import (
    ALL_UNITS,
    CSR_CONTROL,
    CSR_ECC_CORRECTED,
    CSR_ECC_UNCORRECTABLE,
    CSR_ERRLOG_POP,
    CSR_ERRLOG_STATUS,
    CSR_IRQ_ENABLE,
    CSR_IRQ_STATUS,
    CSR_PROFILE_BASE,
    CSR_STATUS,
    FAMILY_IPV4,
    FAMILY_IPV6,
    KIND_ECMP,
    KIND_NEXT_HOP,
    LATENCY,
    MEM_ACL_L2,
    MEM_ACL_LANE0,
    MEM_LP_ARRAY,
    MEM_NEXT_HOP,
    MEM_NH_COUNTER,
    MEM_RULE_COUNTER,
    OP_ROUTE_ADD,
    OP_ROUTE_DEL,
    OP_ROUTE_MOD,
    PROFILE_RESET,
    RES_FORWARD,
    RES_LOOKUP_ERROR,
    ST_BAD_COMMAND,
    ST_ECC_ERROR,
    ST_OK,
    ST_UNSUPPORTED,
    STATUS_CPL_STALLED,
    mem_depth,
)

UPDATE_BUDGET = 1600
NEXT_HOPS = 64


async def setup(dut, seed, **model_options):
    """Reset, init and next hops 1 to NEXT_HOPS."""
    env = UaruEnv(dut, seed=seed, **model_options)
    await env.start()
    use_planted_model(env)
    loader = TableLoader(env)
    await loader.next_hops({index: random_next_hop(env.rng) for index in range(1, NEXT_HOPS + 1)})
    return env, loader


async def finish(env):
    await check_counters(env)
    env.finish()


def keys_in(env, vrf, family, prefix, length, first_key=0, status=None, end_key=None):
    """Checked keys numbered from first_key up to end_key (exclusive) whose address falls in
    prefix/length."""
    width = 32 if family == FAMILY_IPV4 else 128
    count = 0
    for record in env.sb.records:
        key = record.key
        if record.number < first_key or key is None or not record.checked:
            continue
        if end_key is not None and record.number >= end_key:
            continue
        if key.vrf != vrf or key.family != family:
            continue
        if key.lookup_addr() >> (width - length) != prefix >> (width - length):
            continue
        if status is not None and record.result.status != status:
            continue
        count += 1
    return count


async def send_all(env, commands, limit=None):
    """Queue commands back to back and wait for every completion."""
    return await env.run_commands(commands, limit)


# DR-01
@cocotb.test()
async def dr01_large_copy(dut):
    """Inserts and deletes beside 29 prefixes of one level-4 node, under full key rate."""
    env, loader = await setup(dut, seed=201)
    vrf = 3
    node_prefix = ipv4(10, 1, 0, 0)
    routes = [Route(vrf, FAMILY_IPV4, 24, ipv4(10, 1, third, 0), KIND_NEXT_HOP, 1 + third) for third in range(29)]
    routes.append(Route(vrf, FAMILY_IPV4, 8, ipv4(10, 0, 0, 0), KIND_NEXT_HOP, 40))
    await loader.routes(routes)

    # Node holds the 29 prefixes
    node = await find_trie_node(env, vrf, FAMILY_IPV4, node_prefix, 4)
    held = bin((node.data >> 1) & ((1 << 126) - 1)).count("1")
    assert held == 29, f"level-4 node of 10.1.0.0/18 holds {held} prefixes, the case needs 29"

    maker = AimedKeys(env.rng, [(vrf, FAMILY_IPV4, node_prefix, 18)], vrfs=[vrf])
    traffic = Traffic(env, maker).start()
    await env.clocks(200)
    window = env.start_window()
    first_key = env.sb.keys_accepted

    # One at a time
    changes = [
        route_add(vrf, FAMILY_IPV4, 24, ipv4(10, 1, 29, 0), index=30),
        route_add(vrf, FAMILY_IPV4, 19, ipv4(10, 1, 0, 0), index=41),
        route_add(vrf, FAMILY_IPV4, 20, ipv4(10, 1, 32, 0), index=42),
        route_mod(vrf, FAMILY_IPV4, 24, ipv4(10, 1, 27, 0), index=43),
        route_del(vrf, FAMILY_IPV4, 19, ipv4(10, 1, 0, 0)),
        route_add(vrf, FAMILY_IPV4, 21, ipv4(10, 1, 16, 0), index=44),
        route_del(vrf, FAMILY_IPV4, 24, ipv4(10, 1, 0, 0)),
    ]
    for number, command in enumerate(changes):
        command.tag = 0x100 + number
        completion = await env.command(command)
        assert completion.status == ST_OK, f"{command} completed {completion.status_name}"
        await env.clocks(env.rng.randint(0, 60))

    # Back to back
    burst = [
        route_add(vrf, FAMILY_IPV4, 19, ipv4(10, 1, 0, 0), index=45),
        route_add(vrf, FAMILY_IPV4, 24, ipv4(10, 1, 0, 0), index=46),
        route_del(vrf, FAMILY_IPV4, 21, ipv4(10, 1, 16, 0)),
        route_add(vrf, FAMILY_IPV4, 22, ipv4(10, 1, 8, 0), index=47),
        route_add(vrf, FAMILY_IPV4, 23, ipv4(10, 1, 2, 0), index=48),
    ]
    for number, command in enumerate(burst):
        command.tag = 0x200 + number
    records = await send_all(env, burst)
    for record in records:
        assert record.completion.status == ST_OK, f"{record.command} completed {record.completion.status_name}"

    env.stop_window()
    await traffic.stop()
    crossing = keys_in(env, vrf, FAMILY_IPV4, node_prefix, 18, first_key)
    env.log.info("DR-01: %d checked keys crossed the node while it changed", crossing)
    assert crossing > 1000, f"only {crossing} keys crossed the node during the copies"
    worst = window.min_accepts(8)
    env.log.info("DR-01: fewest keys in 8 clocks while commands ran: %s", worst)
    assert worst is not None and worst >= 7, f"{worst} keys accepted in 8 clocks while commands ran, need 7"
    await finish(env)


# DR-01: A CHILD BLOCK OF 32 WORDS OR MORE
# A level-3 node with a child in every even chunk has a 32-word child block in the level-4
# bank, so every route change that adds or removes one of its children copies that block.
WIDE_NODE_CHILDREN = 32
LARGE_COPY_WORDS = 32
OTHER_COMMAND_LIMIT = 3_000


def model_routes(model, vrf, family):
    """(length, prefix) of every route of the model's command-order table."""
    return {(length, prefix_from_top(family, length, top)) for _, _, length, top, _ in model.routes(vrf, family)}


def apply_route_change(routes, command):
    """The route set after command, for ROUTE_ADD and ROUTE_DEL of a route set in routes."""
    route = (command.info["length"], command.info["prefix"])
    if command.opcode == OP_ROUTE_ADD:
        return routes | {route}
    if command.opcode == OP_ROUTE_DEL:
        return routes - {route}
    return routes


def child_words_copied(before, after):
    """Words of the old child block carried into the new one, or 0 if no child changed."""
    return len(before & after) if before != after else 0


@cocotb.test()
async def dr01_child_block_copy(dut):
    """Adds and deletes of children of a node with 32 or more, each copying its child block,
    one at a time and back to back under full key rate."""
    env, loader = await setup(dut, seed=221)
    rng = env.rng
    vrf = 6
    node_prefix = ipv4(10, 32, 0, 0)

    def child_route(chunk, index, avoid=None):
        while True:
            length = rng.randint(19, 24)
            low = rng.getrandbits(length - 18) << (32 - length)
            route = Route(vrf, FAMILY_IPV4, length, node_prefix | (chunk << 14) | low, KIND_NEXT_HOP, index)
            if avoid is None or route.ident() != avoid.ident():
                return route

    def children():
        return node_children(model_routes(env.model, vrf, FAMILY_IPV4), FAMILY_IPV4, node_prefix, 3)

    base = [child_route(chunk, 1 + chunk) for chunk in range(0, 64, 2)]
    cover = Route(vrf, FAMILY_IPV4, 12, node_prefix, KIND_NEXT_HOP, 34)
    await loader.routes(base + [cover])

    # Node holds a child per even chunk
    held = children()
    assert len(held) == WIDE_NODE_CHILDREN, f"the model's table gives {len(held)} children, the case needs {WIDE_NODE_CHILDREN}"
    node = await find_trie_node(env, vrf, FAMILY_IPV4, node_prefix, 3)
    ext = node_fields(node.data)["ext_bitmap"]
    assert ext == sum(1 << chunk for chunk in held), f"level-3 node ext_bitmap {ext:#018x}, the model's table gives {sorted(held)}"

    middle = child_route(31, 40)
    middle_second = child_route(31, 41, avoid=middle)
    low_end = child_route(1, 42)
    high_end = child_route(63, 43)
    later = [child_route(33, 44), child_route(45, 45)]
    served = base + [middle, middle_second, low_end, high_end] + later
    regions = [(vrf, FAMILY_IPV4, route.prefix, route.length) for route in served]
    regions.append((vrf, FAMILY_IPV4, node_prefix, 12))
    traffic = Traffic(env, AimedKeys(env.rng, regions, vrfs=[vrf])).start()
    await env.clocks(200)
    window = env.start_window()
    first_key = env.sb.keys_accepted

    # One at a time
    changes = [
        middle.add(),
        low_end.add(),
        middle_second.add(),
        route_mod(vrf, FAMILY_IPV4, base[31].length, base[31].prefix, index=46),
        high_end.add(),
        route_del(vrf, FAMILY_IPV4, base[0].length, base[0].prefix),
        route_del(vrf, FAMILY_IPV4, middle.length, middle.prefix),
        route_del(vrf, FAMILY_IPV4, middle_second.length, middle_second.prefix),
    ]
    copies = []
    for number, command in enumerate(changes):
        command.tag = 0x1100 + number
        before = children()
        (record,) = await send_all(env, [command])
        assert record.completion.status == ST_OK, f"{command} completed {record.completion.status_name}"
        words = child_words_copied(before, children())
        copies.append((record, words, record.presented_cycle - record.last_beat_cycle))
        await env.clocks(rng.randint(0, 60))

    # Back to back
    burst = [
        base[0].add(),
        later[0].add(),
        route_del(vrf, FAMILY_IPV4, low_end.length, low_end.prefix),
        later[1].add(),
        route_del(vrf, FAMILY_IPV4, high_end.length, high_end.prefix),
    ]
    routes = model_routes(env.model, vrf, FAMILY_IPV4)
    planned = []
    for number, command in enumerate(burst):
        command.tag = 0x1200 + number
        before = node_children(routes, FAMILY_IPV4, node_prefix, 3)
        routes = apply_route_change(routes, command)
        planned.append(child_words_copied(before, node_children(routes, FAMILY_IPV4, node_prefix, 3)))
    records = await send_all(env, burst)
    previous = copies[-1][0].presented_cycle
    for record, words in zip(records, planned):
        assert record.completion.status == ST_OK, f"{record.command} completed {record.completion.status_name}"
        copies.append((record, words, record.presented_cycle - max(record.last_beat_cycle, previous)))
        previous = record.presented_cycle
    assert routes == model_routes(env.model, vrf, FAMILY_IPV4), "the burst's route set differs from the model's table"

    env.stop_window()
    await traffic.stop()

    # Copy sizes and service times
    for record, words, service in copies:
        env.log.info("DR-01: %s copied %d child words in %d clocks", record.command, words, service)
    large = [words for _, words, _ in copies if words]
    assert copies[0][1] >= LARGE_COPY_WORDS, f"the first insert copied {copies[0][1]} child words, the case needs {LARGE_COPY_WORDS}"
    assert len(large) == 10 and min(large) >= LARGE_COPY_WORDS, f"child block copies of {large} words"
    slowest = max(service for _, _, service in copies)
    assert slowest <= OTHER_COMMAND_LIMIT, f"a route command took {slowest} clocks, above {OTHER_COMMAND_LIMIT}"

    # Keys through the node during the first copy and the whole run
    first = copies[0][0]
    during = [
        keys_in(env, vrf, FAMILY_IPV4, route.prefix, route.length, first.keys_before, end_key=first.keys_at_completion)
        for route in base
    ]
    env.log.info("DR-01: %d keys through the children during the first copy, fewest per route %d", sum(during), min(during))
    assert min(during) > 0, "a route of the copied block got no key during the first copy"
    crossing = [keys_in(env, vrf, FAMILY_IPV4, route.prefix, route.length, first_key) for route in served]
    assert min(crossing) >= 20, f"a route of the node got only {min(crossing)} checked keys during the changes"
    worst = window.min_accepts(8)
    env.log.info("DR-01: fewest keys in 8 clocks while commands ran: %s", worst)
    assert worst is not None and worst >= 7, f"{worst} keys accepted in 8 clocks while commands ran, need 7"

    # Node after the changes
    node = await find_trie_node(env, vrf, FAMILY_IPV4, node_prefix, 3)
    ext = node_fields(node.data)["ext_bitmap"]
    held = children()
    assert ext == sum(1 << chunk for chunk in held), f"level-3 node ext_bitmap {ext:#018x}, the model's table gives {sorted(held)}"
    await finish(env)


# DR-02
@cocotb.test()
async def dr02_add_then_nh_write(dut):
    """ROUTE_ADD followed at once by NH_WRITE of the next hop the old route uses."""
    env, loader = await setup(dut, seed=202)
    vrf = 0
    await loader.routes([Route(vrf, FAMILY_IPV4, 8, ipv4(10, 0, 0, 0), KIND_NEXT_HOP, 3)])
    regions = [(vrf, FAMILY_IPV4, ipv4(10, 0, 0, 0), 8), (vrf, FAMILY_IPV4, ipv4(10, 16, 0, 0), 13)]
    traffic = Traffic(env, AimedKeys(env.rng, regions)).start()
    await env.clocks(100)
    first_key = env.sb.keys_accepted
    for round_number in range(8):
        second = 16 + round_number
        add = route_add(vrf, FAMILY_IPV4, 16, ipv4(10, second, 0, 0), index=7 + round_number, tag=0x300 + round_number)
        write = nh_write(3, random_next_hop(env.rng), tag=0x380 + round_number)
        records = await send_all(env, [add, write])
        for record in records:
            assert record.completion.status == ST_OK, f"{record.command} completed {record.completion.status_name}"
        first, second_record = records
        assert first.completion.commit_point <= second_record.completion.commit_point
        await env.clocks(env.rng.randint(0, 40))
    await traffic.stop()
    assert keys_in(env, vrf, FAMILY_IPV4, ipv4(10, 0, 0, 0), 8, first_key) > 1000
    await finish(env)


# DR-03
@cocotb.test()
async def dr03_cpl_backpressure(dut):
    """Route changes under completion holds, every result checked by commit point."""
    env, loader = await setup(dut, seed=203)
    vrf = 0
    base = [Route(vrf, FAMILY_IPV4, 16, ipv4(10, second, 0, 0), KIND_NEXT_HOP, 1 + second) for second in range(8)]
    await loader.routes(base)
    regions = [(vrf, FAMILY_IPV4, ipv4(10, 0, 0, 0), 12)]
    traffic = Traffic(env, AimedKeys(env.rng, regions)).start()

    # Completion port held, then commands must be held off
    env.set_completion_backpressure(stall_phases(1_000_000, 0))
    first = env.send_command(nh_write(5, random_next_hop(env.rng), tag=0x400))
    await env.wait_until(lambda: int(dut.m_cpl_axis_tvalid.value) == 1, 5_000, "first completion valid")
    await env.clocks(20)
    status = await env.csr_read(CSR_STATUS)
    assert status & STATUS_CPL_STALLED, f"STATUS {status:#x} while a completion waits, CPL_STALLED expected"
    flood = [env.send_command(nh_write(6 + (n % 8), random_next_hop(env.rng), tag=0x401 + n)) for n in range(100)]
    await env.clocks(1_500)
    assert not first.done.is_set(), "a completion was taken while the port was held"
    waiting = len(env.sb.beats_pending)
    env.log.info("DR-03: %d of 101 commands held off by the stalled completion port", waiting)
    assert waiting > 0, "every command was accepted while the completion port was stalled"
    env.set_completion_backpressure(None)
    await env.wait_until(lambda: all(record.done.is_set() for record in flood), 50_000, "completions after release")

    # Route changes under long holds
    env.set_completion_backpressure(hold_pattern(env.rng, 50, 300, 20, 200))
    for number in range(16):
        route = env.rng.choice(base)
        length = env.rng.choice([20, 22, 24])
        prefix = route.prefix | (env.rng.getrandbits(32 - 16) >> (32 - length) << (32 - length))
        if env.model.route_present(vrf, FAMILY_IPV4, length, prefix):
            if env.rng.random() < 0.5:
                command = route_del(vrf, FAMILY_IPV4, length, prefix)
            else:
                command = route_mod(vrf, FAMILY_IPV4, length, prefix, index=env.rng.randint(1, NEXT_HOPS))
        else:
            command = route_add(vrf, FAMILY_IPV4, length, prefix, index=env.rng.randint(1, NEXT_HOPS))
        command.tag = 0x500 + number
        await send_all(env, [command])
    env.set_completion_backpressure(None)
    await traffic.stop()
    ok = sum(1 for record in env.sb.completed if record.completion.status == ST_OK)
    env.log.info("DR-03: %d completions OK", ok)
    await finish(env)


# DR-04
@cocotb.test()
async def dr04_latency_after_stall(dut):
    """Alternating long result stalls and none: exact L for every key that saw no stall."""
    env, loader = await setup(dut, seed=204)
    await loader.routes([Route(0, FAMILY_IPV4, 8, ipv4(10, 0, 0, 0), KIND_NEXT_HOP, 2)])
    traffic = Traffic(env, AimedKeys(env.rng, [(0, FAMILY_IPV4, ipv4(10, 0, 0, 0), 8)])).start()
    for stall, free in ((100, 300), (300, 200), (1, 150), (64, 64), (500, 400)):
        env.set_result_backpressure(stall_phases(stall, free))
        before = env.sb.latency_checked
        await env.clocks(2 * (stall + free))
        after = env.sb.latency_checked
        env.log.info("DR-04: stall %d free %d, %d keys held to exact L", stall, free, after - before)
        assert after > before, f"no key was held to exact L in the phases of stall {stall} and free {free}"
    env.set_result_backpressure(None)
    await traffic.stop()
    assert env.sb.latency_stalled > 0, "no key saw a stall"
    assert env.sb.latency_checked > 1000, f"only {env.sb.latency_checked} keys were held to exact L"
    await finish(env)
    assert env.latency == LATENCY, f"CONFIG.LATENCY is {env.latency}, the specification gives {LATENCY}"


# DR-08
@cocotb.test()
async def dr08_update_time(dut):
    """Clocks per route command, one at a time under full key rate."""
    env, loader = await setup(dut, seed=208)
    vrf = 0
    await loader.routes([Route(vrf, FAMILY_IPV4, 8, ipv4(10, 0, 0, 0), KIND_NEXT_HOP, 50)])
    regions = [(vrf, FAMILY_IPV4, ipv4(10, number, number, 0), 24) for number in range(6)]
    regions.append((vrf, FAMILY_IPV4, ipv4(10, 0, 0, 0), 8))
    traffic = Traffic(env, AimedKeys(env.rng, regions)).start()
    kinds = {}
    plans = []
    for number in range(6):
        plans.append(("IPv4 /24 add", route_add(vrf, FAMILY_IPV4, 24, ipv4(10, number, number, 0), index=1 + number)))
    for number in range(3):
        plans.append(("IPv4 /24 mod", route_mod(vrf, FAMILY_IPV4, 24, ipv4(10, number, number, 0), index=20 + number)))
    for number in range(3):
        prefix = (0x2001_0DB8 << 96) | (number << 64)
        plans.append(("IPv6 /64 add", route_add(vrf, FAMILY_IPV6, 64, prefix, index=30 + number)))
    for number in range(3):
        plans.append(("IPv4 /24 del", route_del(vrf, FAMILY_IPV4, 24, ipv4(10, number, number, 0))))
    for number in range(3):
        prefix = (0x2001_0DB8 << 96) | (number << 64)
        plans.append(("IPv6 /64 del", route_del(vrf, FAMILY_IPV6, 64, prefix)))
    for number, (kind, command) in enumerate(plans):
        command.tag = 0x600 + number
        (record,) = await send_all(env, [command])
        assert record.completion.status == ST_OK, f"{command} completed {record.completion.status_name}"
        kinds.setdefault(kind, []).append(record.presented_cycle - record.last_beat_cycle)
    await traffic.stop()
    every = []
    for kind, times in kinds.items():
        every += times
        env.log.info("DR-08: %s: mean %.0f, max %d clocks over %d", kind, statistics.mean(times), max(times), len(times))
    mean = statistics.mean(every)
    env.log.info("DR-08: all route commands: mean %.0f clocks, target %d", mean, UPDATE_BUDGET)
    assert mean <= UPDATE_BUDGET, f"route commands average {mean:.0f} clocks, above {UPDATE_BUDGET}"
    await finish(env)


# DR-08: A BUBBLE IN EVERY EIGHT CLOCKS
# A command is taken a few clocks after its last beat, and its completion waits for the commit
# bubble to retire, so only the clocks between these margins are known to be in the execution.
EXECUTION_START = 16
EXECUTION_END = LATENCY + 16


def keys_in_every_eight(window, first_cycle, last_cycle):
    """(8-clock runs checked, runs with 8 keys accepted) between the two cycles, over runs in
    which a key was offered every clock and the result port never stalled."""
    checked = full = 0
    start = max(0, first_cycle - window.first_cycle)
    end = min(window.cycles, last_cycle - window.first_cycle)
    for index in range(start, end - 7):
        span = range(index, index + 8)
        if not all(window.offered[i] and not window.result_stalled[i] for i in span):
            continue
        checked += 1
        full += sum(window.accepted[i] for i in span) == 8
    return checked, full


@cocotb.test()
async def dr08_bubble_rate(dut):
    """Keys offered every clock while route commands run one at a time, IPv6 walks of all 11
    levels among them: every 8 consecutive clocks of a command's execution hold a bubble, so a
    walk never waits for a bubble that no request asked for."""
    env, loader = await setup(dut, seed=209)
    vrf = 0
    base6 = 0x2001_0DB8_0000_0000 << 64
    await loader.routes(
        [Route(vrf, FAMILY_IPV4, 8, ipv4(10, 0, 0, 0), KIND_NEXT_HOP, 50), Route(vrf, FAMILY_IPV6, 32, base6, KIND_NEXT_HOP, 51)]
    )
    regions = [(vrf, FAMILY_IPV4, ipv4(10, 0, 0, 0), 8), (vrf, FAMILY_IPV6, base6, 32)]
    traffic = Traffic(env, AimedKeys(env.rng, regions)).start()
    await env.clocks(200)

    # The /64 routes share their level-11 node, so every add after the first walks all 11 levels
    plans = []
    for number in range(6):
        plans.append(("IPv6 /64 add", route_add(vrf, FAMILY_IPV6, 64, base6 | (number << 64), index=1 + number)))
    for number in range(4):
        plans.append(("IPv4 /24 add", route_add(vrf, FAMILY_IPV4, 24, ipv4(10, 7, number, 0), index=10 + number)))
    for number in range(3):
        plans.append(("IPv6 /64 mod", route_mod(vrf, FAMILY_IPV6, 64, base6 | (number << 64), index=20 + number)))
    for number in range(6):
        plans.append(("IPv6 /64 del", route_del(vrf, FAMILY_IPV6, 64, base6 | (number << 64))))
    for number in range(4):
        plans.append(("IPv4 /24 del", route_del(vrf, FAMILY_IPV4, 24, ipv4(10, 7, number, 0))))

    window = env.start_window()
    spans = []
    for number, (kind, command) in enumerate(plans):
        command.tag = 0x680 + number
        (record,) = await send_all(env, [command])
        assert record.completion.status == ST_OK, f"{command} completed {record.completion.status_name}"
        spans.append((kind, record.last_beat_cycle, record.presented_cycle))
        await env.clocks(env.rng.randint(10, 40))
    env.stop_window()
    await traffic.stop()

    totals = {}
    for kind, last_beat, presented in spans:
        checked, full = keys_in_every_eight(window, last_beat + EXECUTION_START, presented - EXECUTION_END)
        runs = totals.setdefault(kind, [0, 0, 0])
        runs[0] += checked
        runs[1] += full
        runs[2] = max(runs[2], presented - last_beat)
    for kind, (checked, full, longest) in totals.items():
        env.log.info("DR-08: %s: %d runs of 8 clocks checked, %d with no bubble, longest command %d clocks",
                     kind, checked, full, longest)
    assert totals["IPv6 /64 add"][0] >= 20, f"only {totals['IPv6 /64 add'][0]} runs of 8 clocks checked during IPv6 adds"
    # Between the commands the key port takes 8 keys in 8 clocks, so the count above can see a run
    # without a bubble
    _, idle_full = keys_in_every_eight(window, window.first_cycle, window.first_cycle + window.cycles)
    assert idle_full, "no run of 8 clocks with 8 keys accepted anywhere in the window"
    missing = {kind: full for kind, (_, full, _) in totals.items() if full}
    assert not missing, f"runs of 8 clocks with 8 keys accepted while a command executed: {missing}"
    await finish(env)


# DR-10
@cocotb.test()
async def dr10_ecc_abort(dut):
    """Double-bit error in a level-4 node, then an insert that copies it as a sibling."""
    env, loader = await setup(dut, seed=210, allow_ecc_error=True)
    model = env.model
    vrf = 5
    node_prefix = ipv4(10, 1, 0, 0)
    sibling = ipv4(10, 1, 64, 0)
    await loader.routes(
        [
            Route(vrf, FAMILY_IPV4, 8, ipv4(10, 0, 0, 0), KIND_NEXT_HOP, 9),
            Route(vrf, FAMILY_IPV4, 24, ipv4(10, 1, 0, 0), KIND_NEXT_HOP, 10),
            Route(vrf, FAMILY_IPV4, 24, ipv4(10, 1, 1, 0), KIND_NEXT_HOP, 11),
            Route(vrf, FAMILY_IPV4, 16, ipv4(10, 2, 0, 0), KIND_NEXT_HOP, 12),
        ]
    )
    node = await find_trie_node(env, vrf, FAMILY_IPV4, node_prefix, 4)
    assert not node.syndrome, f"level-4 node reads syndrome {node.syndrome:#x} before planting"
    for third in (0, 1):
        bit = internal_bit(6, stride_value(FAMILY_IPV4, ipv4(10, 1, third, 0), 4))
        assert (node.data >> (1 + bit)) & 1, f"level-4 node word {node.addr} lacks 10.1.{third}.0/24"
    model.watch_node(node.mem, node.addr, vrf, FAMILY_IPV4, node_prefix, 18)
    regions = [
        (vrf, FAMILY_IPV4, node_prefix, 18),
        (vrf, FAMILY_IPV4, sibling, 18),
        (vrf, FAMILY_IPV4, ipv4(10, 2, 0, 0), 16),
    ]
    traffic = Traffic(env, AimedKeys(env.rng, regions, vrfs=[vrf])).start()
    await env.clocks(200)

    # Plant
    bad = flip_bits(node.data, (130, 200))
    planted = await write_word(env, node.mem, node.addr, bad, check=node.check, encode=False, tag=0x700)
    assert planted.status == ST_OK
    poisoned_from = planted.commit_point
    await env.clocks(300)
    after_plant = await read_word(env, node.mem, node.addr, tag=0x701)
    assert after_plant.uncorrectable, "MEM_READ of the planted word does not flag it uncorrectable"

    # Insert beside it
    completion = await env.command(route_add(vrf, FAMILY_IPV4, 24, sibling, index=13, tag=0x702))
    assert completion.status == ST_ECC_ERROR, f"insert beside the planted node completed {completion.status_name}"
    await env.clocks(500)
    errors = keys_in(env, vrf, FAMILY_IPV4, node_prefix, 18, poisoned_from, RES_LOOKUP_ERROR)

    # Error log
    status, head = await errlog_head(env)
    env.log.info("DR-10: ERRLOG_STATUS %#x, head %s", status, head)
    assert status & 0xFF, "no uncorrectable log entry after lookups of a planted double-bit error"
    assert head["uncorrectable"] == 1 and head["mem"] == node.mem and head["addr"] == node.addr, f"head entry {head}"
    want_syndrome = (await read_word(env, node.mem, node.addr, tag=0x703)).syndrome
    assert head["syndrome"] == want_syndrome, f"logged syndrome {head['syndrome']:#x}, MEM_READ gives {want_syndrome:#x}"

    # Repair and insert again
    repaired = await write_word(env, node.mem, node.addr, node.data, encode=True, tag=0x704)
    assert repaired.status == ST_OK
    completion = await env.command(route_add(vrf, FAMILY_IPV4, 24, sibling, index=13, tag=0x705))
    assert completion.status == ST_OK, f"insert after repair completed {completion.status_name}"
    await env.clocks(300)
    await traffic.stop()
    env.log.info("DR-10: %d keys through the planted node got LOOKUP_ERROR", errors)
    assert errors > 50, f"only {errors} keys met the planted node"
    assert keys_in(env, vrf, FAMILY_IPV4, sibling, 18, 0) > 50
    await finish(env)


# DR-13
@cocotb.test()
async def dr13_shared_result_word(dut):
    """Back-to-back ROUTE_MOD of routes that share one result word, under traffic."""
    env, loader = await setup(dut, seed=213)
    vrf = 2
    prefixes = [ipv4(10, 3, third, 0) for third in range(4)]
    await loader.run([ecmp_member(slot, 1 + slot) for slot in range(8)] + [ecmp_group(1, 0, 8)])
    await loader.routes([Route(vrf, FAMILY_IPV4, 24, prefix, KIND_NEXT_HOP, 1 + n) for n, prefix in enumerate(prefixes)])
    regions = [(vrf, FAMILY_IPV4, prefix, 24) for prefix in prefixes]
    traffic = Traffic(env, AimedKeys(env.rng, regions, vrfs=[vrf])).start()
    await env.clocks(100)
    for round_number in range(12):
        count = env.rng.choice([2, 2, 3, 4])
        chosen = env.rng.sample(prefixes, count)
        commands = []
        for position, prefix in enumerate(chosen):
            kind = KIND_ECMP if env.rng.random() < 0.25 else KIND_NEXT_HOP
            index = 1 if kind == KIND_ECMP else env.rng.randint(1, NEXT_HOPS)
            commands.append(route_mod(vrf, FAMILY_IPV4, 24, prefix, kind=kind, index=index, tag=0x800 + 8 * round_number + position))
        records = await send_all(env, commands)
        for record in records:
            assert record.completion.status == ST_OK, f"{record.command} completed {record.completion.status_name}"
        await env.clocks(env.rng.randint(0, 30))
    await env.clocks(200)
    await traffic.stop()
    crossing = keys_in(env, vrf, FAMILY_IPV4, ipv4(10, 3, 0, 0), 22)
    assert crossing > 500, f"only {crossing} keys read the shared result word"
    await finish(env)


# DR-16
@cocotb.test()
async def dr16_error_log(dut):
    """A hot corrected error must not hide a later uncorrectable one."""
    env, loader = await setup(dut, seed=216)
    vrf = 0
    hot, cold = 5, 9
    await loader.routes(
        [
            Route(vrf, FAMILY_IPV4, 16, ipv4(10, 5, 0, 0), KIND_NEXT_HOP, hot),
            Route(vrf, FAMILY_IPV4, 16, ipv4(10, 9, 0, 0), KIND_NEXT_HOP, cold),
            Route(vrf, FAMILY_IPV4, 16, ipv4(10, 7, 0, 0), KIND_NEXT_HOP, 7),
        ]
    )
    assert await env.csr_write(CSR_IRQ_ENABLE, 0x3) == 0
    assert int(dut.irq.value) == 0, "irq high before any error"

    # Single-bit error in the hot word
    hot_word = await read_word(env, MEM_NEXT_HOP, hot, tag=0x900)
    hot_planted = await write_word(env, MEM_NEXT_HOP, hot, flip_bits(hot_word.data, (4,)), hot_word.check, encode=False, tag=0x901)
    traffic = Traffic(env, AimedKeys(env.rng, [(vrf, FAMILY_IPV4, ipv4(10, 5, 0, 0), 16)])).start()
    await env.clocks(1_500)

    # Then a double-bit error elsewhere
    cold_word = await read_word(env, MEM_NEXT_HOP, cold, tag=0x902)
    planted = await write_word(
        env, MEM_NEXT_HOP, cold, flip_bits(cold_word.data, (1, 17)), cold_word.check, encode=False, tag=0x903
    )
    mix = AimedKeys(
        env.rng, [(vrf, FAMILY_IPV4, ipv4(10, 5, 0, 0), 16)] * 8 + [(vrf, FAMILY_IPV4, ipv4(10, 9, 0, 0), 16)]
    )
    traffic.make_key = mix
    await env.clocks(1_500)
    await traffic.stop()
    assert int(dut.irq.value) == 1, "irq low with corrected and uncorrectable errors enabled"

    corrected_keys = sum(
        1
        for record in env.sb.records
        if record.checked
        and record.number >= hot_planted.commit_point
        and record.result.next_hop == hot
        and record.result.status == RES_FORWARD
    )
    error_keys = sum(
        1
        for record in env.sb.records
        if record.checked and record.number >= planted.commit_point and record.result.status == RES_LOOKUP_ERROR
    )
    env.log.info("DR-16: %d keys corrected, %d keys with LOOKUP_ERROR", corrected_keys, error_keys)
    assert corrected_keys > 1000 and error_keys > 50

    # Counters and logs
    corrected_count = await env.csr_read(CSR_ECC_CORRECTED)
    uncorrectable_count = await env.csr_read(CSR_ECC_UNCORRECTABLE)
    assert corrected_count >= corrected_keys, f"ECC_CORRECTED {corrected_count}, {corrected_keys} keys read the word"
    assert uncorrectable_count >= error_keys, f"ECC_UNCORRECTABLE {uncorrectable_count}, {error_keys} keys met the word"
    irq_status = await env.csr_read(CSR_IRQ_STATUS)
    assert irq_status & 0x3 == 0x3, f"IRQ_STATUS {irq_status:#x}"
    status, head = await errlog_head(env)
    env.log.info("DR-16: ERRLOG_STATUS %#x, head %s", status, head)
    assert status & 0xFF == 1, f"{status & 0xFF} uncorrectable log entries, expected 1 (repeats merge)"
    assert (status >> 8) & 0xFF == 1, f"{(status >> 8) & 0xFF} corrected log entries, expected 1 (repeats merge)"
    assert not (status >> 16) & 3, f"log overflow flags set: ERRLOG_STATUS {status:#x}"
    assert (head["mem"], head["addr"], head["uncorrectable"]) == (MEM_NEXT_HOP, cold, 1), f"head {head}"
    assert head["repeat"] >= 1, "repeat count of the uncorrectable entry did not grow"
    expected_syndrome = secded.encode(flip_bits(cold_word.data, (1, 17)), 32) ^ cold_word.check
    assert head["syndrome"] == expected_syndrome, f"syndrome {head['syndrome']:#x}, expected {expected_syndrome:#x}"
    assert head["source"] == 0, f"source {head['source']} of an error found by keys"

    # Pop the uncorrectable entry, then the corrected one is the head
    assert await env.csr_write(CSR_ERRLOG_POP, 1) == 0
    status, head = await errlog_head(env)
    assert status & 0xFF == 0 and (status >> 8) & 0xFF == 1, f"ERRLOG_STATUS {status:#x} after one pop"
    assert (head["mem"], head["addr"], head["uncorrectable"]) == (MEM_NEXT_HOP, hot, 0), f"head {head}"
    assert head["repeat"] >= min(corrected_keys - 1, 0x7FFF), f"repeat count {head['repeat']} for {corrected_keys} hits"

    # Clear
    assert await env.csr_write(CSR_CONTROL, 1) == 0
    status = await env.csr_read(CSR_ERRLOG_STATUS)
    assert status == 0, f"ERRLOG_STATUS {status:#x} after ERRLOG_CLEAR"
    assert await env.csr_write(CSR_IRQ_STATUS, 0xF) == 0
    irq_status = await env.csr_read(CSR_IRQ_STATUS)
    await env.clocks(2)
    assert irq_status == 0 and int(dut.irq.value) == 0, f"IRQ_STATUS {irq_status:#x}, irq {dut.irq.value} after W1C"
    await loader.run([nh_write(hot, hot_word.data), nh_write(cold, cold_word.data)])
    await finish(env)


# MALFORMED COMMANDS
def malformed_commands(size):
    """Every kind of malformed or refused command of the specification, with a good one
    after each."""
    nh_depth = mem_depth(size, MEM_NEXT_HOP)
    good = route_add(0, FAMILY_IPV4, 16, ipv4(10, 4, 0, 0), index=4)
    cases = [
        Command(0x7F, payload=0x1234),
        Command(0x00),
        Command(0xFF, beats=3, frame_beats=3),
        malformed(good, beats=3),
        malformed(good, beats=1),
        malformed(good, frame_beats=1),
        malformed(good, frame_beats=3),
        malformed(sync(), frame_beats=2),
        malformed(mem_write(MEM_NEXT_HOP, 1, 0), frame_beats=4),
        route_add(0, FAMILY_IPV4, 33, ipv4(10, 4, 0, 0), index=4),
        route_add(0, FAMILY_IPV6, 129, 0x2001 << 112, index=4),
        route_raw(OP_ROUTE_ADD, 0, FAMILY_IPV4, 16, ipv4(10, 4, 0, 0), (2 << 16) | 4),
        route_raw(OP_ROUTE_MOD, 0, FAMILY_IPV4, 16, ipv4(10, 4, 0, 0), (3 << 16) | 4),
        nh_write(nh_depth, 0x55),
        ecmp_group(mem_depth(size, 13), 0, 1),
        ecmp_group_raw(2, 4097 << 16),
        ecmp_member(mem_depth(size, 14), 1),
        mem_read(15, 0),
        mem_read(42, 0),
        mem_read(63, 0),
        mem_read(MEM_NEXT_HOP, nh_depth),
        mem_write(24, 0, 0),
        mem_write(MEM_NEXT_HOP, nh_depth, 0),
        route_add(0, FAMILY_IPV4, 32, ipv4(10, 4, 4, 4), index=4),
        route_add(0, FAMILY_IPV6, 65, 0x2001 << 112, index=4),
        route_add(0, FAMILY_IPV6, 128, 0x2001 << 112, index=4),
    ]
    # ACL, counter and inject commands, refused and accepted
    node_depth = mem_depth(size, MEM_ACL_L2, ALL_UNITS)
    rows = mem_depth(size, MEM_ACL_LANE0, ALL_UNITS)
    cases += [
        acl_node(1, 0, 0),
        acl_node(2, node_depth, 0),
        acl_rule(0, rows, FAMILY_IPV4, 0),
        counter_read(MEM_NEXT_HOP, 0),
        counter_read(MEM_RULE_COUNTER, mem_depth(size, MEM_RULE_COUNTER, ALL_UNITS)),
        mem_inject(63, 0, 0),
        mem_inject(MEM_NEXT_HOP, nh_depth, 0),
        mem_inject(MEM_NEXT_HOP, 0, 32 + secded.check_bits(32)),
        mem_inject(MEM_NEXT_HOP, 0, 3, 3),
        malformed(acl_rule(0, 0, FAMILY_IPV4, 0), beats=4),
        malformed(counter_read(MEM_NH_COUNTER, 0), frame_beats=2),
        acl_root(63, 0, 0),
        acl_switch(63),
        counter_read(MEM_NH_COUNTER, 1),
        mem_inject(MEM_NEXT_HOP, nh_depth - 1, 5),
    ]
    return cases


@cocotb.test()
async def malformed_under_traffic(dut):
    """Malformed and refused commands between good ones, with keys flowing."""
    env, loader = await setup(dut, seed=220, units=ALL_UNITS)
    vrf = 0
    await loader.routes([Route(vrf, FAMILY_IPV4, 8, ipv4(10, 0, 0, 0), KIND_NEXT_HOP, 1)])
    assert await env.csr_write(CSR_IRQ_STATUS, 0xF) == 0
    traffic = Traffic(env, AimedKeys(env.rng, [(vrf, FAMILY_IPV4, ipv4(10, 0, 0, 0), 8)])).start()
    env.set_completion_backpressure(ready_random(env.rng, 0.7))
    cases = malformed_commands(env.size)
    commands = []
    for number, case in enumerate(cases):
        case.tag = 0xA00 + number
        commands.append(case)
        after = nh_write(1 + number % NEXT_HOPS, random_next_hop(env.rng), tag=0xB00 + number)
        commands.append(after)
    records = await send_all(env, commands, limit=200_000)
    bad = sum(1 for record in records if record.completion.status == ST_BAD_COMMAND)
    unsupported = sum(1 for record in records if record.completion.status == ST_UNSUPPORTED)
    env.log.info("malformed: %d BAD_COMMAND, %d UNSUPPORTED of %d cases", bad, unsupported, len(cases))
    assert not unsupported, f"{unsupported} commands completed UNSUPPORTED with every unit built"
    for record in records[1::2]:
        assert record.completion.status == ST_OK, f"good command after a bad one: {record.command} gave {record.completion.status_name}"
    irq_status = await env.csr_read(CSR_IRQ_STATUS)
    assert irq_status & 0x8, f"IRQ_STATUS {irq_status:#x} after BAD_COMMAND completions"
    env.set_completion_backpressure(None)
    await traffic.stop()
    await finish(env)


# SYNC
@cocotb.test()
async def sync_ordering(dut):
    """SYNC between writes: its commit point covers every earlier command."""
    env, loader = await setup(dut, seed=221)
    vrf = 0
    await loader.routes([Route(vrf, FAMILY_IPV4, 8, ipv4(10, 0, 0, 0), KIND_NEXT_HOP, 1)])
    traffic = Traffic(env, AimedKeys(env.rng, [(vrf, FAMILY_IPV4, ipv4(10, 0, 0, 0), 8)])).start()
    env.set_completion_backpressure(ready_random(env.rng, 0.6))
    for round_number in range(10):
        commands = []
        for position in range(env.rng.randint(0, 4)):
            second = env.rng.randint(0, 15)
            prefix = ipv4(10, second, 0, 0)
            if env.model.route_present(vrf, FAMILY_IPV4, 16, prefix) or any(
                c.opcode == OP_ROUTE_ADD and c.info.get("prefix") == prefix for c in commands
            ):
                commands.append(nh_write(env.rng.randint(1, NEXT_HOPS), random_next_hop(env.rng)))
            else:
                commands.append(route_add(vrf, FAMILY_IPV4, 16, prefix, index=env.rng.randint(1, NEXT_HOPS)))
        commands.append(sync())
        for position, command in enumerate(commands):
            command.tag = 0xC00 + 16 * round_number + position
        records = await send_all(env, commands)
        barrier = records[-1]
        assert barrier.completion.status == ST_OK
        for record in records[:-1]:
            assert record.completion_cycle <= barrier.completion_cycle
            if record.completion.status == ST_OK:
                assert record.completion.commit_point <= barrier.completion.commit_point, (
                    f"SYNC commit point {barrier.completion.commit_point} below {record.command}'s "
                    f"{record.completion.commit_point}"
                )
        assert barrier.completion.commit_point <= barrier.keys_at_completion
        await env.clocks(env.rng.randint(0, 50))
    env.set_completion_backpressure(None)
    await traffic.stop()
    await finish(env)


# PROFILE FIELDS
@cocotb.test()
async def profile_fields(dut):
    """PROFILE holds an ACL enable and table for each family, and resets to route_enable."""
    env, loader = await setup(dut, seed=222)
    for ingress_class in (0, 37, 63):
        value = await env.csr_read(CSR_PROFILE_BASE + 4 * ingress_class)
        assert value == PROFILE_RESET, f"PROFILE[{ingress_class}] reads {value:#x} after reset"
    value = 0xA5 << 24 | (0x2B << 18) | (1 << 17) | (0x15 << 11) | (1 << 10) | (1 << 9) | (1 << 8) | 0x42
    await env.set_profile(37, value)
    readback = await env.csr_read(CSR_PROFILE_BASE + 4 * 37)
    assert readback == value, f"PROFILE[37] reads {readback:#x}, written {value:#x}"
    await env.set_profile(37, PROFILE_RESET)
    await finish(env)


# PREFIX LENGTHS
@cocotb.test()
async def prefix_lengths(dut):
    """One prefix of every trie length for both families, each the sibling of the path to
    the next, so every length is the longest match of half its range. Then the host lengths,
    and the long-prefix lengths in batches that fit the long-prefix table."""
    env, loader = await setup(dut, seed=223, units=ALL_UNITS)
    vrf = 6
    routes = []
    regions = []
    anchors = {FAMILY_IPV4: ipv4(172, 20, 99, 77), FAMILY_IPV6: 0x2A00_1450_4001_0809_0000_0000_0000_200E}
    for family, top_length in ((FAMILY_IPV4, 31), (FAMILY_IPV6, 64)):
        width = 32 if family == FAMILY_IPV4 else 128
        anchor = anchors[family]
        # The default route sits alone in the next VRF, because the siblings cover this one.
        routes.append(Route(vrf + 1, family, 0, 0, KIND_NEXT_HOP, 1))
        regions.append((vrf + 1, family, 0, 0))
        for length in range(1, top_length + 1):
            prefix = (anchor >> (width - length)) << (width - length)
            sibling = prefix ^ (1 << (width - length))
            routes.append(Route(vrf, family, length, sibling, KIND_NEXT_HOP, 1 + (length + 17) % NEXT_HOPS))
            regions.append((vrf, family, sibling, length))
    await loader.routes(routes)
    maker = AimedKeys(env.rng, regions, vrfs=[vrf])
    traffic = Traffic(env, maker).start()
    await env.clocks(2_000)

    # Host lengths, then long-prefix lengths a table's worth at a time
    def sibling_route(family, length):
        width = 32 if family == FAMILY_IPV4 else 128
        prefix = (anchors[family] >> (width - length)) << (width - length)
        return Route(vrf, family, length, prefix ^ (1 << (width - length)), KIND_NEXT_HOP, 1 + (length + 17) % NEXT_HOPS)

    hosts = [sibling_route(FAMILY_IPV4, 32), sibling_route(FAMILY_IPV6, 128)]
    room = mem_depth(env.size, MEM_LP_ARRAY, ALL_UNITS)
    longs = [sibling_route(FAMILY_IPV6, length) for length in range(65, 128)]
    tag = 0xD00
    for start in range(0, len(longs), room):
        batch = (hosts if start == 0 else []) + longs[start : start + room]
        commands = [route.add(tag=tag + number) for number, route in enumerate(batch)]
        tag += len(commands)
        records = await send_all(env, commands)
        assert all(record.completion.status == ST_OK for record in records), [r.completion.status_name for r in records]
        maker.regions = regions + [(route.vrf, route.family, route.prefix, route.length) for route in hosts + batch]
        await env.clocks(1_500)
        deletes = [route_del(vrf, route.family, route.length, route.prefix, tag=tag + n) for n, route in enumerate(longs[start : start + room])]
        tag += len(deletes)
        records = await send_all(env, deletes)
        assert all(record.completion.status == ST_OK for record in records), [r.completion.status_name for r in records]
    await traffic.stop()

    matched = {}
    for record in env.sb.records:
        if record.checked and record.result.status == RES_FORWARD:
            key = (record.key.family, record.result.match_len)
            matched[key] = matched.get(key, 0) + 1
    missing = [(family, length) for family, top in ((FAMILY_IPV4, 32), (FAMILY_IPV6, 128)) for length in range(top + 1) if (family, length) not in matched]
    env.log.info("prefix lengths: %d family and length pairs matched, missing %s", len(matched), missing)
    assert not missing, f"no key matched these (family, length) pairs: {missing}"
    await finish(env)
