"""cocotb tests of the route update engine against an emulated fabric and a route model."""

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

from route_env import (
    FAMILY_IPV4, FAMILY_IPV6, MEM_ROUTE_RESULT, MEM_TRIE_L1, OP_ROUTE_ADD, OP_ROUTE_DEL,
    OP_ROUTE_MOD, ST_BAD_COMMAND, ST_ECC_ERROR, ST_EXISTS, ST_NOT_FOUND, ST_OK,
    ST_OUT_OF_MEMORY, STATUS_NAME, Engine, Fabric, RouteModel, check_blocks,
    decode_node, enumerate_table, lookup_table, new_rng, random_route, trie_address, popcount,
    mask,
)

CONTEXTS = [(FAMILY_IPV4, 0), (FAMILY_IPV4, 7), (FAMILY_IPV6, 0), (FAMILY_IPV6, 7)]
NEXT_HOP_DEPTH = 1024  # small build
GROUP_DEPTH = 128


def result_valid(result):
    kind, index = result >> 16, result & 0xFFFF
    return (kind == 0 and index < NEXT_HOP_DEPTH) or (kind == 1 and index < GROUP_DEPTH)


async def start(dut, seed, **fabric_options):
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
    rng = new_rng(seed)
    fabric = Fabric(dut, rng, **fabric_options)
    cocotb.start_soon(fabric.run())
    engine = Engine(dut, fabric)
    await engine.reset()
    return rng, fabric, engine, RouteModel()


def expected_status(model, opcode, family, vrf, length, prefix, result):
    if (family == FAMILY_IPV4 and length > 32) or (family == FAMILY_IPV6 and length > 128):
        return ST_BAD_COMMAND
    if opcode != OP_ROUTE_DEL and not result_valid(result):
        return ST_BAD_COMMAND
    present = model.key(family, length, prefix) in model.table(family, vrf)
    if opcode == OP_ROUTE_ADD:
        return ST_EXISTS if present else ST_OK
    return ST_OK if present else ST_NOT_FOUND


def apply(model, opcode, family, vrf, length, prefix, result):
    table = model.table(family, vrf)
    key = model.key(family, length, prefix)
    if opcode == OP_ROUTE_DEL:
        del table[key]
    else:
        table[key] = result


def check_image(fabric, model, rng, samples=40):
    """Compare the reachable table with the model, then longest matches, then block use."""
    blocks = []
    for family, vrf in CONTEXTS:
        routes, used, problems = enumerate_table(fabric.memory, family, vrf)
        assert not problems, problems
        expected = model.table(family, vrf)
        assert routes == expected, (
            f"family {family} vrf {vrf}: missing {set(expected.items()) - set(routes.items())}"
            f" extra {set(routes.items()) - set(expected.items())}")
        blocks += used
        width = 32 if family == FAMILY_IPV4 else 128
        addresses = [random_route(rng, family, 0) for _ in range(samples)]
        for length, bits in expected:
            if length:
                low = rng.getrandbits(128 - length)
                addresses.append(((bits << (128 - length)) | low) >> (128 - width))
        for address in addresses:
            addr128 = trie_address(family, address)
            assert lookup_table(fabric.memory, family, vrf, addr128) == \
                model.lookup(family, vrf, addr128), f"lookup {address:x} family {family}"
    problems = check_blocks(blocks)
    assert not problems, problems


async def run_command(engine, model, opcode, family, vrf, length, prefix, result,
                      allow_oom=False):
    expected = expected_status(model, opcode, family, vrf, length, prefix, result)
    status = await engine.command(opcode, family, vrf, length, prefix, result)
    if allow_oom and opcode == OP_ROUTE_ADD and expected == ST_OK and \
            status == ST_OUT_OF_MEMORY:
        writes = [a for a in engine.command_accesses() if a[2]]
        assert not writes, f"out of memory after writes {writes}"
        return status
    assert status == expected, (
        f"op {opcode} family {family} vrf {vrf} /{length} {prefix:x}: "
        f"got {STATUS_NAME[status]}, expected {STATUS_NAME[expected]}")
    if status == ST_OK:
        apply(model, opcode, family, vrf, length, prefix, result)
    return status


def random_command(rng, model, deep_ipv6=True):
    family = FAMILY_IPV4 if rng.random() < 0.6 else FAMILY_IPV6
    vrf = rng.choice([0, 0, 7])
    roll = rng.random()
    table = model.table(family, vrf)
    if table and roll < 0.45:
        length, bits = rng.choice(sorted(table))
        width = 32 if family == FAMILY_IPV4 else 128
        prefix = (bits << (width - length)) if length else 0
        opcode = OP_ROUTE_DEL if roll < 0.3 else OP_ROUTE_MOD
    else:
        opcode = OP_ROUTE_ADD
        if family == FAMILY_IPV4:
            length = rng.choice([8, 12, 16, 18, 20, 21, 22, 23, 24, 24, 24, 26, 28, 31])
        else:
            length = rng.choice([20, 29, 32, 36, 40, 44, 48, 48] +
                                ([56, 64] if deep_ipv6 else []))
        prefix = random_route(rng, family, length)
    if rng.random() < 0.02:
        length = 0
    kind = rng.randrange(2)
    result = (kind << 16) | rng.randrange(GROUP_DEPTH if kind else NEXT_HOP_DEPTH)
    return opcode, family, vrf, length, prefix, result


@cocotb.test()
async def test_default_route(dut):
    """Add, modify and delete the /0 route of both families, with the wrong-state statuses."""
    rng, fabric, engine, model = await start(dut, 1)
    for family in (FAMILY_IPV4, FAMILY_IPV6):
        for opcode, result in [(OP_ROUTE_DEL, 0), (OP_ROUTE_MOD, 5), (OP_ROUTE_ADD, 0x10003),
                               (OP_ROUTE_ADD, 4), (OP_ROUTE_MOD, 0x00009), (OP_ROUTE_DEL, 0),
                               (OP_ROUTE_DEL, 0), (OP_ROUTE_ADD, 0x0000A)]:
            await run_command(engine, model, opcode, family, 7, 0, rng.getrandbits(32), result)
            check_image(fabric, model, rng, samples=8)
    # checks before the walk
    for family, length, result, status in [
            (FAMILY_IPV4, 33, 1, ST_BAD_COMMAND), (FAMILY_IPV6, 129, 1, ST_BAD_COMMAND),
            (FAMILY_IPV4, 24, 0x20001, ST_BAD_COMMAND), (FAMILY_IPV4, 32, 0x20001, ST_BAD_COMMAND),
            (FAMILY_IPV6, 65, 0x30001, ST_BAD_COMMAND), (FAMILY_IPV6, 128, 0x20001, ST_BAD_COMMAND),
            (FAMILY_IPV4, 24, NEXT_HOP_DEPTH, ST_BAD_COMMAND),
            (FAMILY_IPV4, 32, 0x0FFFF, ST_BAD_COMMAND),
            (FAMILY_IPV6, 65, 0x10000 | GROUP_DEPTH, ST_BAD_COMMAND),
            (FAMILY_IPV6, 128, 0x1FFFF, ST_BAD_COMMAND)]:
        got = await engine.command(OP_ROUTE_ADD, family, 0, length, 0x0A000000, result)
        assert got == status, f"/{length}: {STATUS_NAME[got]}"
        assert not engine.command_accesses(), "a rejected command reached the tables"
    got = await engine.command(OP_ROUTE_DEL, FAMILY_IPV4, 0, 24, 0x0A000000, 0x30000)
    assert got == ST_NOT_FOUND, "a delete must ignore the result kind"
    got = await engine.command(OP_ROUTE_DEL, FAMILY_IPV4, 0, 24, 0x0A000000, 0x1FFFF)
    assert got == ST_NOT_FOUND, "a delete must ignore the result index"

    # The last next hop and the last group are accepted
    for result in (NEXT_HOP_DEPTH - 1, 0x10000 | (GROUP_DEPTH - 1)):
        for length in (24, 32):
            await run_command(engine, model, OP_ROUTE_ADD, FAMILY_IPV4, 0, length, 0x0A000000,
                              result)
            await run_command(engine, model, OP_ROUTE_DEL, FAMILY_IPV4, 0, length, 0x0A000000,
                              0)
        await run_command(engine, model, OP_ROUTE_ADD, FAMILY_IPV6, 0, 65, 1 << 127, result)
        await run_command(engine, model, OP_ROUTE_DEL, FAMILY_IPV6, 0, 65, 1 << 127, 0)
    check_image(fabric, model, rng, samples=8)
    assert not fabric.errors, fabric.errors


@cocotb.test()
async def test_random_mixed(dut):
    """Random adds, deletes and modifies under random bubbles and backpressure, then delete
    everything and check the allocators' free counts."""
    rng, fabric, engine, model = await start(dut, 2, extra_bubble=0.05, ready_prob=0.7)
    initial = engine.free_words()
    statuses = {}
    for _ in range(260):
        command = random_command(rng, model)
        status = await run_command(engine, model, *command, allow_oom=True)
        statuses[STATUS_NAME[status]] = statuses.get(STATUS_NAME[status], 0) + 1
        check_image(fabric, model, rng, samples=6)
    dut._log.info("statuses %s", statuses)
    assert statuses.get("OK", 0) > 150
    for family, vrf in CONTEXTS:
        width = 32 if family == FAMILY_IPV4 else 128
        for length, bits in sorted(model.table(family, vrf), reverse=True):
            prefix = (bits << (width - length)) if length else 0
            await run_command(engine, model, OP_ROUTE_DEL, family, vrf, length, prefix, 0)
    check_image(fabric, model, rng, samples=4)
    await engine.settle()
    assert engine.free_words() == initial, f"{engine.free_words()} != {initial}"
    assert not fabric.errors, fabric.errors


@cocotb.test()
async def test_update_rate(dut):
    """Clocks per update in a mixed workload with a bubble every 8 clocks."""
    rng, fabric, engine, model = await start(dut, 3)
    for _ in range(60):
        opcode, family, vrf, length, prefix, result = random_command(rng, model, False)
        if opcode == OP_ROUTE_ADD:
            await run_command(engine, model, opcode, family, vrf, length, prefix, result,
                              allow_oom=True)
    engine.done_cycles.clear()
    engine.busy_cycles.clear()
    for _ in range(150):
        command = random_command(rng, model, False)
        await run_command(engine, model, *command, allow_oom=True)
    check_image(fabric, model, rng)
    average = sum(engine.busy_cycles) / len(engine.busy_cycles)
    average_done = sum(engine.done_cycles) / len(engine.done_cycles)
    dut._log.info("clocks per update: %.0f to ready, %.0f to done, worst %d",
                  average, average_done, max(engine.busy_cycles))
    assert average <= 1600, f"average {average:.0f} clocks per update"


@cocotb.test()
async def test_cascade_and_cover(dut):
    """Deep routes, covering prefixes over longer ones, and deletes that empty nodes."""
    rng, fabric, engine, model = await start(dut, 4, extra_bubble=0.02)
    initial = engine.free_words()
    base = 0x20010DB8_12345678_9ABCDEF0_00000000
    deep = [(64, base), (64, base ^ (1 << 64)), (63, base), (58, base), (40, base)]
    for length, prefix in deep:
        await run_command(engine, model, OP_ROUTE_ADD, FAMILY_IPV6, 0, length, prefix, length)
        check_image(fabric, model, rng, samples=4)
    # an 11-level walk, one result read and the commit
    await run_command(engine, model, OP_ROUTE_MOD, FAMILY_IPV6, 0, 64, base, 99)
    dut._log.info("modify of a /64 (11-level walk): %d clocks", engine.done_cycles[-1])
    assert engine.done_cycles[-1] <= 11 * 16 + 40, "walk slower than a bubble per level"
    covering = [(36, base), (30, base), (12, base), (1, base), (6, base)]
    for length, prefix in covering:
        await run_command(engine, model, OP_ROUTE_ADD, FAMILY_IPV6, 0, length, prefix, length)
        check_image(fabric, model, rng, samples=4)
    for length, prefix in [(64, base), (64, base ^ (1 << 64)), (63, base), (58, base)]:
        await run_command(engine, model, OP_ROUTE_DEL, FAMILY_IPV6, 0, length, prefix, 0)
        check_image(fabric, model, rng, samples=4)
    # A /24 chain in IPv4 whose delete empties levels 4 to 2
    for length, prefix in [(24, 0x0A010200), (23, 0x0A010200), (8, 0x0A000000)]:
        await run_command(engine, model, OP_ROUTE_ADD, FAMILY_IPV4, 7, length, prefix, 3)
    for length, prefix in [(8, 0x0A000000), (24, 0x0A010200), (23, 0x0A010200)]:
        await run_command(engine, model, OP_ROUTE_DEL, FAMILY_IPV4, 7, length, prefix, 0)
        check_image(fabric, model, rng, samples=4)
    for length, prefix in covering + [(40, base)]:
        await run_command(engine, model, OP_ROUTE_DEL, FAMILY_IPV6, 0, length, prefix, 0)
        check_image(fabric, model, rng, samples=4)
    assert not model.table(FAMILY_IPV6, 0)
    root = decode_node(fabric.memory[MEM_TRIE_L1].get(1 << 8, 0))
    assert root["int"] == 0 and root["ext"] == 0, "root keeps bits after every delete"
    await engine.settle()
    assert engine.free_words() == initial, f"{engine.free_words()} != {initial}"


@cocotb.test()
async def test_out_of_memory(dut):
    """Fill until inserts fail, check nothing was written, then delete everything."""
    rng, fabric, engine, model = await start(dut, 5)
    initial = engine.free_words()
    failures = 0
    added = 0
    while failures < 12 and added < 400:
        family = FAMILY_IPV6 if rng.random() < 0.5 else FAMILY_IPV4
        length = rng.choice([44, 48, 52, 64]) if family == FAMILY_IPV6 else \
            rng.choice([20, 24, 28, 30])
        prefix = random_route(rng, family, length)
        routes_before = {c: dict(model.table(*c)) for c in CONTEXTS}
        status = await run_command(engine, model, OP_ROUTE_ADD, family, 0, length, prefix,
                                   added, allow_oom=True)
        if status == ST_OUT_OF_MEMORY:
            failures += 1
            check_image(fabric, model, rng, samples=4)
            assert routes_before == {c: dict(model.table(*c)) for c in CONTEXTS}
        else:
            added += 1
    assert failures, "the table never filled"
    dut._log.info("%d routes added before %d failed inserts, free %s", added, failures,
                  engine.free_words())
    check_image(fabric, model, rng)
    for family, vrf in CONTEXTS:
        width = 32 if family == FAMILY_IPV4 else 128
        for length, bits in sorted(model.table(family, vrf)):
            prefix = (bits << (width - length)) if length else 0
            await run_command(engine, model, OP_ROUTE_DEL, family, vrf, length, prefix, 0)
    check_image(fabric, model, rng, samples=4)
    await engine.settle()
    assert engine.free_words() == initial, f"{engine.free_words()} != {initial}"


@cocotb.test()
async def test_ecc_errors(dut):
    """Double-bit errors in a sibling node, on the walk and in a result word abort commands
    with the table unchanged."""
    rng, fabric, engine, model = await start(dut, 6)
    prefixes = [0x0A000000, 0x0A100000, 0x0A200000, 0x0A300000]
    for prefix in prefixes:
        await run_command(engine, model, OP_ROUTE_ADD, FAMILY_IPV4, 0, 16, prefix, 9)
    await engine.settle()
    before = engine.free_words()
    root = decode_node(fabric.memory[MEM_TRIE_L1][0])
    level2 = decode_node(fabric.memory[1][root["child"]])
    assert popcount(level2["ext"]) == 4, "the /16 routes must share one child block"

    # sibling node in the child block that the insert copies
    sibling = (2, level2["child"] + 1)
    fabric.uncorr.add(sibling)
    status = await engine.command(OP_ROUTE_ADD, FAMILY_IPV4, 0, 16, 0x0A400000, 9)
    assert status == ST_ECC_ERROR, STATUS_NAME[status]
    check_image(fabric, model, rng)
    # a command's writes reach fresh blocks only
    for _, _, write, commit, mem, addr, *_ in engine.command_accesses():
        assert not commit, "an aborted command committed"
    await engine.settle()
    assert engine.free_words() == before, f"{engine.free_words()} != {before}"
    fabric.uncorr.discard(sibling)

    # node on the walk path
    fabric.uncorr.add((1, root["child"]))
    status = await engine.command(OP_ROUTE_ADD, FAMILY_IPV4, 0, 20, 0x0A010000, 9)
    assert status == ST_ECC_ERROR, STATUS_NAME[status]
    assert not [a for a in engine.command_accesses() if a[2]], "walk abort wrote"
    fabric.uncorr.discard((1, root["child"]))

    # result word read by a modify
    node = decode_node(fabric.memory[2][level2["child"]])
    result_word = (MEM_ROUTE_RESULT, node["result"])
    fabric.uncorr.add(result_word)
    status = await engine.command(OP_ROUTE_MOD, FAMILY_IPV4, 0, 16, 0x0A000000, 11)
    assert status == ST_ECC_ERROR, STATUS_NAME[status]
    assert not [a for a in engine.command_accesses() if a[2]], "modify abort wrote"
    fabric.uncorr.discard(result_word)
    check_image(fabric, model, rng)

    # the same commands pass once the words are clean
    await run_command(engine, model, OP_ROUTE_ADD, FAMILY_IPV4, 0, 16, 0x0A400000, 9)
    await run_command(engine, model, OP_ROUTE_MOD, FAMILY_IPV4, 0, 16, 0x0A000000, 11)
    check_image(fabric, model, rng)
    assert not fabric.errors, fabric.errors


@cocotb.test()
async def test_wide_copy(dut):
    """Grow the root's child block to 64 words and time the widest insert and delete. Bubbles
    come every clock while the table fills and empties, and every 8 clocks for the timing."""
    rng, fabric, engine, model = await start(dut, 7, extra_bubble=1.0)
    initial = engine.free_words()
    prefixes = [top << 26 for top in range(64)]
    rng.shuffle(prefixes)
    for prefix in prefixes[:-1]:
        await run_command(engine, model, OP_ROUTE_ADD, FAMILY_IPV4, 0, 12, prefix, 1)
    await engine.settle()
    fabric.extra_bubble = 0.0
    await run_command(engine, model, OP_ROUTE_ADD, FAMILY_IPV4, 0, 12, prefixes[-1], 1)
    widest_insert = engine.done_cycles[-1]
    root = decode_node(fabric.memory[MEM_TRIE_L1][0])
    assert root["ext"] == mask(64), "every top chunk must have a child"
    check_image(fabric, model, rng)
    await run_command(engine, model, OP_ROUTE_DEL, FAMILY_IPV4, 0, 12, prefixes[0], 0)
    widest_delete = engine.done_cycles[-1]
    dut._log.info("insert into 63 children: %d clocks, delete from 64: %d clocks",
                  widest_insert, widest_delete)
    assert widest_insert <= 1400, f"widest insert took {widest_insert} clocks"
    fabric.extra_bubble = 1.0
    for prefix in prefixes[1:]:
        await run_command(engine, model, OP_ROUTE_DEL, FAMILY_IPV4, 0, 12, prefix, 0)
    check_image(fabric, model, rng)
    await engine.settle()
    assert engine.free_words() == initial, f"{engine.free_words()} != {initial}"


@cocotb.test()
async def test_reset_mid_command(dut):
    """Reset while a copy is in flight, then run a command in the first cycle after init."""
    rng, fabric, engine, model = await start(dut, 8)
    for top in range(20):
        await run_command(engine, model, OP_ROUTE_ADD, FAMILY_IPV4, 0, 12, top << 26, 2)
    dut.host_route_cmd.value = 0
    cocotb.start_soon(engine.command(OP_ROUTE_ADD, FAMILY_IPV4, 0, 12, 40 << 26, 2))
    for _ in range(rng.randrange(60, 160)):
        await FallingEdge(dut.clk)
    assert int(dut.update_intake_pending.value), "the command finished before the reset"
    dut.rst_n.value = 0
    await FallingEdge(dut.clk)
    assert not int(dut.route_host_cmd_ready.value), "command port ready in reset"
    assert not int(dut.route_fabric_req_valid.value), "request valid in reset"
    assert not int(dut.route_host_done_valid.value), "done pulse in reset"
    fabric.clear()
    model.tables.clear()
    dut.host_route_cmd_valid.value = 0
    dut.fabric_init_done.value = 0
    await engine.reset()
    initial = engine.free_words()
    # first cycle after init
    await run_command(engine, model, OP_ROUTE_ADD, FAMILY_IPV4, 0, 24, 0x0A010200, 4)
    await run_command(engine, model, OP_ROUTE_ADD, FAMILY_IPV6, 7, 48, 0x20010DB8 << 96, 5)
    check_image(fabric, model, rng)
    await run_command(engine, model, OP_ROUTE_DEL, FAMILY_IPV4, 0, 24, 0x0A010200, 0)
    await run_command(engine, model, OP_ROUTE_DEL, FAMILY_IPV6, 7, 48, 0x20010DB8 << 96, 0)
    await engine.settle()
    assert engine.free_words() == initial, f"{engine.free_words()} != {initial}"
    assert not fabric.errors, fabric.errors


@cocotb.test()
async def test_delete_at_exhaustion(dut):
    """Fill the level-2 bank with three-child blocks until inserts fail, then delete every
    route. Each delete needs a smaller block in the full bank, which only the delete reserve
    and its refill can give."""
    rng, fabric, engine, model = await start(dut, 9)
    initial = engine.free_words()
    tops = [0x0A0, 0x140, 0x1E0, 0x2F0]
    failures = 0
    for vrf in range(40):
        for top in tops[:3]:
            status = await run_command(engine, model, OP_ROUTE_ADD, FAMILY_IPV4, vrf, 12,
                                       top << 20, vrf, allow_oom=True)
            failures += status == ST_OUT_OF_MEMORY
    for vrf in range(8):
        status = await run_command(engine, model, OP_ROUTE_ADD, FAMILY_IPV4, vrf, 12,
                                   tops[3] << 20, vrf, allow_oom=True)
        failures += status == ST_OUT_OF_MEMORY
    full = engine.free_words()
    dut._log.info("%d failed inserts, free when full %s", failures, full)
    assert failures and full[0] < 4, "the level-2 bank did not fill"
    routes = [(vrf, key) for (family, vrf), table in model.tables.items() for key in table]
    rng.shuffle(routes)
    for vrf, (length, bits) in routes:
        await run_command(engine, model, OP_ROUTE_DEL, FAMILY_IPV4, vrf, length,
                          bits << (32 - length), 0)
    for vrf in range(40):
        assert not model.table(FAMILY_IPV4, vrf)
        assert not enumerate_table(fabric.memory, FAMILY_IPV4, vrf)[0]
    await engine.settle()
    assert engine.free_words() == initial, f"{engine.free_words()} != {initial}"
