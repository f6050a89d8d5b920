"""cocotb tests of the host table and long-prefix updates of the route engine, against the
specification's model of both tables and an emulated fabric."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

from uaru_model.route_tables import (
    OP_ROUTE_ADD, OP_ROUTE_DEL, OP_ROUTE_MOD, ST_ECC_ERROR, ST_EXISTS, ST_NOT_FOUND, ST_OK,
    ST_TABLE_FULL, SLOTS, WAYS, HostTable, LongPrefixTable,
)
from route_env import (
    FAMILY_IPV4, FAMILY_IPV6, MEM_HOST_SLOT0, MEM_LP_ARRAY, MEM_LP_GOLDEN, STATUS_NAME, Engine,
    Fabric, mask,
)

# Sizes of the UARU_SIZE_SMALL build
HOST_BUCKETS = 64
LP_ENTRIES = 16
NEXT_HOP_DEPTH = 1024
MOVE_LIMIT_DEFAULT = 8
BUDGET_DEFAULT = 64


# WORD FORMATS
def encode_slot(entry):
    if entry is None:
        return 0
    family, vrf, addr, result = entry
    return (1 << 155) | (family << 154) | (vrf << 146) | (result << 128) | addr


def decode_slot(word):
    if not (word >> 155) & 1:
        assert word == 0, f"invalid slot with stale bits {word:x}"
        return None
    return ((word >> 154) & 1, (word >> 146) & 0xFF, word & mask(128), (word >> 128) & mask(18))


def encode_lp(entry):
    if entry is None:
        return 0
    vrf, length, prefix, result = entry
    return (1 << 162) | (vrf << 154) | (length << 146) | (result << 128) | prefix


def slot_mem(way, slot):
    return MEM_HOST_SLOT0 + SLOTS * way + slot


# ENVIRONMENT
class Bench:
    def __init__(self, dut, seed, host_buckets=HOST_BUCKETS, lp_entries=LP_ENTRIES,
                 **fabric_options):
        self.dut = dut
        self.rng = random.Random(seed)
        self.fabric = Fabric(dut, self.rng, **fabric_options)
        self.engine = Engine(dut, self.fabric)
        self.host = HostTable(host_buckets)
        self.lp = LongPrefixTable(lp_entries)
        self.move_limit = MOVE_LIMIT_DEFAULT
        self.budget = BUDGET_DEFAULT
        self.moves = 0
        self.routes_added = 0  # by commands, planted routes not counted
        self.host_clocks = []

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
        self.set_csrs(MOVE_LIMIT_DEFAULT, BUDGET_DEFAULT)
        cocotb.start_soon(self.fabric.run())
        await self.engine.reset()

    def set_csrs(self, move_limit, budget):
        self.move_limit = move_limit
        self.budget = budget
        self.dut.csr_route_move_limit.value = move_limit
        self.dut.csr_route_bucket_budget.value = budget

    # host table image as stored in the emulated slot memories
    def host_image(self):
        slots = [[[None] * SLOTS for _ in range(self.host.buckets)] for _ in range(WAYS)]
        for way in range(WAYS):
            for slot in range(SLOTS):
                for bucket, word in self.fabric.memory[slot_mem(way, slot)].items():
                    slots[way][bucket][slot] = decode_slot(word)
        return slots

    def plant(self, way, bucket, slot, entry):
        """Backdoor write of one slot, in the model and in the emulated memory."""
        self.host.slots[way][bucket][slot] = entry
        self.fabric.memory[slot_mem(way, slot)][bucket] = encode_slot(entry)

    def check_image(self):
        image = self.host_image()
        for way in range(WAYS):
            for bucket in range(self.host.buckets):
                assert image[way][bucket] == self.host.slots[way][bucket], (
                    f"way {way} bucket {bucket}: stored {image[way][bucket]}, "
                    f"model {self.host.slots[way][bucket]}")
        routes = self.host.routes()
        assert all(len(places) == 1 for places in routes.values()), "a route in two slots"
        assert int(self.dut.route_csr_host_routes.value) == self.routes_added & mask(32), \
            "HOST_ROUTES"
        assert int(self.dut.route_csr_cuckoo_moves.value) == self.moves, "CUCKOO_MOVES"

    async def host_command(self, opcode, family, vrf, addr, result=0, bad=()):
        """Run one host command and check status, image, writes and findability."""
        before = self.host.copy()
        status, writes, moves, _ = self.host.command(opcode, family, vrf, addr, result,
                                                     self.move_limit, self.budget, bad)
        length = 32 if family == FAMILY_IPV4 else 128
        got = await self.engine.command(opcode, family, vrf, length, addr, result)
        self.host_clocks.append(self.engine.busy_cycles[-1])
        assert got == status, (
            f"op {opcode} {family}/{vrf}/{addr:x}: got {STATUS_NAME[got]}, "
            f"model {STATUS_NAME[status]}")
        self.moves += moves
        if status == ST_OK and opcode != OP_ROUTE_MOD:
            self.routes_added += 1 if opcode == OP_ROUTE_ADD else -1
        performed = [(a[4], a[5], a[7], a[3]) for a in self.engine.command_accesses() if a[2]]
        expected = [(slot_mem(way, slot), bucket, encode_slot(entry), int(commit))
                    for way, bucket, slot, entry, commit in writes]
        assert performed == expected, f"writes {performed} expected {expected}"
        check_findable(before, writes, (family, vrf, addr), opcode, result)
        self.check_image()
        return status

    async def lp_command(self, opcode, vrf, length, prefix, result=0):
        status = self.lp.command(opcode, vrf, length, prefix, result)
        got = await self.engine.command(opcode, FAMILY_IPV6, vrf, length, prefix, result)
        assert got == status, (
            f"op {opcode} /{length} {prefix:x}: got {STATUS_NAME[got]}, model "
            f"{STATUS_NAME[status]}")
        writes = [a for a in self.engine.command_accesses() if a[2]]
        if status == ST_OK:
            assert [(a[4], a[3]) for a in writes] == [(MEM_LP_GOLDEN, 0), (MEM_LP_ARRAY, 1)], \
                f"long-prefix writes {writes}"
            assert writes[0][5] == writes[1][5] and writes[0][7] == writes[1][7]
        else:
            assert not writes, f"{STATUS_NAME[status]} wrote {writes}"
        self.check_lp()
        return status

    def check_lp(self):
        for index, entry in enumerate(self.lp.entries):
            for mem in (MEM_LP_GOLDEN, MEM_LP_ARRAY):
                word = self.fabric.memory[mem].get(index, 0)
                assert word == encode_lp(entry), f"entry {index} of memory {mem}: {word:x}"
        used = sum(entry is not None for entry in self.lp.entries)
        assert int(self.dut.route_csr_lp_routes.value) == used, "LP_ROUTES"


def check_findable(before, writes, key, opcode, result):
    """Replay the writes one by one: every other route stays findable with its own result, and
    the command's route changes only at the commit."""
    table = before.copy()
    old = before.lookup(*key)
    for way, bucket, slot, entry, commit in writes:
        table.slots[way][bucket][slot] = entry
        for route, places in before.routes().items():
            if route == key:
                continue
            assert table.lookup(*route) == {places[0][3]}, f"route {route} lost at a move"
        if not commit:
            assert table.lookup(*key) == old, "the command's route changed before its commit"
    if writes and writes[-1][4]:
        new = set() if opcode == OP_ROUTE_DEL else {result}
        assert table.lookup(*key) == new


# KEYS WITH CHOSEN BUCKETS
class KeyPool:
    """IPv4 keys in VRF 0 sorted by their bucket pair, for crafted tables."""

    def __init__(self, table, rng, count=300_000):
        self.by_pair = {}
        for _ in range(count):
            addr = rng.getrandbits(32)
            pair = table.hash(FAMILY_IPV4, 0, addr)
            self.by_pair.setdefault(pair, []).append(addr)

    def take(self, bucket0, bucket1):
        addrs = self.by_pair.get((bucket0, bucket1))
        assert addrs, f"no key for buckets {bucket0}, {bucket1}"
        return addrs.pop()


def plant_chain(bench, pool, length, rng):
    """Fill the key's buckets so that the only free slot is a chain of the given number of moves
    away: way 0 of the key holds entries whose other bucket starts the chain, and way 1 of the key
    holds entries that lead back to way 0."""
    while True:
        key0, key1 = rng.randrange(HOST_BUCKETS), rng.randrange(HOST_BUCKETS)
        if pool.by_pair.get((key0, key1)):
            break
    key = pool.take(key0, key1)
    used = {0: {key0}, 1: {key1}}
    chain = []
    for step in range(length):
        way = 1 - step % 2
        bucket = rng.choice([b for b in range(HOST_BUCKETS) if b not in used[way]])
        used[way].add(bucket)
        chain.append((way, bucket))
    nodes = [(0, key0)] + chain
    for (way, bucket), (next_way, next_bucket) in zip(nodes, nodes[1:]):
        for slot in range(SLOTS):
            pair = (bucket, next_bucket) if way == 0 else (next_bucket, bucket)
            bench.plant(way, bucket, slot, (FAMILY_IPV4, 0, pool.take(*pair), rng.getrandbits(16)))
    for slot in range(SLOTS):
        bench.plant(1, key1, slot, (FAMILY_IPV4, 0, pool.take(key0, key1), rng.getrandbits(16)))
    return key, nodes


def clear_host(bench):
    for way in range(WAYS):
        for bucket in range(HOST_BUCKETS):
            for slot in range(SLOTS):
                bench.plant(way, bucket, slot, None)


async def setup(dut, seed, **fabric_options):
    bench = Bench(dut, seed, **fabric_options)
    await bench.start()
    return bench


def random_host_key(rng):
    if rng.random() < 0.6:
        return FAMILY_IPV4, rng.choice([0, 0, 3]), rng.getrandbits(32)
    return FAMILY_IPV6, rng.choice([0, 5]), (0x20010DB8 << 96) | rng.getrandbits(96)


# TESTS
@cocotb.test()
async def test_fill_to_failure(dut):
    """Insert random host routes until the first TABLE_FULL, under random bubbles and request
    backpressure, then delete and modify some and empty the table."""
    bench = await setup(dut, 31, extra_bubble=0.03, ready_prob=0.8)
    rng = bench.rng
    inserted = 0
    status = ST_OK
    while status != ST_TABLE_FULL:
        family, vrf, addr = random_host_key(rng)
        status = await bench.host_command(OP_ROUTE_ADD, family, vrf, addr, rng.randrange(NEXT_HOP_DEPTH))
        inserted += status == ST_OK
    capacity = WAYS * HOST_BUCKETS * SLOTS
    dut._log.info("first TABLE_FULL at %d routes of %d slots, load %.3f, %d moves, "
                  "%.0f clocks per insert on average, worst %d", inserted, capacity,
                  inserted / capacity, bench.moves, sum(bench.host_clocks) / len(bench.host_clocks),
                  max(bench.host_clocks))
    assert inserted / capacity > 0.85, f"load {inserted / capacity:.3f} at the first failure"
    routes = sorted(bench.host.routes())
    for route in rng.sample(routes, 40):
        await bench.host_command(OP_ROUTE_MOD, *route, rng.randrange(NEXT_HOP_DEPTH))
    rng.shuffle(routes)
    for route in routes:
        await bench.host_command(OP_ROUTE_DEL, *route)
        if rng.random() < 0.1:
            await bench.host_command(OP_ROUTE_DEL, *route)
    assert not bench.host.routes()
    assert not bench.fabric.errors, bench.fabric.errors


@cocotb.test()
async def test_move_limit(dut):
    """A chain of exactly the move limit succeeds with that many moves, and one move longer
    completes TABLE_FULL with nothing written, at the default limit and at 3."""
    bench = await setup(dut, 32)
    rng = bench.rng
    pool = KeyPool(bench.host, rng)
    for limit in (MOVE_LIMIT_DEFAULT, 3):
        bench.set_csrs(limit, BUDGET_DEFAULT)
        for length, expected in ((limit, ST_OK), (limit + 1, ST_TABLE_FULL)):
            clear_host(bench)
            key, _ = plant_chain(bench, pool, length, rng)
            moves = bench.moves
            status = await bench.host_command(OP_ROUTE_ADD, FAMILY_IPV4, 0, key, 77)
            assert status == expected, STATUS_NAME[status]
            if expected == ST_OK:
                assert bench.moves - moves == length, f"{bench.moves - moves} moves"
            else:
                assert not [a for a in bench.engine.command_accesses() if a[2]]
            dut._log.info("limit %d, chain of %d: %s in %d clocks", limit, length,
                          STATUS_NAME[status], bench.engine.busy_cycles[-1])
    assert not bench.fabric.errors, bench.fabric.errors


@cocotb.test()
async def test_bucket_budget(dut):
    """The search succeeds with a budget of exactly the bucket reads it needs and completes
    TABLE_FULL with one read fewer."""
    bench = await setup(dut, 33)
    rng = bench.rng
    pool = KeyPool(bench.host, rng)
    for length in (1, 3, 5):
        clear_host(bench)
        key, _ = plant_chain(bench, pool, length, rng)
        _, _, _, reads = bench.host.copy().command(OP_ROUTE_ADD, FAMILY_IPV4, 0, key, 0,
                                                    MOVE_LIMIT_DEFAULT, 255)
        dut._log.info("chain of %d needs %d bucket reads", length, reads)
        bench.set_csrs(MOVE_LIMIT_DEFAULT, reads - 1)
        status = await bench.host_command(OP_ROUTE_ADD, FAMILY_IPV4, 0, key, 5)
        assert status == ST_TABLE_FULL, STATUS_NAME[status]
        bench.set_csrs(MOVE_LIMIT_DEFAULT, reads)
        status = await bench.host_command(OP_ROUTE_ADD, FAMILY_IPV4, 0, key, 5)
        assert status == ST_OK, STATUS_NAME[status]
    # the key's own two buckets are read whatever the budget
    bench.set_csrs(MOVE_LIMIT_DEFAULT, 0)
    for _ in range(20):
        family, vrf, addr = random_host_key(rng)
        await bench.host_command(OP_ROUTE_ADD, family, vrf, addr, 9)
    assert not bench.fabric.errors, bench.fabric.errors


@cocotb.test()
async def test_duplicates(dut):
    """EXISTS for a route in either of its buckets, also when the other bucket has room, and
    distinct routes for the same address in another VRF or family."""
    bench = await setup(dut, 34)
    rng = bench.rng
    for _ in range(30):
        family, vrf, addr = random_host_key(rng)
        await bench.host_command(OP_ROUTE_ADD, family, vrf, addr, 1)
        await bench.host_command(OP_ROUTE_ADD, family, vrf, addr, 2)
        await bench.host_command(OP_ROUTE_ADD, family, vrf ^ 1, addr, 3)
        await bench.host_command(OP_ROUTE_ADD, 1 - family, vrf, addr & mask(32), 4)
    # a route planted in way 1 while way 0 is empty
    clear_host(bench)
    addr = 0x0A0B0C0D
    bucket0, bucket1 = bench.host.hash(FAMILY_IPV4, 0, addr)
    bench.plant(1, bucket1, 2, (FAMILY_IPV4, 0, addr, 7))
    status = await bench.host_command(OP_ROUTE_ADD, FAMILY_IPV4, 0, addr, 8)
    assert status == ST_EXISTS
    status = await bench.host_command(OP_ROUTE_MOD, FAMILY_IPV4, 0, addr, 9)
    assert status == ST_OK
    assert bench.host.slots[1][bucket1][2][3] == 9 and bench.host.slots[0][bucket0] == [None] * 4
    assert not bench.fabric.errors, bench.fabric.errors


@cocotb.test()
async def test_moved_routes(dut):
    """Modify and delete routes that a chain insert moved, and statuses of absent routes."""
    bench = await setup(dut, 35, extra_bubble=0.05, ready_prob=0.6)
    rng = bench.rng
    pool = KeyPool(bench.host, rng)
    key, nodes = plant_chain(bench, pool, 4, rng)
    before = bench.host.routes()
    await bench.host_command(OP_ROUTE_ADD, FAMILY_IPV4, 0, key, 0x10005)
    moved = [route for route, places in bench.host.routes().items()
             if route in before and places[0][:3] != before[route][0][:3]]
    assert len(moved) == 4, f"{len(moved)} routes moved"
    for route in moved:
        await bench.host_command(OP_ROUTE_MOD, *route, rng.randrange(NEXT_HOP_DEPTH))
    for route in moved[:2] + [(FAMILY_IPV4, 0, key)]:
        await bench.host_command(OP_ROUTE_DEL, *route)
        assert await bench.host_command(OP_ROUTE_DEL, *route) == ST_NOT_FOUND
        assert await bench.host_command(OP_ROUTE_MOD, *route, 3) == ST_NOT_FOUND
    await bench.host_command(OP_ROUTE_ADD, FAMILY_IPV4, 0, key, 0x00006)
    assert not bench.fabric.errors, bench.fabric.errors


@cocotb.test()
async def test_abort_between_moves(dut):
    """A double-bit error appears in the second entry of a move chain after the search read it:
    the command completes ECC_ERROR, the entry already moved sits in exactly one slot, and its
    later delete leaves no match."""
    bench = await setup(dut, 36)
    rng = bench.rng
    pool = KeyPool(bench.host, rng)
    key, _ = plant_chain(bench, pool, 3, rng)
    trial = bench.host.copy()
    _, writes, _, _ = trial.command(OP_ROUTE_ADD, FAMILY_IPV4, 0, key, 0, MOVE_LIMIT_DEFAULT,
                                    BUDGET_DEFAULT)
    first_entry = writes[0][3]
    second_way, second_bucket, second_slot = writes[2][:3]
    second_entry = bench.host.slots[second_way][second_bucket][second_slot]
    planted = (slot_mem(second_way, second_slot), second_bucket)

    def plant_error(req):
        if req["write"] and planted not in bench.fabric.uncorr:
            bench.fabric.uncorr.add(planted)

    bench.fabric.perform_hook = plant_error
    status = await bench.engine.command(OP_ROUTE_ADD, FAMILY_IPV4, 0, 32, key, 0)
    bench.fabric.perform_hook = None
    assert status == ST_ECC_ERROR, STATUS_NAME[status]
    performed = [(a[4], a[5], a[7], a[3]) for a in bench.engine.command_accesses() if a[2]]
    first_dest = (slot_mem(writes[0][0], writes[0][2]), writes[0][1])
    first_old = (slot_mem(writes[1][0], writes[1][2]), writes[1][1])
    assert performed == [first_dest + (encode_slot(first_entry), 0), first_old + (0, 0)], \
        f"writes {performed}"
    bench.moves += 1
    bench.host.slots[writes[0][0]][writes[0][1]][writes[0][2]] = first_entry
    bench.host.slots[writes[1][0]][writes[1][1]][writes[1][2]] = None
    bench.check_image()
    assert len(bench.host.routes()[first_entry[:3]]) == 1
    assert bench.host.routes()[second_entry[:3]][0][:3] == (second_way, second_bucket,
                                                           second_slot)
    await bench.host_command(OP_ROUTE_DEL, *first_entry[:3])
    assert not bench.host.lookup(*first_entry[:3]) and first_entry[:3] not in bench.host.routes()
    # the damaged entry still aborts every command that reads its bucket
    bad = {(second_way, second_bucket, second_slot)}
    status = await bench.host_command(OP_ROUTE_DEL, *second_entry[:3], bad=bad)
    assert status == ST_ECC_ERROR
    bench.fabric.uncorr.discard(planted)
    await bench.host_command(OP_ROUTE_ADD, FAMILY_IPV4, 0, key, 0x00011)
    assert not bench.fabric.errors, bench.fabric.errors


@cocotb.test()
async def test_search_errors(dut):
    """An uncorrectable word in the key's buckets or in a searched bucket aborts the command
    with nothing written."""
    bench = await setup(dut, 37)
    rng = bench.rng
    pool = KeyPool(bench.host, rng)
    key, nodes = plant_chain(bench, pool, 3, rng)
    for way, bucket in (nodes[0], nodes[2]):
        slot = rng.randrange(SLOTS)
        planted = (slot_mem(way, slot), bucket)
        bench.fabric.uncorr.add(planted)
        status = await bench.host_command(OP_ROUTE_ADD, FAMILY_IPV4, 0, key, 1,
                                          bad={(way, bucket, slot)})
        assert status == ST_ECC_ERROR
        bench.fabric.uncorr.discard(planted)
    await bench.host_command(OP_ROUTE_ADD, FAMILY_IPV4, 0, key, 1)
    assert not bench.fabric.errors, bench.fabric.errors


@cocotb.test()
async def test_long_prefix(dut):
    """Fill the long-prefix table, refuse duplicates and a full table, delete, modify, and abort
    on an uncorrectable golden word."""
    bench = await setup(dut, 38, extra_bubble=0.03, ready_prob=0.8)
    rng = bench.rng
    routes = []
    for index in range(LP_ENTRIES):
        length = rng.randint(65, 127)
        prefix = (0x2001_0DB8 << 96) | rng.getrandbits(96)
        vrf = rng.choice([0, 1])
        routes.append((vrf, length, prefix))
        assert await bench.lp_command(OP_ROUTE_ADD, vrf, length, prefix, index) == ST_OK
        # bits beyond the length do not make a new route
        assert await bench.lp_command(OP_ROUTE_ADD, vrf, length, prefix ^ 1, 9) == ST_EXISTS
    assert await bench.lp_command(OP_ROUTE_ADD, 0, 100, 0x2A00 << 112, 1) == ST_TABLE_FULL
    dut._log.info("long-prefix add against %d entries in use: %d clocks", LP_ENTRIES,
                  bench.engine.busy_cycles[-1])
    vrf, length, prefix = routes[5]
    assert await bench.lp_command(OP_ROUTE_ADD, vrf, length, prefix, 1) == ST_EXISTS
    assert await bench.lp_command(OP_ROUTE_ADD, vrf ^ 1, length, prefix, 1) == ST_TABLE_FULL
    for vrf, length, prefix in rng.sample(routes, 6):
        assert await bench.lp_command(OP_ROUTE_MOD, vrf, length, prefix, 0x10003) == ST_OK
    for vrf, length, prefix in routes[:8]:
        assert await bench.lp_command(OP_ROUTE_DEL, vrf, length, prefix) == ST_OK
        assert await bench.lp_command(OP_ROUTE_DEL, vrf, length, prefix) == ST_NOT_FOUND
        assert await bench.lp_command(OP_ROUTE_MOD, vrf, length, prefix, 4) == ST_NOT_FOUND
    # freed entries are taken again, lowest first
    for step in range(4):
        assert await bench.lp_command(OP_ROUTE_ADD, 2, 65 + step, 0x2A00 << 112, step) == ST_OK
    # an uncorrectable golden word aborts a command that probes it, but not one that finds its
    # route in an earlier entry
    used = [i for i, entry in enumerate(bench.lp.entries) if entry is not None]
    bench.fabric.uncorr.add((MEM_LP_GOLDEN, used[1]))
    vrf, length, prefix, _ = bench.lp.entries[used[0]]
    assert await bench.lp_command(OP_ROUTE_MOD, vrf, length, prefix, 0x10009) == ST_OK
    bench.fabric.uncorr.clear()
    bench.fabric.uncorr.add((MEM_LP_GOLDEN, used[0]))
    status = await bench.engine.command(OP_ROUTE_ADD, FAMILY_IPV6, 3, 90, 0x2B00 << 112, 1)
    assert status == ST_ECC_ERROR, STATUS_NAME[status]
    assert not [a for a in bench.engine.command_accesses() if a[2]]
    bench.fabric.uncorr.clear()
    bench.check_lp()
    clocks = []
    for vrf, length, prefix in routes[8:]:
        await bench.lp_command(OP_ROUTE_DEL, vrf, length, prefix)
        clocks.append(bench.engine.busy_cycles[-1])
    dut._log.info("long-prefix delete: %.0f clocks on average", sum(clocks) / len(clocks))
    assert not bench.fabric.errors, bench.fabric.errors


@cocotb.test()
async def test_reset_mid_search(dut):
    """Reset while a chain insert searches or moves, then commands in the first cycles after
    init: the ports are quiet in reset and the counters and the long-prefix bitmap restart."""
    bench = await setup(dut, 39)
    rng = bench.rng
    pool = KeyPool(bench.host, rng)
    await bench.lp_command(OP_ROUTE_ADD, 0, 90, 0x2001 << 112, 1)
    key, _ = plant_chain(bench, pool, 6, rng)
    cocotb.start_soon(bench.engine.command(OP_ROUTE_ADD, FAMILY_IPV4, 0, 32, key, 1))
    for _ in range(rng.randrange(100, 400)):
        await FallingEdge(dut.clk)
    assert int(dut.update_intake_pending.value), "the insert finished before the reset"
    dut.rst_n.value = 0
    await FallingEdge(dut.clk)
    for name in ("route_host_cmd_ready", "route_fabric_req_valid", "route_host_done_valid"):
        assert not int(getattr(dut, name).value), f"{name} in reset"
    bench.fabric.clear()
    bench.host = HostTable(HOST_BUCKETS)
    bench.lp = LongPrefixTable(LP_ENTRIES)
    bench.moves = 0
    bench.routes_added = 0
    dut.host_route_cmd_valid.value = 0
    dut.fabric_init_done.value = 0
    await bench.engine.reset()
    assert await bench.host_command(OP_ROUTE_ADD, FAMILY_IPV4, 0, key, 2) == ST_OK
    assert await bench.lp_command(OP_ROUTE_ADD, 0, 90, 0x2001 << 112, 3) == ST_OK
    assert await bench.host_command(OP_ROUTE_DEL, FAMILY_IPV4, 0, key) == ST_OK
    assert not bench.fabric.errors, bench.fabric.errors


@cocotb.test()
async def test_mixed_tables(dut):
    """Random trie, host table and long-prefix commands interleaved under random bubbles and
    backpressure, each checked against its own model, with the clocks per command."""
    from route_engine_tests import check_image, random_command, run_command
    from route_env import RouteModel

    bench = await setup(dut, 40, extra_bubble=0.03, ready_prob=0.8)
    rng = bench.rng
    trie = RouteModel()
    host_routes = []
    lp_routes = []
    clocks = {"trie": [], "host": [], "long-prefix": []}
    for _ in range(240):
        roll = rng.random()
        if roll < 0.4:
            await run_command(bench.engine, trie, *random_command(rng, trie), allow_oom=True)
            kind = "trie"
        elif roll < 0.8:
            if host_routes and rng.random() < 0.4:
                route = rng.choice(host_routes)
                opcode = OP_ROUTE_DEL if rng.random() < 0.5 else OP_ROUTE_MOD
                status = await bench.host_command(opcode, *route, rng.randrange(NEXT_HOP_DEPTH))
                if opcode == OP_ROUTE_DEL and status == ST_OK:
                    host_routes.remove(route)
            else:
                route = random_host_key(rng)
                if await bench.host_command(OP_ROUTE_ADD, *route, rng.randrange(NEXT_HOP_DEPTH)) == ST_OK:
                    host_routes.append(route)
            kind = "host"
        else:
            if lp_routes and rng.random() < 0.5:
                route = rng.choice(lp_routes)
                opcode = OP_ROUTE_DEL if rng.random() < 0.5 else OP_ROUTE_MOD
                status = await bench.lp_command(opcode, *route, rng.randrange(NEXT_HOP_DEPTH))
                if opcode == OP_ROUTE_DEL and status == ST_OK:
                    lp_routes.remove(route)
            else:
                route = (rng.choice([0, 4]), rng.randint(65, 127), rng.getrandbits(128))
                if await bench.lp_command(OP_ROUTE_ADD, *route, 1) == ST_OK:
                    lp_routes.append(route)
            kind = "long-prefix"
        clocks[kind].append(bench.engine.busy_cycles[-1])
    check_image(bench.fabric, trie, rng)
    bench.check_image()
    bench.check_lp()
    for kind, values in clocks.items():
        dut._log.info("%s: %d commands, %.0f clocks on average, worst %d", kind, len(values),
                      sum(values) / len(values), max(values))
    every = [value for values in clocks.values() for value in values]
    assert sum(every) / len(every) <= 1600, "average update time"
    assert not bench.fabric.errors, bench.fabric.errors
