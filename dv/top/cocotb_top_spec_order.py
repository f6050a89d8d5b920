import bisect

import cocotb
from cocotb.triggers import FallingEdge

from builder import Route, TableLoader, colliding_host_addresses, random_next_hop
from cocotb_top_spec_tables import read_log, train
from cocotb_top_unit_faults import holders, read_buckets
from env import UaruEnv
from pin_access import EdgeLog, PinCsr
from review_support import AimedKeys, PlantedModel, Traffic, check_counters, double_error, find_trie_node, ipv4, key_to, node_fields, read_word
from review_support import stall_phases
from uaru_model import acl_root, host_buckets, malformed, mem_read, nh_write, profile_word, route_add, route_del, route_mod, sync
from uaru_model.acl import AclAction, AclRoot, acl_leaf
from uaru_model.consts import (
    CSR_CUCKOO_MOVES,
    CSR_MOVE_LIMIT,
    CSR_PROFILE_BASE,
    CSR_STATUS,
    FAMILY_IPV4,
    FAMILY_IPV6,
    KIND_NEXT_HOP,
    LATENCY,
    MEM_ACL_LANE0,
    MEM_ACL_ROOT,
    MEM_LP_ARRAY,
    MEM_NEXT_HOP,
    MEM_NH_COUNTER,
    MEM_ROUTE_RESULT,
    MEM_TRIE_ROOT,
    PROFILE_RESET,
    RES_BYPASS,
    RES_FORWARD,
    SIZES,
    ST_BAD_COMMAND,
    ST_EXISTS,
    ST_NOT_FOUND,
    ST_OK,
    ST_TABLE_FULL,
    STATUS_CMD_BUSY,
    STATUS_CPL_STALLED,
)
from uaru_model.hostlp import host_slot_mem
from uaru_model.route_tables import OP_ROUTE_ADD, HostTable

V4 = FAMILY_IPV4
V6 = FAMILY_IPV6
HOST_BUCKETS = SIZES["small"]["host_buckets"]
CSR_BUCKET_BUDGET = 0x01C
MOVE_LIMIT_RESET = 8
BUCKET_BUDGET_RESET = 64
# Keys whose table reads end before the completion: past stage L - 8, as the scoreboard takes it
READ_STAGES = LATENCY - 8


# SETUP
async def setup(dut, seed, planted=False, **options):
    env = UaruEnv(dut, size="small", seed=seed, **options)
    log = EdgeLog(dut, env)
    await env.start()
    if planted:
        model = PlantedModel(env.size, **env.model_options)
        env.model = model
        env.sb.model = model
    loader = TableLoader(env)
    await loader.next_hops({index: random_next_hop(env.rng) for index in range(1, 17)})
    return env, log, loader


async def finish(env):
    await env.drain()
    await check_counters(env)
    env.finish()


def hop(index):
    return (KIND_NEXT_HOP << 16) | index


# COMMIT POINTS OF COMMANDS THAT CHANGE NOTHING
HOST_ADDRESS = ipv4(10, 200, 0, 1)
V6_REGION = 0x2001_0DB8_00AA << 80
LP_ROUTE = V6_REGION | (0xBB << 64)  # /80 under the /48
ORDER_ROUTES = [
    Route(0, V4, 0, 0, KIND_NEXT_HOP, 1),
    Route(0, V4, 8, ipv4(10, 0, 0, 0), KIND_NEXT_HOP, 2),
    Route(0, V4, 16, ipv4(10, 1, 0, 0), KIND_NEXT_HOP, 3),
    Route(0, V4, 32, HOST_ADDRESS, KIND_NEXT_HOP, 4),
    Route(0, V6, 48, V6_REGION, KIND_NEXT_HOP, 5),
]
ORDER_REGIONS = [(0, V4, ipv4(10, 0, 0, 0), 8), (0, V4, HOST_ADDRESS, 32), (0, V6, V6_REGION, 48), (0, V6, LP_ROUTE, 80)]


def unchanged_commands(tag):
    """(command, status) of commands that read the loaded tables and change nothing."""
    return [
        (route_del(0, V4, 16, ipv4(10, 9, 0, 0), tag=tag), ST_NOT_FOUND),
        (route_add(0, V4, 8, ipv4(10, 0, 0, 0), index=2, tag=tag + 1), ST_EXISTS),
        (route_add(0, V4, 0, 0, index=6, tag=tag + 2), ST_EXISTS),
        (route_mod(0, V4, 24, ipv4(10, 1, 2, 0), index=3, tag=tag + 3), ST_NOT_FOUND),
        (route_del(0, V4, 32, HOST_ADDRESS + 1, tag=tag + 4), ST_NOT_FOUND),
        (route_add(0, V4, 32, HOST_ADDRESS, index=7, tag=tag + 5), ST_EXISTS),
        (route_del(0, V6, 48, V6_REGION ^ (1 << 80), tag=tag + 6), ST_NOT_FOUND),
        (route_add(0, V6, 80, LP_ROUTE, index=8, tag=tag + 7), ST_EXISTS),
        (route_del(0, V6, 96, LP_ROUTE | (1 << 40), tag=tag + 8), ST_NOT_FOUND),
        (sync(tag=tag + 9), ST_OK),
        (mem_read(MEM_NEXT_HOP, 1, tag=tag + 10), ST_OK),
    ]


def refused_commands(tag):
    """(command, status) of commands that make no table access: refused ones, and long-prefix
    commands while no entry is in use, which read no golden word."""
    return [
        (route_add(0, V4, 33, ipv4(10, 0, 0, 0), index=2, tag=tag), ST_BAD_COMMAND),
        (malformed(sync(tag=tag + 1), beats=2), ST_BAD_COMMAND),
        (mem_read(44, 0, tag=tag + 2), ST_BAD_COMMAND),
        (nh_write(SIZES["small"]["next_hop"], 0, tag=tag + 3), ST_BAD_COMMAND),
        (route_del(0, V6, 80, LP_ROUTE, tag=tag + 4), ST_NOT_FOUND),
        (route_mod(0, V6, 100, LP_ROUTE, index=3, tag=tag + 5), ST_NOT_FOUND),
    ]


def bubble_numbers(sb, first, last):
    """Key numbers of the bubbles from cycle first to last. Every cycle without an accepted key
    is a bubble, and it carries the number of keys accepted before it."""
    cycles = sb.accept_cycles
    index = bisect.bisect_left(cycles, first)
    numbers = set()
    for cycle in range(first, last + 1):
        if index < len(cycles) and cycles[index] == cycle:
            index += 1
        else:
            numbers.add(index)
    return numbers


def check_unchanged_point(env, record, label):
    """The commit point of a command that changed nothing is the key number of the bubble that
    made its last access: at or above the keys of L cycles before its last beat, a bubble's
    number, and low enough that every key below it was past its table reads at the completion."""
    sb = env.sb
    point = record.completion.commit_point
    assert point >= record.commit_floor, (
        f"{label}: commit point {point} below the {record.commit_floor} keys accepted L cycles before its last beat"
    )
    numbers = bubble_numbers(sb, record.last_beat_cycle - 2 * LATENCY, record.presented_cycle)
    assert point in numbers, (
        f"{label}: commit point {point} is no bubble's key number between cycles {record.last_beat_cycle - 2 * LATENCY} "
        f"and {record.presented_cycle} (nearest {sorted(numbers, key=lambda n: abs(n - point))[:3]})"
    )
    if point:
        last_key = sb.accept_cycles[point - 1]
        assert record.presented_cycle >= last_key + READ_STAGES, (
            f"{label}: completion valid in cycle {record.presented_cycle}, {record.presented_cycle - last_key} "
            f"cycles after key {point - 1} below its commit point"
        )


def check_statuses(records, wanted, label):
    for record, (_, status) in zip(records, wanted):
        assert record.completion.status == status, (
            f"{label}: {record.command} completed {record.completion.status_name}, expected status {status}"
        )


@cocotb.test()
async def order_unchanged_commit(dut):
    """Commit points of route commands that find EXISTS or NOT_FOUND, of SYNC, MEM_READ and
    refused commands. With no key in flight every one that reads a table must report the keys
    accepted so far, and one that reads nothing 0. Under full key rate each must be the number of
    a bubble within the window of the ordering rules."""
    env, _, loader = await setup(dut, seed=4301)
    rng = env.rng
    await loader.routes(ORDER_ROUTES)
    traffic = Traffic(env, AimedKeys(rng, ORDER_REGIONS), depth=64).start()
    await env.clocks(300)

    # No access at all
    wanted = refused_commands(0x4300)
    records = await env.run_commands([command for command, _ in wanted])
    check_statuses(records, wanted, "no access")
    for record in records:
        assert record.completion.commit_point == 0, (
            f"{record.command} made no table access, commit point {record.completion.commit_point}, expected 0"
        )

    # Quiet pipeline: every bubble carries the same key number
    await traffic.stop()
    await env.clocks(2 * LATENCY)
    quiet = env.sb.keys_accepted
    await loader.routes([Route(0, V6, 80, LP_ROUTE, KIND_NEXT_HOP, 6)])
    wanted = unchanged_commands(0x4310) + refused_commands(0x4320)[:4]
    records = await env.run_commands([command for command, _ in wanted])
    check_statuses(records, wanted, "quiet")
    assert env.sb.keys_accepted == quiet
    for record, (_, status) in zip(records, wanted):
        want = 0 if status == ST_BAD_COMMAND else quiet
        assert record.completion.commit_point == want, (
            f"quiet: {record.command} completed {record.completion.status_name} at commit point "
            f"{record.completion.commit_point}, expected {want} with {quiet} keys accepted and none since"
        )

    # Full key rate
    traffic = Traffic(env, AimedKeys(rng, ORDER_REGIONS), depth=64).start()
    await env.clocks(300)
    checked = 0
    for round_number in range(3):
        wanted = unchanged_commands(0x4340 + 16 * round_number)
        records = await env.run_commands([command for command, _ in wanted])
        check_statuses(records, wanted, "traffic")
        for record in records:
            check_unchanged_point(env, record, f"traffic round {round_number}: {record.command}")
            checked += 1
        env.log.info("round %d commit points %s", round_number, [r.completion.commit_point for r in records])
    await traffic.stop()
    env.log.info("%d commit points checked under traffic", checked)
    await finish(env)


# PROFILE SWITCH
PROFILE_CLASS = 1
OVERRIDE_VRF = 5
# (value, AW delay, W delay) of each write, in cycles from the first presentation
SWITCHES = [
    (profile_word(vrf=OVERRIDE_VRF, vrf_override=1), 0, 0),
    (profile_word(route_enable=0), 0, 3),
    (PROFILE_RESET, 4, 0),
    (profile_word(vrf=OVERRIDE_VRF, vrf_override=1), 2, 5),
    (profile_word(route_enable=0), 7, 1),
]
SWITCH_SPAN = 24  # keys checked on each side of a switch


def profile_outcome(value):
    """(status, next hop) of a 10.0.0.0/8 key of VRF 0 under the profile value."""
    if not (value >> 9) & 1:
        return RES_BYPASS, 0
    if (value >> 8) & 1 and value & 0xFF == OVERRIDE_VRF:
        return RES_FORWARD, 2
    return RES_FORWARD, 1


@cocotb.test()
async def order_profile_switch(dut):
    """PROFILE writes under one key per clock, with the AW and W handshakes apart in either order
    and one write held behind the previous write's B response. Every key accepted before the
    cycle in which the write takes effect must use the old profile, and every later key the new
    one, so the switch is exact and monotonic."""
    env, log, loader = await setup(dut, seed=4302)
    rng = env.rng
    pins = PinCsr(dut, env, log)
    await loader.routes([Route(0, V4, 8, ipv4(10, 0, 0, 0), KIND_NEXT_HOP, 1), Route(OVERRIDE_VRF, V4, 8, ipv4(10, 0, 0, 0), KIND_NEXT_HOP, 2)])
    tags = iter(range(1 << 30))
    traffic = Traffic(env, lambda: key_to(next(tags), 0, V4, ipv4(10, 0, 0, 0) | rng.getrandbits(24), rng, PROFILE_CLASS), depth=64)
    traffic.start()
    await env.clocks(200)
    address = CSR_PROFILE_BASE + 4 * PROFILE_CLASS

    def taken(record, value):
        point = env.sb.keys_before_cycle(record.effect)
        env.model.set_profile(PROFILE_CLASS, value, point, point)
        assert record.response == 0 and record.b_rise == record.effect + 1, (
            f"PROFILE write: AW {record.aw_edge}, W {record.w_edge}, bvalid rose {record.b_rise}, response {record.response}"
        )

    switches = []
    current = PROFILE_RESET
    for value, aw_after, w_after in SWITCHES:
        record = await pins.write(address, value, aw_after=aw_after, w_after=w_after)
        taken(record, value)
        switches.append((record, current, value, f"AW +{aw_after} W +{w_after}"))
        current = value
        await env.clocks(rng.randint(30, 50))

    # A write behind a held B response takes effect after that response
    await FallingEdge(dut.clk)
    base = len(log.edges["b"])
    env.csr.write_if.b_channel.pause = True
    first_value, second_value = profile_word(vrf=OVERRIDE_VRF, vrf_override=1), PROFILE_RESET
    held = cocotb.start_soon(pins.write(address, first_value, b_index=base))
    await env.wait_until(lambda: str(dut.s_csr_axil_bvalid.value) == "1", 64, "bvalid of the held write")
    second = cocotb.start_soon(pins.write(address, second_value, at=env.cycle + 2, b_index=base + 1))
    await env.clocks(5)
    env.csr.write_if.b_channel.pause = False
    held_record = await held
    record = await second
    taken(held_record, first_value)
    taken(record, second_value)
    assert max(record.aw_edge, record.w_edge) < held_record.b_edge, (
        f"second write's handshakes at {record.aw_edge} and {record.w_edge}, after the held B at {held_record.b_edge}: the case cannot aim"
    )
    switches.append((held_record, current, first_value, "held B response"))
    switches.append((record, first_value, second_value, "behind a held B response"))
    await traffic.stop()

    # Each switch from the keys around it, up to the neighbouring switches
    records = env.sb.records
    accepted = {r.accept_cycle for r in records}
    effects = [record.effect for record, _, _, _ in switches]
    for number, (record, old, new, label) in enumerate(switches):
        assert record.effect - 1 in accepted and record.effect in accepted, (
            f"{label}: no key accepted in cycle {record.effect - 1} or {record.effect}, the switch cannot be placed"
        )
        first = max(record.effect - SWITCH_SPAN, effects[number - 1] if number else 0)
        last = min(record.effect + SWITCH_SPAN, effects[number + 1] - 1 if number + 1 < len(effects) else 1 << 62)
        seen = []
        for key_record in records:
            if not first <= key_record.accept_cycle <= last:
                continue
            offset = key_record.accept_cycle - record.effect
            want = profile_outcome(new if offset >= 0 else old)
            got = (key_record.result.status, key_record.result.next_hop)
            assert got == want, (
                f"{label}: key accepted {offset:+d} cycles from the write's effect (AW {record.aw_edge}, W {record.w_edge}) "
                f"gave {got}, expected {want} of the {'new' if offset >= 0 else 'old'} profile"
            )
            seen.append(offset)
        assert min(seen) < 0 <= max(seen), f"{label}: keys checked at offsets {min(seen)} to {max(seen)}"
    await finish(env)


# MOVE_LIMIT AND BUCKET_BUDGET AGAINST A RUNNING INSERT
LIMIT_VRF = 9
CLUSTER_HELD = 23  # routes in the 24 slots of a cluster's six buckets
CLUSTER_HOP = 3


def insert(table, address, move_limit, budget, apply=False):
    """(status, moves, buckets read) of the specification's insert of address at the given
    register values."""
    trial = table if apply else table.copy()
    status, _, moves, reads = trial.command(OP_ROUTE_ADD, V4, LIMIT_VRF, address, hop(CLUSTER_HOP), move_limit, budget)
    return status, moves, reads


def least(table, address, register):
    """Smallest value of register with which the insert completes OK. The search is breadth
    first whatever the budget, so the least budget is the bucket count of the widest search."""
    if register == CSR_BUCKET_BUDGET:
        status, _, reads = insert(table, address, MOVE_LIMIT_RESET, 255)
        return reads if status == ST_OK else None
    for value in range(16):
        if insert(table, address, value, BUCKET_BUDGET_RESET)[0] == ST_OK:
            return value
    return None


class Cluster:
    """Routes of three way-0 and three way-1 buckets, which hash into no other bucket, filled
    to 23 routes by the model's placement."""

    def __init__(self, rng, table, number):
        ways0 = {3 * number, 3 * number + 1, 3 * number + 2}
        ways1 = {63 - 3 * number, 62 - 3 * number, 61 - 3 * number}
        self.buckets = [(0, bucket) for bucket in sorted(ways0)] + [(1, bucket) for bucket in sorted(ways1)]
        self.spare = colliding_host_addresses(rng, LIMIT_VRF, HOST_BUCKETS, ways0, ways1, 60)
        self.held = []
        while len(self.held) < CLUSTER_HELD:
            address = self.spare.pop(0)
            if insert(table, address, MOVE_LIMIT_RESET, BUCKET_BUDGET_RESET, apply=True)[0] == ST_OK:
                self.held.append(address)

    def needs(self, table, register):
        """{spare address: least register value that lets it in}."""
        found = {}
        for address in self.spare:
            value = least(table, address, register)
            if value is not None:
                found[address] = value
        return found


def pick_pair(table, clusters, register, floor):
    """Two spare routes of two clusters that need the same least value above floor, the largest
    found, as (value, first cluster, first route, second cluster, second route)."""
    best = None
    needs = [cluster.needs(table, register) for cluster in clusters]
    for one in range(len(clusters)):
        for two in range(len(clusters)):
            if one == two:
                continue
            for first, value in needs[one].items():
                if value <= floor or (best is not None and value <= best[0]):
                    continue
                second = [address for address, other in needs[two].items() if other == value]
                if second:
                    best = (value, one, first, two, second[0])
    return best


async def status_poll(env, want, limit, what):
    for _ in range(limit):
        status = await env.csr_read(CSR_STATUS)
        if want(status):
            return status
    raise AssertionError(f"STATUS never showed {what} in {limit} reads")


async def written_during(env, register, start, written, routes, tag):
    """Two inserts back to back behind four SYNCs on a held completion port, with register at
    start. The write of written is made once STATUS shows the first insert running, and STATUS
    must still show it running after the write, while the second waits for a place in the
    completion queue. Returns the two records."""
    assert await env.csr_write(register, start) == 0
    env.set_completion_backpressure(stall_phases(1 << 40, 0))
    syncs = [env.send_command(sync(tag=tag + number)) for number in range(4)]
    await env.wait_until(lambda: all(record.last_beat_cycle is not None for record in syncs), 2_000, "the four SYNCs accepted")
    await status_poll(env, lambda s: s & STATUS_CPL_STALLED and not s & STATUS_CMD_BUSY, 500, "four SYNCs done")
    await env.clocks(2 * LATENCY)
    assert not (await env.csr_read(CSR_STATUS)) & STATUS_CMD_BUSY
    records = [env.send_command(route_add(LIMIT_VRF, V4, 32, address, index=CLUSTER_HOP, tag=tag + 4 + n)) for n, address in enumerate(routes)]
    await status_poll(env, lambda s: s & STATUS_CMD_BUSY, 500, "the first insert running")
    write_cycle = env.cycle
    assert await env.csr_write(register, written) == 0
    status = await env.csr_read(CSR_STATUS)
    assert status & STATUS_CMD_BUSY, f"the first insert ended before the write, STATUS {status:#x}: the case cannot aim"
    await status_poll(env, lambda s: not s & STATUS_CMD_BUSY, 5_000, "the first insert done")
    assert records[1].last_beat_cycle is not None and records[1].last_beat_cycle < write_cycle, "the second insert was not accepted before the write"
    assert not records[0].done.is_set()
    env.set_completion_backpressure(None)
    await env.wait_until(lambda: all(record.done.is_set() for record in records), 40_000, "the two inserts")
    return records


async def check_clusters(env, table, clusters, label):
    """Host slots read back against the model's placement."""
    buckets = [where for cluster in clusters for where in cluster.buckets]
    held = holders(await read_buckets(env, buckets, tag=0x4400))
    for way, bucket in buckets:
        for slot in range(4):
            entry = table.slots[way][bucket][slot]
            want = None if entry is None else entry[2]
            got = [address for (vrf, _, address), places in held.items() if (way, bucket, slot) in places]
            assert got == ([] if want is None else [want]), f"{label}: way {way} bucket {bucket} slot {slot} holds {got}, the model {want}"


@cocotb.test()
async def order_insert_limits(dut):
    """Host inserts whose outcome the move limit or the bucket budget decides, chosen by the
    specification's cuckoo search. A write of MOVE_LIMIT or BUCKET_BUDGET while an insert runs must
    leave that insert's outcome as the old value gives it, OK or TABLE_FULL, and decide the next
    insert, accepted before the write, by the new value."""
    env, _, loader = await setup(dut, seed=4303, allow_table_full=True)
    rng = env.rng
    table = HostTable(HOST_BUCKETS)
    clusters = [Cluster(rng, table, number) for number in range(8)]

    # Some draws have no pair, so more clusters are drawn until both pairs are found
    while True:
        moves = pick_pair(table, clusters, CSR_MOVE_LIMIT, 1)
        rest = [cluster for number, cluster in enumerate(clusters) if moves and number not in (moves[1], moves[3])]
        budget = pick_pair(table, rest, CSR_BUCKET_BUDGET, 3)
        if (moves and budget) or 3 * len(clusters) + 3 > HOST_BUCKETS:
            break
        clusters.append(Cluster(rng, table, len(clusters)))
    assert moves, "no two clusters hold routes that need the same move limit above 1"
    assert budget, "no two clusters hold routes that need the same bucket budget above 3"
    used = [clusters[moves[1]], clusters[moves[3]], rest[budget[1]], rest[budget[3]]]
    env.log.info("move limit %d, bucket budget %d decide the inserts", moves[0], budget[0])

    # Fill the four clusters in the model's order
    await loader.routes([Route(LIMIT_VRF, V4, 32, address, KIND_NEXT_HOP, CLUSTER_HOP) for cluster in used for address in cluster.held])
    await check_clusters(env, table, used, "after the fill")
    regions = [(0, V4, ipv4(10, 0, 0, 0), 8)] + [(LIMIT_VRF, V4, a, 32) for c in used for a in c.held[:6] + c.spare[:4]]
    await loader.routes([Route(0, V4, 8, ipv4(10, 0, 0, 0), KIND_NEXT_HOP, 1)])
    traffic = Traffic(env, AimedKeys(rng, regions), depth=64).start()
    await env.clocks(300)

    # (register, start value, written value, first route, second route)
    value, _, first, _, second = moves
    low, high = value - 1, value
    budget_value, _, budget_first, _, budget_second = budget
    steps = [
        (CSR_MOVE_LIMIT, high, low, first, second),
        (CSR_MOVE_LIMIT, low, high, second, second),
        (CSR_BUCKET_BUDGET, budget_value, budget_value - 1, budget_first, budget_second),
        (CSR_BUCKET_BUDGET, budget_value - 1, budget_value, budget_second, budget_second),
    ]
    for number, (register, start, written, one, two) in enumerate(steps):
        name = "MOVE_LIMIT" if register == CSR_MOVE_LIMIT else "BUCKET_BUDGET"
        values = [(start, BUCKET_BUDGET_RESET), (written, BUCKET_BUDGET_RESET)]
        if register == CSR_BUCKET_BUDGET:
            values = [(MOVE_LIMIT_RESET, start), (MOVE_LIMIT_RESET, written)]
        # Both inserts must have the other outcome with the other value, or the case proves nothing
        want_one, moved_one, _ = insert(table, one, *values[0])
        assert want_one != insert(table, one, *values[1])[0]
        after = table.copy()
        insert(after, one, *values[0], apply=True)
        want_two, moved_two, _ = insert(after, two, *values[1])
        assert want_two != insert(after, two, *values[0])[0]
        if register == CSR_BUCKET_BUDGET:
            assert await env.csr_write(CSR_MOVE_LIMIT, MOVE_LIMIT_RESET) == 0
        else:
            assert await env.csr_write(CSR_BUCKET_BUDGET, BUCKET_BUDGET_RESET) == 0
        before = await env.csr_read(CSR_CUCKOO_MOVES)
        records = await written_during(env, register, start, written, [one, two], 0x4500 + 16 * number)
        label = f"{name} {start} written {written} during the first insert"
        got = [record.completion.status for record in records]
        assert got == [want_one, want_two], (
            f"{label}: inserts completed {[r.completion.status_name for r in records]}, expected statuses "
            f"{want_one} by {name} {start} and {want_two} by {name} {written}"
        )
        insert(table, one, *values[0], apply=True)
        insert(table, two, *values[1], apply=True)
        moved = (await env.csr_read(CSR_CUCKOO_MOVES)) - before
        want_moves = (moved_one if want_one == ST_OK else 0) + (moved_two if want_two == ST_OK else 0)
        assert moved == want_moves, f"{label}: CUCKOO_MOVES rose by {moved}, the model's inserts move {want_moves}"
        for record in records:
            if record.completion.status == ST_TABLE_FULL:
                check_unchanged_point(env, record, f"{label}: {record.command}")
        env.log.info("%s: %s", label, [r.completion.status_name for r in records])
    assert await env.csr_write(CSR_MOVE_LIMIT, MOVE_LIMIT_RESET) == 0
    assert await env.csr_write(CSR_BUCKET_BUDGET, BUCKET_BUDGET_RESET) == 0
    await traffic.stop()
    await check_clusters(env, table, used, "after the inserts")
    await finish(env)


# ERROR LOG ORDER
ROOT_VRF, LEVEL_VRF, RESULT_VRF = 20, 21, 22
BAD_HOP, COUNTED_HOP, LEVEL_HOP, RESULT_HOP = 7, 9, 10, 11
ACL_ROOT_TABLE, ACL_LANE_TABLE, LANE_ROW = 20, 21, 3
CLASS_FILLER, CLASS_ACL_ROOT, CLASS_ACL_LANE = 1, 2, 3
BAD_ENTRY = 2  # long-prefix compare entry, not in use
MAX_SPACING = 60
# Access stages of the memories in the architecture note. They only order the spacings tried, so
# that the likeliest comes first, and every spacing up to MAX_SPACING is tried before a pair fails.
STAGES = {"root": 5, "acl root": 5, "long prefix": 6, "level": 8, "host": 10, "lane": 33, "result": 39, "next hop": 47, "counter": 53}
PAIRS = [
    ("level", "result"),
    ("result", "next hop"),
    ("level", "long prefix"),
    ("host", "long prefix"),
    ("long prefix", "acl root"),
    ("acl root", "lane"),
    ("lane", "counter"),
    ("next hop", "counter"),
    ("root", "acl root"),
]
# Kinds as (VRF, family, address, class): each key meets exactly one uncorrectable word
KINDS = {
    "root": (ROOT_VRF, V4, ipv4(10, 1, 0, 5), 0),
    "level": (LEVEL_VRF, V4, ipv4(10, 0, 0, 5), 0),
    "result": (RESULT_VRF, V4, ipv4(10, 0, 0, 5), 0),
    "next hop": (0, V4, ipv4(10, 4, 0, 5), 0),
    "counter": (0, V4, ipv4(10, 6, 0, 5), 0),
    "long prefix": (0, V6, V6_REGION | 5, 0),
    "acl root": (0, V4, ipv4(10, 1, 0, 5), CLASS_ACL_ROOT),
    "lane": (0, V4, ipv4(10, 1, 0, 5), CLASS_ACL_LANE),
}
COMBINED = {("root", "acl root"): (ROOT_VRF, V4, ipv4(10, 1, 0, 5), CLASS_ACL_ROOT)}


def spacings(winner, loser):
    """(first kind, second kind, spacing) to try, the spacing of the stages first."""
    tries = []
    for first, second in ((winner, loser), (loser, winner)):
        expected = STAGES[first] - STAGES[second]
        tries += [(abs(spacing - expected), first, second, spacing) for spacing in range(1, MAX_SPACING + 1)]
    return [(first, second, spacing) for _, first, second, spacing in sorted(tries)]


@cocotb.test()
async def order_errlog_memories(dut):
    """Pairs of keys, each meeting one uncorrectable word, at the spacings that bring both errors
    into the uncorrectable log in one cycle: a trie level against the route results and the
    long-prefix entries, the route results against a next hop, a host slot and an ACL root against
    the long-prefix entries, an ACL root against a rule lane and the trie root, and a rule lane and
    a next hop against a next-hop counter. Where they meet, both must be counted, the overflow
    flag set and the error of the first memory in the log's order logged."""
    env, _, loader = await setup(dut, seed=4304, planted=True)
    rng = env.rng
    model = env.model
    routes = [
        Route(0, V4, 8, ipv4(10, 0, 0, 0), KIND_NEXT_HOP, 2),
        Route(0, V4, 16, ipv4(10, 4, 0, 0), KIND_NEXT_HOP, BAD_HOP),
        Route(0, V4, 16, ipv4(10, 6, 0, 0), KIND_NEXT_HOP, COUNTED_HOP),
        Route(0, V6, 48, V6_REGION, KIND_NEXT_HOP, 5),
        Route(LEVEL_VRF, V4, 8, ipv4(10, 0, 0, 0), KIND_NEXT_HOP, LEVEL_HOP),
        Route(RESULT_VRF, V4, 8, ipv4(10, 0, 0, 0), KIND_NEXT_HOP, RESULT_HOP),
    ]
    await loader.routes(routes)
    lane_root = AclRoot(valid=1, family=V4, default_action=AclAction(qos=1), node=acl_leaf(LANE_ROW, 1))
    await loader.run([acl_root(ACL_LANE_TABLE, 0, lane_root.encode())])
    await env.set_profile(CLASS_FILLER, profile_word(route_enable=0))
    await env.set_profile(CLASS_ACL_ROOT, profile_word(acl4_enable=1, acl4_table=ACL_ROOT_TABLE))
    await env.set_profile(CLASS_ACL_LANE, profile_word(acl4_enable=1, acl4_table=ACL_LANE_TABLE))

    # Trie words on the paths of the level and result keys
    level = await find_trie_node(env, LEVEL_VRF, V4, KINDS["level"][2], 2)
    node = await find_trie_node(env, RESULT_VRF, V4, KINDS["result"][2], 2)
    result_addr = node_fields(node.data)["result_base"]
    result = await read_word(env, MEM_ROUTE_RESULT, result_addr)
    assert result.data & 0x3FFFF == hop(RESULT_HOP), f"result word {result_addr} holds {result.data:#x}, not the /8 route first"

    # A host slot in a bucket of no other key
    kinds = dict(KINDS)
    used = [set(), set()]
    for vrf, family, address, _ in list(kinds.values()) + list(COMBINED.values()):
        for way, bucket in enumerate(host_buckets(vrf, family, address, HOST_BUCKETS)):
            used[way].add(bucket)
    while True:
        host_address = ipv4(10, 9, rng.getrandbits(8), rng.getrandbits(8))
        host_bucket = host_buckets(0, V4, host_address, HOST_BUCKETS)
        if host_bucket[0] not in used[0] and host_bucket[1] not in used[1]:
            break
    kinds["host"] = (0, V4, host_address, 0)
    host_mem = host_slot_mem(0, 3)
    words = {
        "root": (MEM_TRIE_ROOT, ROOT_VRF),
        "level": (level.mem, level.addr),
        "result": (MEM_ROUTE_RESULT, result_addr),
        "next hop": (MEM_NEXT_HOP, BAD_HOP),
        "counter": (MEM_NH_COUNTER, COUNTED_HOP),
        "long prefix": (MEM_LP_ARRAY, BAD_ENTRY),
        "acl root": (MEM_ACL_ROOT, 2 * ACL_ROOT_TABLE),
        "lane": (MEM_ACL_LANE0, LANE_ROW),
        "host": (host_mem, host_bucket[0]),
    }
    next_hop_entry = (await read_word(env, MEM_NEXT_HOP, BAD_HOP)).data
    await loader.run([
        double_error(MEM_TRIE_ROOT, ROOT_VRF, 0),
        double_error(level.mem, level.addr, level.data),
        double_error(MEM_ROUTE_RESULT, result_addr, result.data),
        double_error(MEM_NEXT_HOP, BAD_HOP, next_hop_entry),
        double_error(MEM_NH_COUNTER, COUNTED_HOP, 0),
        double_error(MEM_ACL_ROOT, 2 * ACL_ROOT_TABLE, 0),
        double_error(MEM_ACL_LANE0, LANE_ROW, 0),
        double_error(host_mem, host_bucket[0], 0),
    ])
    model.watch_node(MEM_TRIE_ROOT, ROOT_VRF, ROOT_VRF, V4, 0, 0)
    model.watch_node(level.mem, level.addr, LEVEL_VRF, V4, ipv4(10, 0, 0, 0), 6)
    model.watch_node(MEM_ROUTE_RESULT, result_addr, RESULT_VRF, V4, ipv4(10, 0, 0, 0), 8)
    await env.clocks(300)
    await read_log(env)

    def make(kind, combined=None):
        vrf, family, address, ingress_class = combined or kinds[kind]
        return key_to(rng.getrandbits(16), vrf, family, address, rng, ingress_class)

    def filler():
        return key_to(rng.getrandbits(16), 0, V4, ipv4(10, 1, 0, 5), rng, CLASS_FILLER)

    # The compare entry is repaired from its clean golden word after the first key, so it is
    # planted again before every train that needs it
    async def plant_entry():
        await loader.run([double_error(MEM_LP_ARRAY, BAD_ENTRY, 0)])

    for winner, loser in PAIRS:
        met = None
        tries = [(None, None, 0)] if (winner, loser) in COMBINED else []
        for first, second, spacing in tries + spacings(winner, loser):
            if "long prefix" in ((winner, loser) if first is None else (first, second)):
                await plant_entry()
            if first is None:
                keys = [make(winner, COMBINED[(winner, loser)])]
            else:
                keys = [make(first)] + [filler() for _ in range(spacing - 1)] + [make(second)]
            records, status, entry, counted = await train(env, keys)
            gap = records[-1].accept_cycle - records[0].accept_cycle
            label = f"{winner} against {loser}, " + ("one key" if first is None else f"{first} then {second} {gap} clocks later")
            assert counted == 2, f"{label}: ECC_UNCORRECTABLE +{counted}, expected 2"
            entries, overflow = status & 0xFF, status >> 16 & 1
            if (entries, overflow) == (2, 0):
                continue
            assert (entries, overflow) == (1, 1), f"{label}: ERRLOG_STATUS {status:#x}, expected two entries, or one and the overflow flag"
            assert (entry["mem"], entry["addr"]) == words[winner], (
                f"{label}, met in one cycle: logged memory {entry['mem']} word {entry['addr']}, expected the {winner} word {words[winner]}"
            )
            met = gap if first is not None else 0
            break
        assert met is not None, f"no spacing brought the {winner} and {loser} errors into one cycle"
        env.log.info("error log: %s against %s met at %d clocks", winner, loser, met)
    await finish(env)
