import cocotb

from builder import Route, TableLoader
from env import UaruEnv
from review_support import AimedKeys, MemWord, Traffic, errlog_head, ipv4, key_to, read_word
from uaru_model import (
    UaruModel,
    acl_root,
    acl_rule,
    acl_switch,
    counter_read,
    ecmp_group,
    ecmp_member,
    mem_inject,
    mem_read,
    mem_write,
    profile_word,
    route_add,
    route_del,
    route_mod,
)
from uaru_model.acl import AclAction, AclRoot, AclRule, acl_leaf
from uaru_model import secded
from uaru_model.codec import bits
from uaru_model.consts import (
    CSR_CONTROL,
    CSR_CUCKOO_MOVES,
    CSR_ECC_UNCORRECTABLE,
    CSR_HOST_ROUTES,
    CSR_LONG_PREFIX_ROUTES,
    FAMILY_IPV4,
    FAMILY_IPV6,
    KIND_ECMP,
    KIND_NEXT_HOP,
    MEM_NEXT_HOP,
    MEM_NH_COUNTER,
    MEM_RULE_COUNTER,
    OP_COUNTER_READ,
    RES_BYPASS,
    RES_DENY,
    RES_FORWARD,
    RES_LOOKUP_ERROR,
    RES_NO_ROUTE,
    SIZES,
    SRC_DEFAULT,
    SRC_HOST,
    SRC_LONG_PREFIX,
    SRC_REDIRECT,
    SRC_TRIE,
    ST_BAD_COMMAND,
    ST_ECC_ERROR,
    ST_EXISTS,
    ST_NOT_FOUND,
    ST_OK,
    ST_TABLE_FULL,
    ST_UNSUPPORTED,
)
from uaru_model.hostlp import HOST_SLOT_BITS, MEM_LP_ARRAY, MEM_LP_GOLDEN, host_slot, host_slot_mem, lp_entry, unpack_host_slot
from uaru_model.model import route_kind_of_length
from uaru_model.route_tables import OP_ROUTE_ADD, OP_ROUTE_DEL, OP_ROUTE_MOD, HostTable

V4 = FAMILY_IPV4
V6 = FAMILY_IPV6
MASK64 = (1 << 64) - 1
MOVE_LIMIT_RESET = 8
BUCKET_BUDGET_RESET = 64
DOC6 = 0x2001_0DB8 << 96


# SETUP
async def setup(dut, seed, **model_options):
    env = UaruEnv(dut, size="small", seed=seed, **model_options)
    await env.start()
    return env, TableLoader(env)


async def finish(env, ledger=None):
    await env.drain()
    await env.check_counters()
    env.finish()
    if ledger is not None:
        checked = env.model.counter_reads_checked
        assert checked == ledger.reads, f"{ledger.reads} counter reads, {checked} checked against the model"


def hop(index):
    return (KIND_NEXT_HOP << 16) | index


def top_prefix(address, length, width=128):
    return address >> (width - length) << (width - length) if length else 0


async def expect_status(env, command, status, what):
    completion = await env.command(command)
    assert completion.status == status, f"{what}: {command} completed {completion.status_name}, expected status {status}"
    return completion


async def read_words(env, places, tag=0x7E00):
    """MEM_READ of every (memory, address), queued back to back."""
    records = await env.run_commands([mem_read(mem, addr, tag=tag + n) for n, (mem, addr) in enumerate(places)])
    for record in records:
        assert record.completion.status == ST_OK, f"{record.command} completed {record.completion.status_name}"
    return {place: MemWord(*place, record.completion) for place, record in zip(places, records)}


# COUNTER LEDGER
def counts(record, where):
    """Whether a result increments counter where, by the rules of Counters."""
    mem, index = where
    result = record.result
    if mem == MEM_NH_COUNTER:
        return result.status == RES_FORWARD and result.next_hop == index
    return bool(result.acl_hit and result.acl_count and result.rule_id == index)


class Ledger:
    """Counter values computed from the key results: a base value at a commit point (reset,
    MEM_WRITE or a read with clear) plus every counted key from there up to the next read's
    commit point. The results themselves are checked against the model by the scoreboard."""

    def __init__(self, env):
        self.env = env
        self.base = {}
        self.reads = 0

    def written(self, where, commit_point, packets=0, byte_count=0):
        self.base[where] = (commit_point, packets, byte_count)

    async def check(self, record):
        """Compare one COUNTER_READ record with the ledger and move the base on a clear."""
        env = self.env
        command = record.command
        mem = command.payload & 0x3F
        where = (mem, (command.payload >> 8) & 0xFFFFFF)
        clear = bool((command.payload >> 32) & 1)
        completion = record.completion
        point = completion.commit_point
        sb = env.sb
        await env.wait_until(lambda: sb.results_seen >= point, 5_000, f"results of the keys below {point}", step=4)
        start, packets, byte_count = self.base.get(where, (0, 0, 0))
        assert point >= start, f"{command}: commit point {point} below the previous clear or write at {start}"
        hits = [item for item in sb.records[start:point] if counts(item, where)]
        want = ((packets + len(hits)) & MASK64, (byte_count + sum(item.key.pkt_len & 0xFFFF for item in hits)) & MASK64)
        assert completion.status == ST_OK, f"{command} completed {completion.status_name}"
        got = completion.counter_value()
        assert got == want, (
            f"{command} at commit point {point}: read {got}, the results from key {start} on give {want} "
            f"({len(hits)} counted keys)"
        )
        self.reads += 1
        if clear:
            self.base[where] = (point, 0, 0)
        return len(hits)


async def read_all(env, ledger, commands):
    records = await env.run_commands(commands)
    return [await ledger.check(record) for record in records]


# HOST TABLE FILL
HOST_VRF = 9
HOST_DEFAULT_HOP = 1000
MODIFIED_HOP = 900
FILL_TABLE_FULL = 6


def host_address(rng, family):
    if family == V4:
        return ipv4(10, rng.getrandbits(8), rng.getrandbits(8), rng.getrandbits(8))
    return DOC6 | rng.getrandbits(96)


async def check_host_slots(env, table, buckets, what):
    """Every slot of both ways as the cuckoo search placed it."""
    places = [(host_slot_mem(way, slot), bucket) for way in range(2) for bucket in range(buckets) for slot in range(4)]
    words = await read_words(env, places)
    for way in range(2):
        for bucket in range(buckets):
            for slot in range(4):
                word = words[(host_slot_mem(way, slot), bucket)]
                entry = table.slots[way][bucket][slot]
                fields = unpack_host_slot(word.data)
                got = (fields["family"], fields["vrf"], fields["addr"], fields["result"]) if fields["valid"] else None
                assert word.syndrome == 0 and got == entry, f"{what}: way {way} bucket {bucket} slot {slot} holds {got}, the search placed {entry}"


async def check_host_keys(env, held, absent, what, vrf=HOST_VRF, default_hop=HOST_DEFAULT_HOP):
    """One key per held and per absent route: a held route forwards to its own next hop from the
    host table, and an absent one falls to the default route."""
    rng = env.rng
    keys = [key_to(n, vrf, route.family, route.prefix, rng) for n, route in enumerate(list(held.values()) + list(absent))]
    first = env.sb.keys_accepted
    env.send_keys(keys)
    await env.drain()
    assert env.sb.keys_accepted - first == len(keys)
    for record in env.sb.records[first:]:
        route = held.get((record.key.family, record.key.dst_addr))
        result = record.result
        if route is None:
            assert result.source != SRC_HOST and result.next_hop == default_hop, f"{what}: absent route {record.key.dst_addr:#x} gave {result}"
        else:
            assert (result.status, result.source, result.next_hop) == (RES_FORWARD, SRC_HOST, route.index), f"{what}: held route {route.prefix:#x} gave {result}"


@cocotb.test()
async def routes_host_fill(dut):
    """Host routes added under traffic until the table refuses several, every status, placement
    and move count as the cuckoo search of Host table updates gives them at the reset values of
    MOVE_LIMIT and BUCKET_BUDGET. A refused add changes no slot, so every held route keeps its
    next hop and every refused one misses. Modifies of routes in way 1 rewrite their own slots.
    Deletes across the full table then free slots that the refused routes take, and the counters
    of moved routes miss no key."""
    env, loader = await setup(dut, seed=8101, allow_table_full=True)
    rng = env.rng
    buckets = SIZES[env.size]["host_buckets"]
    table = HostTable(buckets)
    await loader.routes([Route(HOST_VRF, V4, 0, 0, KIND_NEXT_HOP, HOST_DEFAULT_HOP), Route(HOST_VRF, V6, 0, 0, KIND_NEXT_HOP, HOST_DEFAULT_HOP)])
    maker = AimedKeys(rng, [], vrfs=[HOST_VRF], miss_share=0.02)
    traffic = Traffic(env, maker, depth=64).start()

    # Fill in batches, each status predicted before it is sent
    held = {}
    refused = []
    moves = 0
    seen = set()
    next_index = 1
    while len(refused) < FILL_TABLE_FULL:
        batch = []
        for _ in range(16):
            family = V6 if rng.random() < 0.3 else V4
            address = host_address(rng, family)
            if (family, address) in seen:
                continue
            seen.add((family, address))
            batch.append(Route(HOST_VRF, family, 32 if family == V4 else 128, address, KIND_NEXT_HOP, next_index))
            next_index += 1
        records = await env.run_commands([route.add(tag=0x1000 + route.index) for route in batch])
        for route, record in zip(batch, records):
            want, _, moved, _ = table.command(OP_ROUTE_ADD, route.family, HOST_VRF, route.prefix, hop(route.index), MOVE_LIMIT_RESET, BUCKET_BUDGET_RESET)
            got = record.completion.status
            assert got == want, f"host add {len(held) + len(refused)} ({route.prefix:#x}): {record.completion.status_name}, the search gives status {want}"
            if got == ST_OK:
                held[(route.family, route.prefix)] = route
                moves += moved
            else:
                refused.append(route)
            maker.regions.append((HOST_VRF, route.family, route.prefix, route.length))
        assert await env.csr_read(CSR_CUCKOO_MOVES) == moves, f"CUCKOO_MOVES after {len(held)} routes, the search moved {moves}"
        assert len(held) <= 2 * 4 * buckets
    assert await env.csr_read(CSR_HOST_ROUTES) == len(held)
    assert next_index < MODIFIED_HOP
    env.log.info("host fill: %d routes held, %d refused, %d moves", len(held), len(refused), moves)
    assert moves > 20, f"only {moves} moves in the fill"

    # A held route on full buckets is found before any search, and a missing one is not found
    sample = rng.choice(list(held.values()))
    await expect_status(env, route_add(HOST_VRF, sample.family, sample.length, sample.prefix, index=7), ST_EXISTS, "add of a held route")
    stranger = refused[0]
    await expect_status(env, route_del(HOST_VRF, stranger.family, stranger.length, stranger.prefix), ST_NOT_FOUND, "delete of a refused route")
    await expect_status(env, route_mod(HOST_VRF, stranger.family, stranger.length, stranger.prefix, index=7), ST_NOT_FOUND, "modify of a refused route")
    assert await env.csr_read(CSR_CUCKOO_MOVES) == moves, "CUCKOO_MOVES rose without an insert"

    # Modifies of routes in way 1 land in place
    placed = {}
    for way in range(2):
        for bucket in range(buckets):
            for slot, entry in enumerate(table.slots[way][bucket]):
                if entry:
                    placed[entry[:3]] = (way, bucket, slot)
    modified = sorted(held.values(), key=lambda route: (placed[(route.family, HOST_VRF, route.prefix)][0], route.index))[-8:]
    replaced = {route.index for route in modified}
    for number, route in enumerate(modified):
        route.index = MODIFIED_HOP + number
    records = await env.run_commands([route_mod(HOST_VRF, route.family, route.length, route.prefix, index=route.index, tag=0x1800 + n) for n, route in enumerate(modified)])
    for route, record in zip(modified, records):
        want = table.command(OP_ROUTE_MOD, route.family, HOST_VRF, route.prefix, hop(route.index), MOVE_LIMIT_RESET, BUCKET_BUDGET_RESET)[0]
        assert record.completion.status == want == ST_OK, f"modify of {route.prefix:#x} completed {record.completion.status_name}"
    assert all(placed[(route.family, HOST_VRF, route.prefix)][0] == 1 for route in modified), "fewer than 8 routes sit in way 1"
    await traffic.stop()

    await check_host_slots(env, table, buckets, "after the fill")
    await check_host_keys(env, held, refused, "after the fill")

    # Deletes free slots anywhere in the table, and adds take them in slot order or by moves
    traffic = Traffic(env, maker, depth=64).start()
    deleted = rng.sample(sorted(held.values(), key=lambda route: route.index), 12)
    records = await env.run_commands([route_del(HOST_VRF, route.family, route.length, route.prefix, tag=0x2000 + n) for n, route in enumerate(deleted)])
    for route, record in zip(deleted, records):
        want = table.command(OP_ROUTE_DEL, route.family, HOST_VRF, route.prefix, 0, MOVE_LIMIT_RESET, BUCKET_BUDGET_RESET)[0]
        assert record.completion.status == want == ST_OK, f"delete of {route.prefix:#x} completed {record.completion.status_name}"
        del held[(route.family, route.prefix)]
    retried = refused + deleted[:4]
    refused = deleted[4:]
    records = await env.run_commands([route.add(tag=0x2100 + n) for n, route in enumerate(retried)])
    for route, record in zip(retried, records):
        want, _, moved, _ = table.command(OP_ROUTE_ADD, route.family, HOST_VRF, route.prefix, hop(route.index), MOVE_LIMIT_RESET, BUCKET_BUDGET_RESET)
        assert record.completion.status == want, f"add of {route.prefix:#x} after the deletes: {record.completion.status_name}, the search gives status {want}"
        if want == ST_OK:
            held[(route.family, route.prefix)] = route
            moves += moved
        else:
            refused.append(route)
    await traffic.stop()
    assert await env.csr_read(CSR_CUCKOO_MOVES) == moves, f"CUCKOO_MOVES after the deletes and adds, the search moved {moves}"
    assert await env.csr_read(CSR_HOST_ROUTES) == len(held)
    env.log.info("host churn: %d routes held, %d absent, %d moves", len(held), len(refused), moves)
    await check_host_slots(env, table, buckets, "after the deletes and adds")
    await check_host_keys(env, held, refused, "after the deletes and adds")

    ledger = Ledger(env)
    used = sorted({route.index for route in list(held.values()) + refused + deleted} | replaced | {HOST_DEFAULT_HOP})
    counted = await read_all(env, ledger, [counter_read(MEM_NH_COUNTER, index, clear=True, tag=0x3000 + n) for n, index in enumerate(used)])
    assert sum(counted) == env.sb.keys_accepted, f"next-hop counters hold {sum(counted)} keys of {env.sb.keys_accepted}"
    await finish(env, ledger)


# HOST COMMANDS OVER A BROKEN SLOT
ECC_VRF = 6
ECC_DEFAULT_HOP = 950
BROKEN_BITS = (3, 100)


class HostReadModel(UaruModel):
    """The shared model lets a route command complete ECC_ERROR only where it expects OK. A host
    route command reads all eight slots of its buckets, so here one uncorrectable slot among them
    gives ECC_ERROR also where EXISTS or NOT_FOUND would follow."""

    def decide(self, cmd):
        status, operation, writes = super().decide(cmd)
        if cmd.opcode not in (OP_ROUTE_ADD, OP_ROUTE_DEL, OP_ROUTE_MOD) or status in (ST_BAD_COMMAND, ST_UNSUPPORTED):
            return status, operation, writes
        payload = cmd.payload
        length, family, vrf = bits(payload, 7, 0), bits(payload, 8, 8), bits(payload, 23, 16)
        if route_kind_of_length(family, length) != "host":
            return status, operation, writes
        address = bits(payload, 223, 96) & ((1 << length) - 1)
        buckets = HostTable(SIZES[self.size]["host_buckets"]).hash(family, vrf, address)
        if any((host_slot_mem(way, slot), bucket) in self.head.bad_host for way, bucket in enumerate(buckets) for slot in range(4)):
            return ST_ECC_ERROR, None, False
        return status, operation, writes


def host_pick(rng, table, used, want=(), avoid=()):
    """A fresh IPv4 host address whose bucket of way w is b for every (w, b) in want and is no
    b of any (w, b) in avoid."""
    for _ in range(100_000):
        address = ipv4(10, 66, rng.getrandbits(8), rng.getrandbits(8))
        own = table.hash(V4, ECC_VRF, address)
        if address in used or any(own[way] != bucket for way, bucket in want) or any(own[way] == bucket for way, bucket in avoid):
            continue
        used.add(address)
        return Route(ECC_VRF, V4, 32, address, KIND_NEXT_HOP, 0)
    raise AssertionError(f"no address with buckets {want} avoiding {avoid}")


async def host_commands(env, table, steps, bad, what):
    """Send (command, route, index, intended status) steps back to back. Each status must be the
    one that Host table updates gives with the slots in bad uncorrectable."""
    opcodes = {"add": OP_ROUTE_ADD, "del": OP_ROUTE_DEL, "mod": OP_ROUTE_MOD}
    builders = {"add": route_add, "mod": route_mod}
    commands = []
    wanted = []
    for name, route, index, intended in steps:
        want = table.command(opcodes[name], V4, ECC_VRF, route.prefix, hop(index), MOVE_LIMIT_RESET, BUCKET_BUDGET_RESET, bad)[0]
        assert want == intended, f"{what}: the search gives status {want} for {name} of {route.prefix:#x}, the step meant {intended}"
        if want == ST_OK and name != "del":
            route.index = index
        wanted.append(want)
        if name == "del":
            commands.append(route_del(ECC_VRF, V4, 32, route.prefix))
        else:
            commands.append(builders[name](ECC_VRF, V4, 32, route.prefix, index=index))
    records = await env.run_commands(commands)
    for (name, route, _, _), want, record in zip(steps, wanted, records):
        assert record.completion.status == want, f"{what}: {name} of {route.prefix:#x} completed {record.completion.status_name}, expected status {want}"


async def check_broken_reads(env, mem, bucket, count, before, what):
    """count uncorrectable events since before, one log entry for the broken slot, command access."""
    rose = await env.csr_read(CSR_ECC_UNCORRECTABLE) - before
    assert rose == count, f"{what}: ECC_UNCORRECTABLE rose by {rose}, {count} commands read the broken slot"
    status, head = await errlog_head(env)
    syndrome = secded.decode(sum(1 << bit for bit in BROKEN_BITS), 0, HOST_SLOT_BITS)[1]
    want = {"mem": mem, "addr": bucket, "syndrome": syndrome, "uncorrectable": 1, "source": 1, "repeat": count}
    assert status & 0xFF == 1 and head == want, f"{what}: log status {status:#x} head {head}, expected one entry {want}"


async def check_buckets(env, table, places, broken, what):
    """MEM_READ of every slot of the (way, bucket) places against the table."""
    reads = [(host_slot_mem(way, slot), bucket) for way, bucket in sorted(places) for slot in range(4)]
    words = await read_words(env, reads, tag=0x7A00)
    for way, bucket in sorted(places):
        for slot in range(4):
            word = words[(host_slot_mem(way, slot), bucket)]
            if (way, bucket, slot) in broken:
                assert word.uncorrectable, f"{what}: the broken slot {way}/{bucket}/{slot} reads clean"
                continue
            fields = unpack_host_slot(word.data)
            got = (fields["family"], fields["vrf"], fields["addr"], fields["result"]) if fields["valid"] else None
            want = table.slots[way][bucket][slot]
            assert word.syndrome == 0 and got == want, f"{what}: way {way} bucket {bucket} slot {slot} holds {got}, expected {want}"


@cocotb.test()
async def routes_host_command_ecc(dut):
    """An uncorrectable slot among the eight slots that a host route command reads. Adds of held
    and new routes, deletes of held and missing routes and modifies must all complete ECC_ERROR
    and write nothing, also where the match or the free slot comes before the broken slot in read
    order, while commands on other buckets go on. Each aborted command logs one uncorrectable
    command access on the slot's memory and bucket."""
    env, loader = await setup(dut, seed=8107)
    model = HostReadModel(env.size, **env.model_options)
    env.model = model
    env.sb.model = model
    rng = env.rng
    table = HostTable(SIZES[env.size]["host_buckets"])
    await loader.routes([Route(ECC_VRF, V4, 0, 0, KIND_NEXT_HOP, ECC_DEFAULT_HOP)])

    # Routes around the buckets of A
    used = set()
    a = host_pick(rng, table, used)
    a0, a1 = table.hash(V4, ECC_VRF, a.prefix)
    b = host_pick(rng, table, used, want=[(0, a0)], avoid=[(1, a1)])
    d = host_pick(rng, table, used, want=[(1, a1)], avoid=[(0, a0)])
    e = host_pick(rng, table, used, want=[(1, a1)], avoid=[(0, a0)])
    f = host_pick(rng, table, used, avoid=[(0, a0), (1, a1)])
    g = host_pick(rng, table, used, want=[(0, a0)], avoid=[(1, a1)])
    routes = [a, b, d, e, f, g]
    places = {(way, bucket) for route in routes for way, bucket in enumerate(table.hash(V4, ECC_VRF, route.prefix))}
    await host_commands(env, table, [("add", a, 11, ST_OK), ("add", b, 12, ST_OK)], (), "load")

    # Broken empty slot in way 1 of A, read after the match of A and after the free slots of D
    broken_mem, broken = host_slot_mem(1, 2), {(1, a1, 2)}
    await expect_status(env, mem_inject(broken_mem, a1, *BROKEN_BITS), ST_OK, "inject into way 1")
    assert await env.csr_write(CSR_CONTROL, 1) == 0
    before = await env.csr_read(CSR_ECC_UNCORRECTABLE)
    steps = [
        ("add", a, 21, ST_ECC_ERROR),
        ("mod", a, 22, ST_ECC_ERROR),
        ("del", a, 0, ST_ECC_ERROR),
        ("add", d, 23, ST_ECC_ERROR),
        ("del", e, 0, ST_ECC_ERROR),
        ("mod", b, 24, ST_OK),
        ("add", f, 25, ST_OK),
    ]
    await host_commands(env, table, steps, broken, "way 1 broken")
    await check_broken_reads(env, broken_mem, a1, 5, before, "way 1 broken")
    assert await env.csr_read(CSR_HOST_ROUTES) == 3
    await check_buckets(env, table, places, broken, "way 1 broken")
    await expect_status(env, mem_inject(broken_mem, a1, *BROKEN_BITS), ST_OK, "inject back")

    # Broken empty slot 3 of way 0, behind A, B and the free slot 2
    broken_mem, broken = host_slot_mem(0, 3), {(0, a0, 3)}
    await expect_status(env, mem_inject(broken_mem, a0, *BROKEN_BITS), ST_OK, "inject into way 0")
    assert await env.csr_write(CSR_CONTROL, 1) == 0
    before = await env.csr_read(CSR_ECC_UNCORRECTABLE)
    steps = [
        ("del", a, 0, ST_ECC_ERROR),
        ("add", g, 26, ST_ECC_ERROR),
        ("mod", b, 27, ST_ECC_ERROR),
        ("add", d, 28, ST_OK),
        ("del", e, 0, ST_NOT_FOUND),
    ]
    await host_commands(env, table, steps, broken, "way 0 broken")
    await check_broken_reads(env, broken_mem, a0, 3, before, "way 0 broken")
    assert await env.csr_read(CSR_HOST_ROUTES) == 4
    await check_buckets(env, table, places, broken, "way 0 broken")
    await expect_status(env, mem_inject(broken_mem, a0, *BROKEN_BITS), ST_OK, "inject back")

    # Repaired: the same commands take effect
    steps = [
        ("del", a, 0, ST_OK),
        ("add", g, 29, ST_OK),
        ("mod", b, 30, ST_OK),
        ("add", a, 31, ST_OK),
        ("add", e, 32, ST_OK),
    ]
    await host_commands(env, table, steps, (), "repaired")
    assert await env.csr_read(CSR_HOST_ROUTES) == 6
    await check_buckets(env, table, places, (), "repaired")
    held = {(V4, route.prefix): route for route in routes}
    await check_host_keys(env, held, [], "repaired", vrf=ECC_VRF, default_hop=ECC_DEFAULT_HOP)
    await finish(env)


# HOST SLOTS OF ANOTHER FAMILY OR VRF
MATCH_VRF = 11
MATCH_DEFAULT_HOP = 960


@cocotb.test()
async def routes_host_slot_match(dut):
    """Slots planted in the buckets of an IPv4 route that hold its address with the IPv6 family,
    another VRF or valid clear, and a slot in the buckets of the IPv6 route with the same 32
    address bits that holds the IPv4 route. Keys of either route must miss them, ROUTE_DEL and
    ROUTE_MOD must complete NOT_FOUND, and ROUTE_ADD must take the first invalid slot and leave
    every planted slot as it was."""
    env, loader = await setup(dut, seed=8109)
    rng = env.rng
    table = HostTable(SIZES[env.size]["host_buckets"])
    await loader.routes([Route(MATCH_VRF, family, 0, 0, KIND_NEXT_HOP, MATCH_DEFAULT_HOP) for family in (V4, V6)])
    while True:
        address = ipv4(10, 77, rng.getrandbits(8), rng.getrandbits(8))
        a0, a1 = table.hash(V4, MATCH_VRF, address)
        b0, b1 = table.hash(V6, MATCH_VRF, address)
        if a0 != b0 and a1 != b1:
            break
    route4 = Route(MATCH_VRF, V4, 32, address, KIND_NEXT_HOP, 80)
    route6 = Route(MATCH_VRF, V6, 128, address, KIND_NEXT_HOP, 81)

    # Plant
    planted = [
        (0, a0, 0, (V6, MATCH_VRF, address, hop(70)), 1),
        (0, a0, 1, (V4, MATCH_VRF + 1, address, hop(71)), 1),
        (0, a0, 2, (V4, MATCH_VRF, address, hop(72)), 0),
        (1, b1, 0, (V4, MATCH_VRF, address, hop(74)), 1),
    ]
    commands = []
    for way, bucket, slot, (family, vrf, value, result), valid in planted:
        commands.append(mem_write(host_slot_mem(way, slot), bucket, host_slot(family, vrf, value, result, valid=valid)))
        if valid:
            table.slots[way][bucket][slot] = (family, vrf, value, result)
    await loader.run(commands)
    places = {(0, a0), (1, a1), (0, b0), (1, b1)}
    await check_buckets(env, table, places, (), "planted")
    await check_host_keys(env, {}, [route4, route6], "planted", vrf=MATCH_VRF, default_hop=MATCH_DEFAULT_HOP)

    # Commands pass the planted slots over
    for route in (route4, route6):
        for opcode, command in ((OP_ROUTE_DEL, route_del(MATCH_VRF, route.family, route.length, route.prefix)),
                                (OP_ROUTE_MOD, route_mod(MATCH_VRF, route.family, route.length, route.prefix, index=90))):
            want = table.command(opcode, route.family, MATCH_VRF, route.prefix, hop(90), MOVE_LIMIT_RESET, BUCKET_BUDGET_RESET)[0]
            assert want == ST_NOT_FOUND
            await expect_status(env, command, want, f"{command.name} of the {route.length}-bit route")
    for route in (route4, route6):
        want = table.command(OP_ROUTE_ADD, route.family, MATCH_VRF, route.prefix, hop(route.index), MOVE_LIMIT_RESET, BUCKET_BUDGET_RESET)[0]
        assert want == ST_OK
        await expect_status(env, route.add(), want, f"add of the {route.length}-bit route")
    assert table.slots[0][a0][2] == (V4, MATCH_VRF, address, hop(80)), "the add should take the slot with valid clear"
    assert await env.csr_read(CSR_HOST_ROUTES) == 2
    await check_buckets(env, table, places, (), "after the adds")
    held = {(route.family, route.prefix): route for route in (route4, route6)}
    await check_host_keys(env, held, [], "after the adds", vrf=MATCH_VRF, default_hop=MATCH_DEFAULT_HOP)

    # A second add finds its own route, and a delete clears only its slot
    for route in (route4, route6):
        await expect_status(env, route_add(MATCH_VRF, route.family, route.length, route.prefix, index=91), ST_EXISTS, "second add")
    await expect_status(env, route_del(MATCH_VRF, V4, 32, address), ST_OK, "delete of the IPv4 route")
    table.command(OP_ROUTE_DEL, V4, MATCH_VRF, address, 0, MOVE_LIMIT_RESET, BUCKET_BUDGET_RESET)
    await check_buckets(env, table, places, (), "after the delete")
    await check_host_keys(env, {(V6, address): route6}, [route4], "after the delete", vrf=MATCH_VRF, default_hop=MATCH_DEFAULT_HOP)
    await finish(env)


# LONG-PREFIX TABLE AT ITS LIMIT
LP_VRF = 3
LP_OTHER_VRF = 4
LP_CHAIN = (65, 66, 72, 80, 96, 100, 112, 120, 126, 127)


def lp_routes(rng):
    """Sixteen long-prefix routes: a chain nested on one address, siblings at /65 and /127, the
    /127 in the next VRF, and three under another /64. Returns (anchor, routes)."""
    anchor = DOC6 | (0x00CC << 80) | rng.getrandbits(80)
    other = DOC6 | (0x00CD << 80) | rng.getrandbits(80)
    routes = [Route(LP_VRF, V6, length, top_prefix(anchor, length), KIND_NEXT_HOP, 100 + length) for length in LP_CHAIN]
    routes.append(Route(LP_VRF, V6, 65, top_prefix(anchor, 65) ^ (1 << 63), KIND_NEXT_HOP, 200))
    routes.append(Route(LP_VRF, V6, 127, top_prefix(anchor, 127) ^ (1 << 1), KIND_NEXT_HOP, 201))
    routes.append(Route(LP_OTHER_VRF, V6, 127, top_prefix(anchor, 127), KIND_NEXT_HOP, 202))
    routes += [Route(LP_VRF, V6, length, top_prefix(other, length), KIND_NEXT_HOP, 210 + n) for n, length in enumerate((90, 104, 127))]
    return anchor, other, routes


def lp_expected(held, trie, vrf, address):
    """(source, match length, next hop) by Long-prefix table Lookup: the longest entry of the
    key's VRF, below a host route and above the trie."""
    best = None
    for route in held:
        if route.vrf != vrf:
            continue
        if route.length == 128:
            if route.prefix == address:
                return SRC_HOST, 128, route.index
            continue
        if top_prefix(address, route.length) == route.prefix and (best is None or route.length > best.length):
            best = route
    if best is not None:
        return SRC_LONG_PREFIX, best.length, best.index
    length, index = max((route.length, route.index) for route in trie if route.vrf == vrf and top_prefix(address, route.length) == route.prefix)
    return SRC_TRIE if length else SRC_DEFAULT, length, index


def lp_keys(rng, anchor, other):
    """Addresses on both anchors with each single bit flipped, so that every length of the chain
    is the longest match of some key and the first bit beyond each length is tried."""
    addresses = [anchor, other]
    for bit in range(0, 72):
        addresses.append(anchor ^ (1 << bit))
        addresses.append(other ^ (1 << bit))
    addresses += [anchor ^ rng.getrandbits(bit) for bit in (1, 2, 8, 30, 56, 62, 63, 64)]
    return addresses


async def check_lp_keys(env, held, trie, addresses, what):
    rng = env.rng
    keys = [key_to(n, vrf, V6, address, rng) for n, address in enumerate(addresses) for vrf in (LP_VRF, LP_OTHER_VRF)]
    first = env.sb.keys_accepted
    env.send_keys(keys)
    await env.drain()
    for record in env.sb.records[first:]:
        result = record.result
        want = lp_expected(held, trie, record.key.vrf, record.key.dst_addr)
        got = (result.source, result.match_len, result.next_hop)
        assert result.status == RES_FORWARD and got == want, f"{what}: key to {record.key.dst_addr:#x} in VRF {record.key.vrf} gave {got}, expected {want}"


async def check_entries(env, routes_by_entry, what, skip=()):
    """Both copies of every entry: the route placed there with the bits beyond its length
    cleared, or zero. skip lists (memory, entry) pairs left out."""
    depth = SIZES[env.size]["long_prefix"]
    places = [(mem, entry) for entry in range(depth) for mem in (MEM_LP_GOLDEN, MEM_LP_ARRAY)]
    words = await read_words(env, places, tag=0x7C00)
    for (mem, entry), word in words.items():
        if (mem, entry) in skip:
            continue
        route = routes_by_entry.get(entry)
        want = 0 if route is None else lp_entry(route.vrf, route.length, route.prefix, hop(route.index))
        assert (word.data, word.syndrome) == (want, 0), f"{what}: memory {mem} entry {entry} holds {word.data:#x}, expected {want:#x}"
    in_use = await env.csr_read(CSR_LONG_PREFIX_ROUTES)
    assert in_use == len(routes_by_entry), f"{what}: LONG_PREFIX_ROUTES {in_use}, {len(routes_by_entry)} entries in use"


@cocotb.test()
async def routes_lp_full(dut):
    """The long-prefix table filled to its last entry with routes at /65, /127 and lengths between,
    nested on one address. With every entry in use, an add of a held route completes EXISTS and
    a new one TABLE_FULL with both copies and every lookup unchanged, a modify still works, and
    deleted entries are taken again lowest first. Prefix bits beyond the length never matter."""
    env, loader = await setup(dut, seed=8102)
    rng = env.rng
    depth = SIZES[env.size]["long_prefix"]
    anchor, other, routes = lp_routes(rng)
    assert len(routes) == depth
    trie = [Route(vrf, V6, 0, 0, KIND_NEXT_HOP, 1 + vrf) for vrf in (LP_VRF, LP_OTHER_VRF)]
    trie += [Route(LP_VRF, V6, 64, top_prefix(anchor, 64), KIND_NEXT_HOP, 50), Route(LP_VRF, V6, 64, top_prefix(other, 64), KIND_NEXT_HOP, 51)]
    host = Route(LP_VRF, V6, 128, anchor, KIND_NEXT_HOP, 60)
    await loader.routes(trie + [host])

    # Fill with junk beyond each length, entry by entry
    placed = {}
    for entry, route in enumerate(routes):
        junk = rng.getrandbits(128 - route.length)
        await expect_status(env, route_add(route.vrf, V6, route.length, route.prefix | junk, index=route.index), ST_OK, f"add into entry {entry}")
        placed[entry] = route
    await check_entries(env, placed, "full table")
    addresses = lp_keys(rng, anchor, other)
    await check_lp_keys(env, routes + [host], trie, addresses, "full table")

    # Full: EXISTS ahead of TABLE_FULL, and a refusal changes nothing
    for route in (routes[0], routes[9], routes[12]):
        junk = rng.getrandbits(128 - route.length)
        await expect_status(env, route_add(route.vrf, V6, route.length, route.prefix | junk, index=5), ST_EXISTS, "add of a held route into a full table")
    newcomers = [Route(LP_VRF, V6, length, top_prefix(anchor ^ (1 << bit), length), KIND_NEXT_HOP, 300 + length) for length, bit in ((70, 58), (127, 2), (98, 30))]
    for route in newcomers:
        await expect_status(env, route.add(), ST_TABLE_FULL, "add into a full table")
    await check_entries(env, placed, "after TABLE_FULL")
    await check_lp_keys(env, routes + [host], trie, addresses, "after TABLE_FULL")

    # Modify on a full table, with junk beyond the length
    target = routes[9]
    target.index = 77
    await expect_status(env, route_mod(LP_VRF, V6, 127, target.prefix | 1, index=77), ST_OK, "modify of the /127")
    target = routes[0]
    target.index = 78
    await expect_status(env, route_mod(LP_VRF, V6, 65, target.prefix | rng.getrandbits(63), index=78), ST_OK, "modify of the /65")
    await check_entries(env, placed, "after the modifies")

    # Holes are refilled lowest first
    for entry in (9, 4):
        route = placed.pop(entry)
        await expect_status(env, route_del(route.vrf, V6, route.length, route.prefix | 1), ST_OK, f"delete of entry {entry}")
        await expect_status(env, route_del(route.vrf, V6, route.length, route.prefix), ST_NOT_FOUND, f"second delete of entry {entry}")
    await check_entries(env, placed, "after two deletes")
    held = list(placed.values()) + [host]
    await check_lp_keys(env, held, trie, addresses, "after two deletes")
    for entry, route in zip((4, 9), newcomers):
        await expect_status(env, route.add(), ST_OK, f"add into hole {entry}")
        placed[entry] = route
    await expect_status(env, newcomers[2].add(), ST_TABLE_FULL, "add after the holes were filled")
    await check_entries(env, placed, "after refilling")
    extra = [route.prefix | rng.getrandbits(128 - route.length) for route in newcomers]
    await check_lp_keys(env, list(placed.values()) + [host], trie, addresses + extra, "after refilling")
    await finish(env)


# LONG-PREFIX GOLDEN ERRORS
@cocotb.test()
async def routes_lp_golden_abort(dut):
    """An uncorrectable golden word in an entry in use. A command whose route sits in a lower
    entry stops there and completes as usual. Every other command reads the broken word and
    completes ECC_ERROR with both copies unchanged. An unused entry's golden word is not read at
    all, and after the golden word is rewritten the commands work again."""
    env, loader = await setup(dut, seed=8103)
    rng = env.rng
    base = DOC6 | (0x00EE << 80)
    routes = [Route(LP_VRF, V6, length, top_prefix(base | rng.getrandbits(80), length), KIND_NEXT_HOP, 20 + n) for n, length in enumerate((70, 88, 99, 110, 127))]
    trie = [Route(LP_VRF, V6, 0, 0, KIND_NEXT_HOP, 2), Route(LP_VRF, V6, 48, base, KIND_NEXT_HOP, 3)]
    await loader.routes(trie + routes)
    placed = dict(enumerate(routes))
    await check_entries(env, placed, "loaded")
    broken = 3
    clean = await read_word(env, MEM_LP_GOLDEN, broken)
    await expect_status(env, mem_inject(MEM_LP_GOLDEN, broken, 5, 140), ST_OK, "inject into the golden word")
    await expect_status(env, mem_inject(MEM_LP_GOLDEN, 10, 0, 1), ST_OK, "inject into an unused golden word")

    def traffic_keys():
        return [key_to(n, LP_VRF, V6, route.prefix | rng.getrandbits(128 - route.length), rng) for route in placed.values() for n in range(8)]

    # Routes below the broken entry
    first = placed[1]
    first.index = 30
    await expect_status(env, route_mod(LP_VRF, V6, first.length, first.prefix, index=30), ST_OK, "modify below the broken entry")
    await expect_status(env, route_add(LP_VRF, V6, placed[0].length, placed[0].prefix, index=31), ST_EXISTS, "add of the route in entry 0")
    gone = placed.pop(2)
    await expect_status(env, route_del(LP_VRF, V6, gone.length, gone.prefix), ST_OK, "delete below the broken entry")

    # Commands that reach the broken entry
    last = placed[4]
    newcomer = Route(LP_VRF, V6, 96, top_prefix(base | rng.getrandbits(80), 96), KIND_NEXT_HOP, 40)
    reaching = [
        (route_mod(LP_VRF, V6, last.length, last.prefix, index=41), "modify above the broken entry"),
        (route_del(LP_VRF, V6, placed[3].length, placed[3].prefix), "delete of the broken entry's route"),
        (newcomer.add(), "add of a new route"),
        (route_del(LP_VRF, V6, gone.length, gone.prefix), "delete of a missing route"),
    ]
    for command, what in reaching:
        await expect_status(env, command, ST_ECC_ERROR, what)
    words = await read_words(env, [(mem, entry) for entry in range(5) for mem in (MEM_LP_GOLDEN, MEM_LP_ARRAY)])
    for (mem, entry), word in words.items():
        route = placed.get(entry)
        want = 0 if route is None else lp_entry(route.vrf, route.length, route.prefix, hop(route.index))
        if (mem, entry) == (MEM_LP_GOLDEN, broken):
            assert word.uncorrectable and (word.data, word.check) != (clean.data, clean.check), "the broken golden word changed"
        else:
            assert (word.data, word.syndrome) == (want, 0), f"memory {mem} entry {entry} holds {word.data:#x} after the aborts, expected {want:#x}"
    assert await env.csr_read(CSR_LONG_PREFIX_ROUTES) == 4
    env.send_keys(traffic_keys())
    await env.drain()

    # Golden word rewritten: the add takes the hole and the modify lands
    await expect_status(env, mem_write(MEM_LP_GOLDEN, broken, clean.data, check=clean.check, encode=False), ST_OK, "golden rewrite")
    await expect_status(env, newcomer.add(), ST_OK, "add after the rewrite")
    placed[2] = newcomer
    last.index = 41
    await expect_status(env, route_mod(LP_VRF, V6, last.length, last.prefix, index=41), ST_OK, "modify after the rewrite")
    await check_entries(env, placed, "after the rewrite", skip={(MEM_LP_GOLDEN, 10)})
    env.send_keys(traffic_keys())
    await finish(env)


# COUNTERS
HOT_NET = ipv4(10, 1, 0, 0)
HOT_HOP = 5
HOT_RULE = 77
ACL_TABLE = 9


def rule_lane(rules, row):
    """ACL_RULE commands for IPv4 rules by slot (two per lane)."""
    lanes = {}
    for rule in rules:
        lanes[rule.slot // 2] = lanes.get(rule.slot // 2, 0) | (rule.encode() << (256 * (rule.slot % 2)))
    return [acl_rule(lane, row, V4, word) for lane, word in sorted(lanes.items())]


async def leaf_root(loader, table, version, row, rules, default=AclAction()):
    """A root that is itself a leaf holding rules in its row."""
    mask = sum(1 << rule.slot for rule in rules)
    root = AclRoot(valid=1, family=V4, default_action=default, node=acl_leaf(row, mask))
    await loader.run(rule_lane(rules, row) + [acl_root(table, version, root.encode(), rules=tuple(rules))])


def hot_maker(rng, nets, vrf=0, classes=(0,)):
    state = {"tag": 0}

    def make():
        state["tag"] += 1
        net = rng.choice(nets)
        key = key_to(state["tag"], vrf, V4, net | rng.getrandbits(16), rng, rng.choice(classes))
        return key

    return make


@cocotb.test()
async def routes_counter_clear_burst(dut):
    """A next-hop counter and a rule counter hit by every key, read in bursts of back-to-back
    COUNTER_READs with and without clear. Each read returns exactly the keys below its commit
    point since the last clear or MEM_WRITE. Packets and bytes wrap each on its own."""
    env, loader = await setup(dut, seed=8104)
    rng = env.rng
    await loader.routes([Route(0, V4, 16, HOT_NET, KIND_NEXT_HOP, HOT_HOP), Route(0, V4, 0, 0, KIND_NEXT_HOP, 2)])
    rule = AclRule(family=V4, rule_id=HOT_RULE, rank=0, action=AclAction(count=1, qos=3), dst_prefix=HOT_NET, dst_len=16)
    await leaf_root(loader, ACL_TABLE, 0, 3, [rule])
    await env.set_profile(0, profile_word(acl4_enable=1, acl4_table=ACL_TABLE))
    ledger = Ledger(env)
    nh, rc = (MEM_NH_COUNTER, HOT_HOP), (MEM_RULE_COUNTER, HOT_RULE)

    traffic = Traffic(env, hot_maker(rng, [HOT_NET]), depth=64).start()
    await env.wait_until(lambda: env.sb.keys_accepted > 200, 5_000, "key flow")

    # Bytes about to wrap on the next hop, packets on the rule
    near = (1 << 64) - 1500
    record = (await env.run_commands([mem_write(*nh, 7 | (near << 64))]))[0]
    ledger.written(nh, record.completion.commit_point, 7, near)
    record = (await env.run_commands([mem_write(*rc, ((1 << 64) - 2) | (900 << 64))]))[0]
    ledger.written(rc, record.completion.commit_point, (1 << 64) - 2, 900)

    patterns = [
        [(nh, False), (nh, True), (nh, True), (rc, False), (nh, False), (rc, True), (rc, True), (nh, True)],
        [(rc, True), (nh, True), (rc, True), (nh, True), (rc, True), (nh, True)],
        [(nh, False), (nh, False), (nh, True), (nh, False), (rc, False), (rc, True), (rc, False)],
    ]
    wrapped = {nh: False, rc: False}
    for number, pattern in enumerate(patterns * 2):
        commands = [counter_read(*where, clear=clear, tag=0x4000 + 16 * number + n) for n, (where, clear) in enumerate(pattern)]
        records = await env.run_commands(commands)
        for record in records:
            await ledger.check(record)
            where = ((record.command.payload & 0x3F), (record.command.payload >> 8) & 0xFFFFFF)
            packets, byte_count = record.completion.counter_value()
            if where == nh and number == 0 and byte_count < near:
                wrapped[nh] = True
            if where == rc and number == 0 and packets < (1 << 63):
                wrapped[rc] = True
        await env.clocks(rng.randint(0, 120))
    await traffic.stop()
    finals = await read_all(env, ledger, [counter_read(*nh, clear=True), counter_read(*rc, clear=True), counter_read(*nh), counter_read(*rc)])
    assert finals[2:] == [0, 0], f"reads after the last clear with no traffic counted {finals[2:]} keys"
    assert wrapped[nh] and wrapped[rc], f"no read saw the counts wrap: {wrapped}"
    await finish(env, ledger)


@cocotb.test()
async def routes_counter_replaced(dut):
    """Trie, host and long-prefix routes whose next hop is modified, a host route deleted and
    added again, and an ECMP member slot rewritten, all under traffic, with counter reads in
    between. Every key counts on the next hop that its result shows, so the counters of the old
    and the new next hop split exactly at each commit point."""
    env, loader = await setup(dut, seed=8105)
    rng = env.rng
    trie_net = ipv4(10, 3, 0, 0)
    host = ipv4(10, 3, 0, 77)
    ecmp_net = ipv4(10, 4, 0, 0)
    lp_prefix = top_prefix(DOC6 | (0x00AB << 80) | rng.getrandbits(80), 80)
    await loader.run([ecmp_member(0, 41), ecmp_member(1, 42), ecmp_group(1, 0, 2)])
    routes = [
        Route(0, V4, 0, 0, KIND_NEXT_HOP, 2),
        Route(0, V6, 0, 0, KIND_NEXT_HOP, 3),
        Route(0, V4, 16, trie_net, KIND_NEXT_HOP, 11),
        Route(0, V4, 32, host, KIND_NEXT_HOP, 21),
        Route(0, V6, 80, lp_prefix, KIND_NEXT_HOP, 31),
        Route(0, V4, 16, ecmp_net, KIND_ECMP, 1),
    ]
    await loader.routes(routes)
    regions = [(0, V4, trie_net, 16), (0, V4, host, 32), (0, V4, host, 32), (0, V6, lp_prefix, 80), (0, V4, ecmp_net, 16)]
    traffic = Traffic(env, AimedKeys(rng, regions, tag_base=1), depth=64).start()
    await env.wait_until(lambda: env.sb.keys_accepted > 200, 5_000, "key flow")

    hops = [2, 3, 11, 12, 21, 22, 23, 31, 32, 41, 42, 43]
    ledger = Ledger(env)
    changes = [
        [route_mod(0, V4, 16, trie_net, index=12), route_mod(0, V4, 32, host, index=22)],
        [route_mod(0, V6, 80, lp_prefix, index=32), ecmp_member(1, 43)],
        [route_del(0, V4, 32, host), route_mod(0, V4, 16, trie_net, index=11)],
        [route_add(0, V4, 32, host, index=23), ecmp_member(1, 42), route_mod(0, V6, 80, lp_prefix, index=31)],
        [route_mod(0, V4, 32, host, index=21), ecmp_member(0, 43), route_mod(0, V4, 16, trie_net, index=12)],
    ]
    for number, group in enumerate(changes * 2):
        commands = []
        for command in group:
            commands.append(command)
            index = rng.choice(hops)
            commands.append(counter_read(MEM_NH_COUNTER, index, clear=rng.random() < 0.5))
        records = await env.run_commands(commands)
        for record in records:
            if record.command.opcode == OP_COUNTER_READ:
                await ledger.check(record)
            else:
                assert record.completion.status == ST_OK, f"{record.command} completed {record.completion.status_name}"
        await env.clocks(rng.randint(50, 300))
    await traffic.stop()
    totals = await read_all(env, ledger, [counter_read(MEM_NH_COUNTER, index, clear=True) for index in hops])
    env.log.info("counted keys since the last clear per next hop: %s", dict(zip(hops, totals)))
    forwarded = [record.result.next_hop for record in env.sb.records if record.result.status == RES_FORWARD]
    for index in (11, 12, 21, 22, 23, 31, 32, 41, 42, 43):
        assert index in forwarded, f"no key went to next hop {index}, so its side of a change was not tried"
    await finish(env, ledger)


@cocotb.test()
async def routes_counter_acl_switch(dut):
    """A counted rule replaced by ACL_SWITCH under traffic: version 0 counts rule 10, and
    version 1 denies with rule 11 counted and holds rule 10 uncounted. Keys with route lookup
    disabled (BYPASS), keys of a VRF without routes (NO_ROUTE) and denied keys count on their
    rule too, and only forwarded keys count on a next hop."""
    env, loader = await setup(dut, seed=8106)
    rng = env.rng
    net = ipv4(10, 5, 0, 0)
    table = 12
    await loader.routes([Route(0, V4, 16, net, KIND_NEXT_HOP, 6)])
    counted = AclRule(family=V4, rule_id=10, rank=0, action=AclAction(count=1, qos=1), dst_prefix=net, dst_len=16, slot=0)
    denying = AclRule(family=V4, rule_id=11, rank=0, action=AclAction(count=1, deny=1, qos=2), dst_prefix=net, dst_len=16, slot=0)
    silent = AclRule(family=V4, rule_id=10, rank=1, action=AclAction(qos=3), dst_prefix=net, dst_len=16, slot=1)
    await leaf_root(loader, table, 0, 3, [counted])
    await leaf_root(loader, table, 1, 4, [denying, silent])
    await env.set_profile(0, profile_word(acl4_enable=1, acl4_table=table))
    await env.set_profile(1, profile_word(route_enable=0, acl4_enable=1, acl4_table=table))

    state = {"tag": 0}

    def make():
        state["tag"] += 1
        vrf = 7 if rng.random() < 0.2 else 0
        return key_to(state["tag"], vrf, V4, net | rng.getrandbits(16), rng, rng.choice((0, 0, 1)))

    traffic = Traffic(env, make, depth=64).start()
    await env.wait_until(lambda: env.sb.keys_accepted > 200, 5_000, "key flow")
    ledger = Ledger(env)
    watched = [(MEM_RULE_COUNTER, 10), (MEM_RULE_COUNTER, 11), (MEM_NH_COUNTER, 6)]
    for number in range(10):
        commands = [acl_switch(table)]
        for where in rng.sample(watched, 2):
            commands.append(counter_read(*where, clear=rng.random() < 0.5))
        records = await env.run_commands(commands)
        assert records[0].completion.status == ST_OK
        for record in records[1:]:
            await ledger.check(record)
        await env.clocks(rng.randint(40, 250))
    await traffic.stop()
    await read_all(env, ledger, [counter_read(*where, clear=True) for where in watched])

    # Every status counted on its rule
    statuses = {}
    for record in env.sb.records:
        result = record.result
        if result.acl_hit and result.acl_count:
            statuses.setdefault(result.status, set()).add(result.rule_id)
    env.log.info("counted rules per status: %s", statuses)
    for status in (RES_FORWARD, RES_BYPASS, RES_NO_ROUTE, RES_DENY):
        assert status in statuses, f"no key of status {status} hit a counted rule"
    for status, rules in ((RES_DENY, {11}), (RES_BYPASS, {10}), (RES_NO_ROUTE, {10}), (RES_FORWARD, {10})):
        assert statuses[status] == rules, f"status {status} counted on rules {statuses[status]}, expected {rules}"
    await finish(env, ledger)


@cocotb.test()
async def routes_counter_redirect(dut):
    """Counted rules that redirect to a next hop and to an ECMP group, a counted rule over an ECMP
    route, an uncounted rule and a counted default action, with one member next hop of each group
    uncorrectable. Redirected keys must count on the target's next hop and not on their route's,
    keys that end in LOOKUP_ERROR on no rule and no next hop, and neither the uncounted rule nor
    the default action on any rule."""
    env, loader = await setup(dut, seed=8108)
    rng = env.rng
    table = 14
    nets = [ipv4(10, 6, 0, 0), ipv4(10, 6, 128, 0), ipv4(10, 7, 0, 0), ipv4(10, 8, 0, 0), ipv4(10, 9, 0, 0)]
    await loader.run([ecmp_member(0, 40), ecmp_member(1, 41), ecmp_group(2, 0, 2), ecmp_member(2, 50), ecmp_member(3, 51), ecmp_group(3, 2, 2)])
    await loader.routes([
        Route(0, V4, 0, 0, KIND_NEXT_HOP, 2),
        Route(0, V4, 16, nets[0], KIND_NEXT_HOP, 6),
        Route(0, V4, 16, nets[2], KIND_ECMP, 3),
        Route(0, V4, 16, nets[3], KIND_NEXT_HOP, 8),
        Route(0, V4, 16, nets[4], KIND_NEXT_HOP, 19),
    ])
    rules = [
        AclRule(family=V4, rule_id=20, rank=0, action=AclAction(count=1, redirect=1, qos=1, target=hop(9)), dst_prefix=nets[0], dst_len=17, slot=0),
        AclRule(family=V4, rule_id=21, rank=0, action=AclAction(count=1, redirect=1, qos=2, target=(KIND_ECMP << 16) | 2), dst_prefix=nets[1], dst_len=17, slot=1),
        AclRule(family=V4, rule_id=22, rank=0, action=AclAction(count=1, qos=3), dst_prefix=nets[2], dst_len=16, slot=2),
        AclRule(family=V4, rule_id=23, rank=0, action=AclAction(qos=4), dst_prefix=nets[3], dst_len=16, slot=3),
    ]
    await leaf_root(loader, table, 0, 5, rules, default=AclAction(count=1, qos=5))
    await env.set_profile(0, profile_word(acl4_enable=1, acl4_table=table))
    await env.set_profile(1, profile_word(route_enable=0, acl4_enable=1, acl4_table=table))
    for index in (41, 51):
        await expect_status(env, mem_inject(MEM_NEXT_HOP, index, 4, 17), ST_OK, f"inject into next hop {index}")

    state = {"tag": 0}

    def make():
        state["tag"] += 1
        net = rng.choice(nets)
        low = rng.getrandbits(15 if net in nets[:2] else 16)
        return key_to(state["tag"], 0, V4, net | low, rng, rng.choice((0, 0, 0, 1)))

    traffic = Traffic(env, make, depth=64).start()
    await env.wait_until(lambda: env.sb.keys_accepted > 200, 5_000, "key flow")
    ledger = Ledger(env)
    watched = [(MEM_RULE_COUNTER, index) for index in (0, 20, 21, 22, 23)]
    watched += [(MEM_NH_COUNTER, index) for index in (0, 2, 6, 8, 9, 19, 40, 41, 50, 51)]
    for number in range(8):
        picked = rng.sample(watched, 5)
        await read_all(env, ledger, [counter_read(*where, clear=rng.random() < 0.5, tag=0x4800 + 8 * number + n) for n, where in enumerate(picked)])
        await env.clocks(rng.randint(40, 250))
    await traffic.stop()
    await read_all(env, ledger, [counter_read(*where, clear=True) for where in watched])

    # Every case was met, and the silent counters stayed silent
    records = env.sb.records
    totals = {where: sum(1 for record in records if counts(record, where)) for where in watched}
    env.log.info("counted keys per counter over the run: %s", totals)
    for where in ((MEM_RULE_COUNTER, 0), (MEM_RULE_COUNTER, 23), (MEM_NH_COUNTER, 0), (MEM_NH_COUNTER, 6), (MEM_NH_COUNTER, 41), (MEM_NH_COUNTER, 51)):
        assert totals[where] == 0, f"{totals[where]} results count on {where}"
    for where in ((MEM_RULE_COUNTER, 20), (MEM_RULE_COUNTER, 21), (MEM_RULE_COUNTER, 22), (MEM_NH_COUNTER, 9), (MEM_NH_COUNTER, 40), (MEM_NH_COUNTER, 50), (MEM_NH_COUNTER, 8), (MEM_NH_COUNTER, 19)):
        assert totals[where] > 20, f"only {totals[where]} results count on {where}"

    def seen(net, length, condition):
        return sum(1 for record in records if top_prefix(record.key.dst_addr, length, 32) == net and condition(record.key, record.result))

    redirected = seen(nets[0], 17, lambda key, result: (result.status, result.source, result.next_hop) == (RES_FORWARD, SRC_REDIRECT, 9) and key.ingress_class == 1)
    errors = [seen(net, length, lambda key, result: result.status == RES_LOOKUP_ERROR and not result.acl_hit) for net, length in ((nets[1], 17), (nets[2], 16))]
    defaults = seen(nets[4], 16, lambda key, result: result.status == RES_FORWARD and not result.acl_hit and result.qos == 5)
    env.log.info("bypassed keys redirected to 9: %d, LOOKUP_ERROR after a counted rule: %s, default action: %d", redirected, errors, defaults)
    assert redirected > 10 and min(errors) > 10 and defaults > 20
    await finish(env, ledger)
