import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer

from builder import Route
from cocotb_top_spec_results import NO_ACL, ZERO_NEXT_HOP, check_all, check_shuffled, finish, forward, key_in, send_and_check, setup
from env import UaruEnv, ready_random
from pin_access import EdgeLog, PinCsr
from review_support import Traffic, double_error, ipv4, key_to
from uaru_model import acl_switch, counter_read, malformed, mem_write, nh_write, profile_word
from uaru_model.acl import (
    F_DSCP,
    F_DST_ADDR,
    F_DST_PORT,
    F_PORT_CLASS,
    F_PROTO,
    F_SRC_ADDR,
    F_SRC_PORT,
    F_TCP_FLAGS,
    FIELD_NAMES,
    AclAction,
    AclRoot,
    AclRule,
    acl_internal,
    acl_leaf,
    field_bits,
    slot_lane,
)
from uaru_model.codec import acl_node, acl_root, acl_rule, host_buckets, route_result
from uaru_model.consts import (
    ADDR_BITS,
    CSR_INIT_PROGRESS,
    CSR_IRQ_ENABLE,
    CSR_IRQ_STATUS,
    CSR_PROFILE_BASE,
    CSR_STATUS,
    FAMILY_IPV4,
    FAMILY_IPV6,
    KIND_NEXT_HOP,
    MEM_ACL_L2,
    MEM_ACL_LANE0,
    MEM_ACL_ROOT,
    MEM_HOST_SLOT0,
    MEM_NEXT_HOP,
    MEM_NH_COUNTER,
    MEM_RULE_COUNTER,
    RES_BYPASS,
    RES_DENY,
    RES_FORWARD,
    RES_LOOKUP_ERROR,
    RES_NO_ROUTE,
    SIZES,
    SRC_DEFAULT,
    SRC_NONE,
    SRC_REDIRECT,
    SRC_TRIE,
    ST_BAD_COMMAND,
    ST_OK,
    STATUS_INIT_DONE,
)

SMALL = SIZES["small"]
CSR_ACL_VERSION_LO, CSR_ACL_VERSION_HI = 0x0B8, 0x0BC
DEFAULT_QOS = 15
NO_HIT = dict(acl_hit=0, acl_count=0, qos=DEFAULT_QOS, rule_id=0)


# ACL WORDS
def placed_lanes(family, row, placed, command_family=None):
    """ACL_RULE commands for {slot: rule} of one row, sent with command_family (the row's own
    family unless given)."""
    words = {}
    for slot, rule in placed.items():
        lane, half = slot_lane(family, slot)
        words[lane] = words.get(lane, 0) | (rule.encode() << (256 * half))
    family_field = family if command_family is None else command_family
    return [acl_rule(lane, row, family_field, word) for lane, word in sorted(words.items())]


def root_command(table, family, node, rules, default=AclAction(qos=DEFAULT_QOS), version=0):
    root = AclRoot(valid=1, family=family, default_action=default, node=node)
    return acl_root(table, version, root.encode(), rules=tuple(rules))


def node_write(level, addr, word):
    """MEM_WRITE of a node word that ACL_NODE would refuse."""
    return mem_write(MEM_ACL_L2 + level - 2, addr, word)


def hit(rule):
    return dict(acl_hit=1, acl_count=rule.action.count, qos=rule.action.qos, rule_id=rule.rule_id)


def slots_of(mask):
    return [slot for slot in range(16) if (mask >> slot) & 1]


def routed_hop(family):
    return 1 if family == FAMILY_IPV4 else 2


async def default_routes(loader):
    await loader.routes([Route(0, FAMILY_IPV4, 0, 0, KIND_NEXT_HOP, 1), Route(0, FAMILY_IPV6, 0, 0, KIND_NEXT_HOP, 2)])


async def counter_values(env, mem, indexes):
    """(packets, bytes) of each counter by COUNTER_READ, each checked by the model too."""
    records = await env.run_commands([counter_read(mem, index, tag=0x5A00 + n) for n, index in enumerate(indexes)])
    values = {}
    for index, record in zip(indexes, records):
        assert record.completion.status == ST_OK, f"COUNTER_READ of {mem}/{index} completed {record.completion.status_name}"
        values[index] = record.completion.counter_value()
    return values


# KEY FIELDS OF BOTH FAMILIES
DECODE_V6_BITS = (0, 1, 7, 8, 31, 32, 63, 64, 95, 96, 120, 126, 127)
DECODE_FIELDS = (F_SRC_ADDR, F_DST_ADDR, F_SRC_PORT, F_DST_PORT, F_PROTO, F_DSCP, F_TCP_FLAGS)
PORT_CLASS_BASE = 40  # classes 40 to 47 carry port class 1 << b, class 48 port class 0


def decode_bits(family, field_id):
    if field_id in (F_SRC_ADDR, F_DST_ADDR):
        return list(range(32)) if family == FAMILY_IPV4 else list(DECODE_V6_BITS)
    return list(range(field_bits(family, field_id)))


def exact_rule(family, field_id, value, rule_id, slot):
    """A rule that matches exactly one value of one field and nothing else."""
    if field_id == F_SRC_ADDR:
        fields = dict(src_prefix=value, src_len=ADDR_BITS[family])
    elif field_id == F_DST_ADDR:
        fields = dict(dst_prefix=value, dst_len=ADDR_BITS[family])
    elif field_id == F_SRC_PORT:
        fields = dict(src_port_lo=value, src_port_hi=value)
    elif field_id == F_DST_PORT:
        fields = dict(dst_port_lo=value, dst_port_hi=value)
    else:
        name = FIELD_NAMES[field_id]
        fields = {name: value, name + "_mask": (1 << field_bits(family, field_id)) - 1}
    action = AclAction(qos=rule_id % 15, count=1)
    return AclRule(family=family, rule_id=rule_id, rank=0x100 + rule_id, action=action, slot=slot, **fields)


def set_field(key, field_id, value):
    setattr(key, FIELD_NAMES[field_id], value)


class DecodeGroup:
    """Up to eight exact rules of one field in a table whose root is a leaf."""

    def __init__(self, family, field_id, bits, table, row, first_id, base_slot):
        self.family = family
        self.field_id = field_id
        self.table = table
        self.row = row
        self.rules = {}
        for number, bit in enumerate(bits):
            self.rules[bit] = exact_rule(family, field_id, 1 << bit, first_id + number, base_slot + number)

    def commands(self):
        placed = {rule.slot: rule for rule in self.rules.values()}
        mask = sum(1 << slot for slot in placed)
        return placed_lanes(self.family, self.row, placed) + [root_command(self.table, self.family, acl_leaf(self.row, mask), placed.values())]


def decode_groups():
    """Groups of both families: per field, its tested bits in groups of eight, then the port
    class. Group n of each family is reached through class n + 1."""
    groups = {FAMILY_IPV4: [], FAMILY_IPV6: []}
    table = 0
    rule_id = 1
    for family in (FAMILY_IPV4, FAMILY_IPV6):
        for field_id in DECODE_FIELDS + (F_PORT_CLASS,):
            bits = decode_bits(family, field_id)
            for start in range(0, len(bits), 8):
                chunk = bits[start : start + 8]
                base = 8 * (len(groups[family]) % 2) if family == FAMILY_IPV4 else 0
                groups[family].append(DecodeGroup(family, field_id, chunk, table, 1 + table, rule_id, base))
                table += 1
                rule_id += len(chunk)
    return groups


@cocotb.test()
async def keys_acl_field_decode(dut):
    """Every ACL key field of both families at walking-one values (all bits of IPv4 addresses,
    ports, protocol, DSCP, TCP flags and the profile's port class, 13 bits of each IPv6
    address), each field in tables of eight exact rules. A key must hit the rule of its one
    set bit, and a key with a second bit set or none the default action. Keys carry pkt_len
    values of every bit, and the byte counters of the next hops and of every rule must add
    them up."""
    env, loader, entries = await setup(dut, seed=5901)
    rng = env.rng
    await default_routes(loader)
    groups = decode_groups()
    commands = []
    for family in groups:
        for group in groups[family]:
            commands += group.commands()
    await loader.run(commands)

    # Profiles: class n + 1 names group n of each family, the port-class groups have their own
    plain4 = [group for group in groups[FAMILY_IPV4] if group.field_id != F_PORT_CLASS]
    plain6 = [group for group in groups[FAMILY_IPV6] if group.field_id != F_PORT_CLASS]
    for number in range(max(len(plain4), len(plain6))):
        fields = {}
        if number < len(plain4):
            fields.update(acl4_enable=1, acl4_table=plain4[number].table)
        if number < len(plain6):
            fields.update(acl6_enable=1, acl6_table=plain6[number].table)
        await env.set_profile(number + 1, profile_word(**fields))
    (class4,) = [group for group in groups[FAMILY_IPV4] if group.field_id == F_PORT_CLASS]
    (class6,) = [group for group in groups[FAMILY_IPV6] if group.field_id == F_PORT_CLASS]
    for bit in range(9):
        port_class = 1 << bit if bit < 8 else 0
        word = profile_word(port_class=port_class, acl4_enable=1, acl4_table=class4.table, acl6_enable=1, acl6_table=class6.table)
        await env.set_profile(PORT_CLASS_BASE + bit, word)

    keys, wants = [], []
    lengths = iter(range(1 << 20))

    def add(key, acl):
        number = next(lengths)
        key.pkt_len = (1 << (number % 16)) if number % 17 else rng.choice([0, 0xFFFF])
        if key.family == FAMILY_IPV4 and rng.random() < 0.4:
            key.src_addr |= rng.getrandbits(96) << 32
            key.dst_addr |= rng.getrandbits(96) << 32
        keys.append(key)
        wants.append(dict(forward(entries, routed_hop(key.family), SRC_DEFAULT, 0), **acl))

    for family, plain in ((FAMILY_IPV4, plain4), (FAMILY_IPV6, plain6)):
        width = ADDR_BITS[family]
        for number, group in enumerate(plain):
            all_bits = decode_bits(family, group.field_id)
            for bit, rule in group.rules.items():
                for _ in range(2):
                    key = key_to(rng.getrandbits(16), 0, family, rng.getrandbits(width), rng, number + 1)
                    set_field(key, group.field_id, 1 << bit)
                    add(key, hit(rule))
                other = rng.choice([candidate for candidate in all_bits if candidate != bit])
                key = key_to(rng.getrandbits(16), 0, family, rng.getrandbits(width), rng, number + 1)
                set_field(key, group.field_id, (1 << bit) | (1 << other))
                add(key, NO_HIT)
            key = key_to(rng.getrandbits(16), 0, family, rng.getrandbits(width), rng, number + 1)
            set_field(key, group.field_id, 0)
            add(key, NO_HIT)
        group = class4 if family == FAMILY_IPV4 else class6
        for bit in range(9):
            for _ in range(2):
                key = key_to(rng.getrandbits(16), 0, family, rng.getrandbits(width), rng, PORT_CLASS_BASE + bit)
                add(key, hit(group.rules[bit]) if bit < 8 else NO_HIT)

    await check_shuffled(env, rng, keys, wants, "ACL key field decode")

    # Byte counters by the specification: every key forwards, every rule hit counts
    hops = {1: [0, 0], 2: [0, 0]}
    rules = {}
    for key, want in zip(keys, wants):
        hops[want["next_hop"]][0] += 1
        hops[want["next_hop"]][1] += key.pkt_len
        if want["acl_hit"]:
            total = rules.setdefault(want["rule_id"], [0, 0])
            total[0] += 1
            total[1] += key.pkt_len
    seen = await counter_values(env, MEM_NH_COUNTER, sorted(hops))
    assert {index: list(value) for index, value in seen.items()} == hops, f"next-hop counters {seen}, expected {hops}"
    seen = await counter_values(env, MEM_RULE_COUNTER, sorted(rules))
    wrong = {index: (seen[index], tuple(total)) for index, total in rules.items() if tuple(seen[index]) != tuple(total)}
    assert not wrong, f"{len(wrong)} rule counters differ (seen, expected): {sorted(wrong.items())[:4]}"
    await finish(env)


# RESET OUTPUTS
RESET_OUTPUTS = (
    "s_key_axis_tready",
    "s_cmd_axis_tready",
    "m_result_axis_tvalid",
    "m_cpl_axis_tvalid",
    "s_csr_axil_awready",
    "s_csr_axil_wready",
    "s_csr_axil_bvalid",
    "s_csr_axil_arready",
    "s_csr_axil_rvalid",
    "irq",
)
FIRST_ACCESS_CYCLES = 4
FALL_WAIT_CYCLES = 512
BAD_COMMAND_BIT = 0x8
CLASS_FIRST_WRITE = 3


def output_levels(dut):
    return {name: str(getattr(dut, name).value) for name in RESET_OUTPUTS}


@cocotb.test()
async def reset_outputs_async(dut):
    """rst_n dropped between clock edges at three points of traffic, with keys offered every
    clock, results stalled at random, completions held, commands waiting and irq high. Every
    ready and valid output of the five ports and irq must be low in the same time step, before
    any clock edge, and at every edge while rst_n is low. A PROFILE write presented in the first
    cycle after release must be accepted within four cycles and be used by key 0."""
    env, loader, entries = await setup(dut, seed=5902)
    rng = env.rng
    log = EdgeLog(dut, env)
    pins = PinCsr(dut, env, log)
    high_before = {name: 0 for name in RESET_OUTPUTS}

    for round_number, run_cycles in enumerate((300, 517, 1001)):
        await default_routes(loader)
        assert await env.csr_write(CSR_IRQ_ENABLE, BAD_COMMAND_BIT) == 0
        await env.run_commands([malformed(nh_write(3, 0), beats=2)])
        await env.clocks(2)
        assert int(dut.irq.value) == 1, "irq not raised by a BAD_COMMAND completion"

        traffic = Traffic(env, lambda: key_to(rng.getrandbits(16), 0, FAMILY_IPV4, rng.getrandbits(32), rng), depth=48).start()
        env.set_result_backpressure(ready_random(rng, 0.5))
        await env.clocks(run_cycles)
        env.set_completion_backpressure(ready_random(rng, 0.0))
        for number in range(8):
            env.send_command(nh_write(20 + number, number, tag=0x5B00 + number))
        await env.clocks(40 + 7 * round_number)

        # Fall between edges
        # The fall waits for a cycle with s_key_axis_tready high, because the random result stalls
        # can fill the pipeline and hold it low at all three falls, which leaves its check empty.
        traffic.running = False
        for _ in range(FALL_WAIT_CYCLES):
            await RisingEdge(dut.clk)
            await ReadOnly()
            if str(dut.s_key_axis_tready.value) == "1":
                break
        before = output_levels(dut)
        await Timer(900, unit="ps")
        dut.rst_n.value = 0
        env.in_reset = True
        env.key_source.clear()
        env.cmd_source.clear()
        await ReadOnly()
        after = output_levels(dut)
        for name, level in before.items():
            high_before[name] += level == "1"
        raised = {name: level for name, level in after.items() if level != "0"}
        assert not raised, f"round {round_number}: outputs {raised} still up in the time step in which rst_n fell (before {before})"

        # Low at every edge of reset
        for _ in range(6):
            await RisingEdge(dut.clk)
            await ReadOnly()
            raised = {name: level for name, level in output_levels(dut).items() if level != "0"}
            assert not raised, f"round {round_number}: outputs {raised} up at an edge with rst_n low"
        await FallingEdge(dut.clk)
        raised = {name: level for name, level in output_levels(dut).items() if level != "0"}
        assert not raised, f"round {round_number}: outputs {raised} up before release"

        # Release, with a PROFILE write presented for the first edge
        await RisingEdge(dut.clk)
        latency = env.latency
        env.set_result_backpressure(None)
        env.set_completion_backpressure(None)
        env.new_scoreboard()
        env.latency = env.sb.latency = latency
        dut.rst_n.value = 1
        env.in_reset = False
        release = env.cycle
        env.release_cycle = release
        value = profile_word(route_enable=0, vrf=round_number, vrf_override=1)
        write = await pins.write(CSR_PROFILE_BASE + 4 * CLASS_FIRST_WRITE, value, immediate=True)
        env.model.set_profile(CLASS_FIRST_WRITE, value, 0, 0)
        assert write.response == 0, f"round {round_number}: first-cycle write answered {write.response}"
        assert max(write.aw_edge, write.w_edge) - release <= FIRST_ACCESS_CYCLES, (
            f"round {round_number}: first-cycle write accepted at edges {write.aw_edge}, {write.w_edge}, release at {release}"
        )
        await env.wait_init()
        assert await env.csr_read(CSR_IRQ_STATUS) == 0 and int(dut.irq.value) == 0

        # Key 0 onwards use the profile written in the first cycle
        await loader.next_hops(entries)
        keys = [key_in(rng, FAMILY_IPV4, 0, 0, 0, CLASS_FIRST_WRITE) for _ in range(4)]
        keys += [key_in(rng, FAMILY_IPV4, 0, 0, 0) for _ in range(4)]
        records = await send_and_check(env, keys)
        assert records[0].number == 0, f"round {round_number}: the first key after reset is numbered {records[0].number}"
        bypass = dict(status=RES_BYPASS, source=SRC_NONE, match_len=0, **ZERO_NEXT_HOP, **NO_ACL)
        none = dict(status=RES_NO_ROUTE, source=SRC_NONE, match_len=0, **ZERO_NEXT_HOP, **NO_ACL)
        check_all(records, [bypass] * 4 + [none] * 4, f"round {round_number} after reset")

    env.log.info("outputs high in the time step before the fall, per output over 3 resets: %s", high_before)
    for name in ("s_key_axis_tready", "m_result_axis_tvalid", "m_cpl_axis_tvalid", "irq"):
        assert high_before[name], f"{name} was never high just before a reset, so its check says nothing"
    await finish(env)


# KEYS AND COMMANDS DURING INIT
INIT_DEPTH = 2048
INIT_SLACK = 64  # "a few cycles" past one cycle per word, bounded here
CLASS_INIT_BYPASS, CLASS_INIT_VRF = 5, 6
INIT_VRF = 9


class InitWatch:
    """Stream handshake outputs at every edge from release until stopped."""

    def __init__(self, dut, env):
        self.dut = dut
        self.env = env
        self.rows = []
        self.running = True
        cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.dut
        while self.running:
            await RisingEdge(dut.clk)
            row = (self.env.cycle,) + tuple(
                str(getattr(dut, name).value)
                for name in ("s_key_axis_tready", "s_cmd_axis_tready", "m_result_axis_tvalid", "m_cpl_axis_tvalid", "s_key_axis_tvalid")
            )
            self.rows.append(row)


@cocotb.test()
async def init_keys_and_done(dut):
    """Keys of three classes and commands offered from the first cycle after reset, and a
    PROFILE write presented in that cycle and another during init. INIT_PROGRESS must rise,
    never past the cycles since release, and end at 2,048. A STATUS read whose AR handshake
    falls in the first cycle with either tready high must return INIT_DONE set. No tready and
    no output tvalid may rise before that cycle, which must come within 2,048 + 64 cycles.
    Key 0 and all later keys must use both profiles."""
    env = UaruEnv(dut, size="small", seed=5903)
    await env.start(wait_init=False)
    release = env.release_cycle
    log = EdgeLog(dut, env)
    pins = PinCsr(dut, env, log)
    watch = InitWatch(dut, env)
    rng = env.rng

    # First-cycle write, then keys and commands that must wait
    bypass_word = profile_word(route_enable=0)
    write = await pins.write(CSR_PROFILE_BASE + 4 * CLASS_INIT_BYPASS, bypass_word, immediate=True)
    env.model.set_profile(CLASS_INIT_BYPASS, bypass_word, 0, 0)
    assert max(write.aw_edge, write.w_edge) - release <= FIRST_ACCESS_CYCLES, f"first-cycle write at {write.aw_edge}, {write.w_edge}"
    keys = []
    for number in range(24):
        ingress_class = (0, CLASS_INIT_BYPASS, CLASS_INIT_VRF)[number % 3]
        keys.append(key_in(rng, FAMILY_IPV4, 0, ipv4(10, 0, 0, 0), 8, ingress_class))
    env.send_keys(keys)
    records = [env.send_command(nh_write(1, 0x1234_5678 & 0x03FF_FFFF, tag=0x5C01))]
    records += [env.send_command(Route(0, FAMILY_IPV4, 8, ipv4(10, 0, 0, 0), KIND_NEXT_HOP, 1).add(tag=0x5C02))]
    await env.set_profile(CLASS_INIT_VRF, profile_word(vrf=INIT_VRF, vrf_override=1))

    # Progress until close to the end, then a read aimed at the first tready
    progress = []
    while True:
        value, edge = await env.csr_read_edge(CSR_INIT_PROGRESS)
        progress.append((edge, value))
        if value >= INIT_DEPTH - 160 or edge - release > INIT_DEPTH + INIT_SLACK:
            break
        await env.clocks(rng.randint(1, 40))
    assert progress[-1][1] < INIT_DEPTH, f"INIT_PROGRESS read {progress[-1][1]} before the aimed read"

    def ready():
        return str(dut.s_key_axis_tready.value) == "1" or str(dut.s_cmd_axis_tready.value) == "1"

    status, response, status_edge = await pins.read(CSR_STATUS, when=ready)
    first_ready = min(edge for edge in (log.first_key_ready, log.first_cmd_ready) if edge is not None)
    assert status_edge == first_ready, f"STATUS read landed at edge {status_edge}, first tready at edge {first_ready}"
    assert response == 0 and status & STATUS_INIT_DONE, f"STATUS read in the first cycle with tready high gave {status:#x}"
    final = await env.csr_read(CSR_INIT_PROGRESS)
    await env.wait_init()
    watch.running = False

    values = [value for _, value in progress] + [final]
    assert values == sorted(values), f"INIT_PROGRESS went down: {progress}"
    ahead = [(edge, value) for edge, value in progress if value > edge - release]
    assert not ahead, f"INIT_PROGRESS ahead of the cycles since release: {ahead[:4]}"
    assert final == INIT_DEPTH, f"INIT_PROGRESS ends at {final}"
    assert first_ready - release <= INIT_DEPTH + INIT_SLACK, f"first tready {first_ready - release} cycles after release"
    early = [row for row in watch.rows if row[0] < first_ready and "1" in row[1:5]]
    assert not early, f"tready or an output tvalid before the first cycle with tready: {early[:3]}"
    held = [row for row in watch.rows if row[0] < first_ready and row[5] == "1"]
    assert held, "no key was offered during init"

    await env.drain()
    assert all(record.completion.status == ST_OK for record in records)
    first = [record for record in env.sb.records if record.number is not None]
    assert first[0].number == 0 and first[0].key.tag == keys[0].tag, "the first key offered is not key 0"
    for record in first:
        key, result = record.key, record.result
        if key.ingress_class == CLASS_INIT_BYPASS:
            assert result.status == RES_BYPASS, f"key {record.number} of class {key.ingress_class}: status {result.status}"
        elif key.ingress_class == CLASS_INIT_VRF:
            assert result.status == RES_NO_ROUTE, f"key {record.number} of the VRF {INIT_VRF} class: status {result.status}"
    env.log.info("init: first tready %d cycles after release, progress reads %s", first_ready - release, progress[:3] + progress[-3:])
    await finish(env)


# LANES AND SLOTS
LANE4_TABLE, LANE6_TABLE = 12, 13
CLASS_LANES = 7
TRAP = AclAction(deny=1, qos=14)
LANE_DEFAULT = AclAction(qos=DEFAULT_QOS)


def region_rule(family, region, rule_id, rank, qos, slot, regions_bits=4):
    width = ADDR_BITS[family]
    return AclRule(
        family=family,
        rule_id=rule_id,
        rank=rank,
        action=AclAction(qos=qos, count=1),
        dst_prefix=region << (width - regions_bits),
        dst_len=regions_bits,
        slot=slot,
    )


def trap_rule(family, rule_id, slot):
    """A catch-all rule of rank 0 that no leaf selects."""
    return AclRule(family=family, rule_id=rule_id, rank=0, action=TRAP, slot=slot)


# Per region: row, selected slots as {slot: (rank, rule id, qos)}, trap slots, and the winning slot
LANES4 = [
    (40, {1: (5, 101, 1)}, [0, 2], 1),
    (41, {14: (5, 102, 2)}, [15, 13], 14),
    (42, {15: (5, 103, 3)}, [14], 15),
    (43, {0: (9, 104, 4), 15: (8, 105, 5)}, [1, 14], 15),
    (44, {slot: (20 - slot, 110 + slot, slot % 15) for slot in range(1, 16, 2)}, list(range(0, 16, 2)), 15),
    (45, {slot: (7, 130, slot - 8) for slot in range(8, 16)}, list(range(8)), 8),
    (SMALL["acl_rows"] - 1, {7: (5, 131, 7)}, [6], 7),
    (46, {}, list(range(16)), None),
]
LANES6 = [
    (50, {0: (5, 141, 1)}, [1], 0),
    (51, {7: (5, 142, 2)}, [6], 7),
    (52, {lane: (20 - lane, 150 + lane, lane + 2) for lane in range(8)}, [], 7),
    (53, {2: (5, 143, 3)}, [], 2),  # written by ACL_RULE with family IPv4
    (54, {}, [0], None),  # slot 1 holds an all-zero word, a rule with valid clear
    (SMALL["acl_rows"] - 2, {5: (5, 144, 5)}, [4], 5),
    None,  # empty node
    (55, {}, [], None),  # slot 0 holds a catch-all rule with valid clear
]
MIXED4_REGION = 8  # IPv4 leaf on a row written by ACL_RULE with family IPv6
MIXED4_ROW = 47


def lane_tree(family, table, layout, base):
    commands = []
    rules = []
    leaves = []
    trap_id = 1000 if family == FAMILY_IPV4 else 2000
    for region, entry in enumerate(layout + [None] * (16 - len(layout))):
        if entry is None:
            leaves.append(0)
            continue
        row, selected, traps, _ = entry
        placed = {}
        for slot, (rank, rule_id, qos) in selected.items():
            placed[slot] = region_rule(family, region, rule_id, rank, qos, slot)
            rules.append(placed[slot])
        for slot in traps:
            placed[slot] = trap_rule(family, trap_id, slot)
            trap_id += 1
        mask = sum(1 << slot for slot in selected)
        if family == FAMILY_IPV6 and row == 54:
            mask = 1 << 1
        if family == FAMILY_IPV6 and row == 55:
            placed[0] = AclRule(family=family, rule_id=160, rank=0, action=TRAP, valid=0, slot=0)
            mask = 1
        if family == FAMILY_IPV6 and row == 53:
            commands += placed_lanes(family, row, placed, command_family=FAMILY_IPV4)
        else:
            commands += placed_lanes(family, row, placed)
        leaves.append(acl_leaf(row, mask))
    if family == FAMILY_IPV4:
        mixed = region_rule(FAMILY_IPV4, MIXED4_REGION, 132, 3, 12, 10)
        placed = {10: mixed, 11: trap_rule(FAMILY_IPV4, 3000, 11)}
        commands += placed_lanes(FAMILY_IPV4, MIXED4_ROW, placed, command_family=FAMILY_IPV6)
        leaves[MIXED4_REGION] = acl_leaf(MIXED4_ROW, 1 << 10)
        rules.append(mixed)
    width = ADDR_BITS[family]
    node = acl_internal(base, [(F_DST_ADDR, width - 4, 4)])
    commands += [acl_node(2, base + region, word) for region, word in enumerate(leaves)]
    commands.append(root_command(table, family, node, rules, LANE_DEFAULT))
    return commands


def lane_want(family, layout, region):
    if family == FAMILY_IPV4 and region == MIXED4_REGION:
        return dict(acl_hit=1, acl_count=1, qos=12, rule_id=132)
    entry = layout[region] if region < len(layout) else None
    if entry is None or entry[3] is None:
        return dict(NO_HIT)
    _, selected, _, winner = entry
    rank, rule_id, qos = selected[winner]
    return dict(acl_hit=1, acl_count=1, qos=qos, rule_id=rule_id)


@cocotb.test()
async def acl_lane_slots(dut):
    """Leaves that select slots at both halves of lanes 0 and 7, odd halves only, lanes 4 to
    7, and the last two rows, with a catch-all rule of rank 0 in every slot the leaf leaves
    out, also in the other half of a lane the key reads. Only selected slots may take part,
    ties on rank and rule id go to the lowest slot, and a leaf with no slot, an all-zero slot,
    a slot with valid clear or an empty node gives the default action. A row written by
    ACL_RULE with the other family is read in the format of the key's family."""
    env, loader, entries = await setup(dut, seed=5904)
    rng = env.rng
    await default_routes(loader)
    commands = lane_tree(FAMILY_IPV4, LANE4_TABLE, LANES4, 64)
    commands += lane_tree(FAMILY_IPV6, LANE6_TABLE, LANES6, 96)
    await loader.run(commands)
    await env.set_profile(CLASS_LANES, profile_word(acl4_enable=1, acl4_table=LANE4_TABLE, acl6_enable=1, acl6_table=LANE6_TABLE))

    keys, wants = [], []
    for family, layout in ((FAMILY_IPV4, LANES4), (FAMILY_IPV6, LANES6)):
        width = ADDR_BITS[family]
        for region in range(16):
            for _ in range(6 if region < 9 else 3):
                keys.append(key_in(rng, family, 0, region << (width - 4), 4, CLASS_LANES))
                wants.append(dict(forward(entries, routed_hop(family), SRC_DEFAULT, 0), **lane_want(family, layout, region)))
    await check_shuffled(env, rng, keys, wants, "ACL lanes and slots")
    await finish(env)


# WALK LEVELS AND CUTS
WALK_TABLES = {FAMILY_IPV4: 20, FAMILY_IPV6: 21}
CLASS_WALK = 8
# Per family: root child base, its three cuts (field, offset, width), the chain's child, the wide
# node's child, children with a leaf, chain and wide bases in levels 3 to 9, first row
WALK = {
    FAMILY_IPV4: dict(
        base=128,
        cuts=[(F_DST_ADDR, 30, 2), (F_DSCP, 0, 2), (F_SRC_PORT, 13, 3)],
        chain=37,
        wide=90,
        leaves=[0, 5, 31, 64, 100, 127],
        chain_base=10,
        wide_base=40,
        row=60,
    ),
    FAMILY_IPV6: dict(
        base=64,
        cuts=[(F_DST_ADDR, 126, 2), (F_DSCP, 0, 1), (F_SRC_PORT, 13, 3)],
        chain=9,
        wide=50,
        leaves=[0, 7, 33, 63],
        chain_base=20,
        wide_base=60,
        row=80,
    ),
}
# Word in level j + 3 for a first zero at TCP flags bit j (0 to 5); bit 6 leads to level 9
CHAIN_ENDS = ["leaf", "empty", "kind3", "leaf", "empty", "leaf"]
WALK_TRAP_ROWS = {FAMILY_IPV4: 100, FAMILY_IPV6: 101}


class Walk:
    """One family's tree: node writes, rules and the expected ACL fields per key."""

    def __init__(self, family):
        self.family = family
        self.spec = WALK[family]
        self.width = ADDR_BITS[family]
        self.commands = []
        self.rules = []
        self.leaf_rules = {}  # path name: rule
        self.row = self.spec["row"]
        self.rule_id = 1 if family == FAMILY_IPV4 else 60
        self.widths = [width for _, _, width in self.spec["cuts"]]

    def child_fields(self, child):
        """(dst top two bits, DSCP bits, source port top bits) of a root child."""
        width1, width2 = self.widths[1], self.widths[2]
        return child >> (width1 + width2), (child >> width2) & ((1 << width1) - 1), child & ((1 << width2) - 1)

    def region_rule(self, child, tcp=None, dscp_high=None, qos=None):
        """A rule that matches exactly the keys of a root child, further narrowed by TCP flags
        bits (value, mask) or DSCP bits 5:4."""
        top, dscp, port = self.child_fields(child)
        dscp_mask = (1 << self.widths[1]) - 1
        fields = dict(
            dst_prefix=top << (self.width - 2),
            dst_len=2,
            dscp=dscp,
            dscp_mask=dscp_mask,
            src_port_lo=port << 13,
            src_port_hi=(port << 13) | 0x1FFF,
        )
        if tcp is not None:
            fields.update(tcp_flags=tcp[0], tcp_flags_mask=tcp[1])
        if dscp_high is not None:
            fields.update(dscp=dscp | (dscp_high << 4), dscp_mask=dscp_mask | 0x30)
        rule = AclRule(
            family=self.family,
            rule_id=self.rule_id,
            rank=self.rule_id,
            action=AclAction(qos=qos if qos is not None else self.rule_id % 15, count=1),
            slot=0,
            **fields,
        )
        self.rule_id += 1
        return rule

    def leaf(self, rule):
        row = self.row
        self.row += 1
        self.commands += placed_lanes(self.family, row, {0: rule})
        self.rules.append(rule)
        return acl_leaf(row, 1)

    def build(self, table):
        spec = self.spec
        family = self.family
        for child in spec["leaves"]:
            rule = self.region_rule(child)
            self.leaf_rules[("child", child)] = rule
            self.commands.append(acl_node(2, spec["base"] + child, self.leaf(rule)))

        # Chain to level 9 on TCP flags bits 0 to 6, with width-0 cuts of junk field and offset
        chain = spec["chain"]
        base = spec["chain_base"]
        self.commands.append(acl_node(2, spec["base"] + chain, acl_internal(base, [(F_PORT_CLASS, 127, 0), (F_TCP_FLAGS, 0, 1), (F_PROTO, 77, 0)])))
        for level in range(3, 10):
            bit = level - 3
            ones = (1 << bit) - 1
            if level < 9:
                end = CHAIN_ENDS[bit]
                if end == "leaf":
                    rule = self.region_rule(chain, tcp=(ones, ones | (1 << bit)))
                    self.leaf_rules[("chain", bit)] = rule
                    self.commands.append(acl_node(level, base, self.leaf(rule)))
                elif end == "kind3":
                    self.commands.append(node_write(level, base, 3 | (0x5A5A << 2)))
                self.commands.append(acl_node(level, base + 1, acl_internal(base, [(F_TCP_FLAGS, bit + 1, 1)])))
            else:
                # An internal node in level 9 ends the walk with the default action
                self.commands.append(node_write(9, base, acl_internal(base, [(F_TCP_FLAGS, 7, 1)])))
                rule = self.region_rule(chain, tcp=(0x7F, 0x7F))
                self.leaf_rules[("chain", 7)] = rule
                self.commands.append(acl_node(9, base + 1, self.leaf(rule)))

        # DSCP cut at offset 4, width 4: bits 7:6 read zero, so children 4 to 15 hold traps
        wide = spec["wide"]
        wide_base = spec["wide_base"]
        self.commands.append(node_write(2, spec["base"] + wide, acl_internal(wide_base, [(F_DSCP, 4, 4)])))
        trap_row = WALK_TRAP_ROWS[family]
        self.commands += placed_lanes(family, trap_row, {0: trap_rule(family, 250, 0)})
        for index in range(16):
            if index < 4:
                rule = self.region_rule(wide, dscp_high=index)
                self.leaf_rules[("wide", index)] = rule
                self.commands.append(acl_node(3, wide_base + index, self.leaf(rule)))
            else:
                self.commands.append(acl_node(3, wide_base + index, acl_leaf(trap_row, 1)))

        node = acl_internal(spec["base"], spec["cuts"])
        self.commands.append(root_command(table, family, node, self.rules))

    def key(self, rng, child, ingress_class, tcp_low=None, dscp_high=None):
        top, dscp, port = self.child_fields(child)
        key = key_to(rng.getrandbits(16), 0, self.family, (top << (self.width - 2)) | rng.getrandbits(self.width - 2), rng, ingress_class)
        key.dscp = (rng.getrandbits(6) & ~((1 << self.widths[1]) - 1)) | dscp
        if dscp_high is not None:
            key.dscp = (key.dscp & 0x0F) | (dscp_high << 4)
        key.src_port = (port << 13) | rng.getrandbits(13)
        if tcp_low is not None:
            bits, count = tcp_low
            key.tcp_flags = (rng.getrandbits(8) & ~((1 << count) - 1)) | bits
        return key


def walk_keys(walk, rng, ingress_class):
    """Keys for every leaf and default path of the tree, with their expected ACL fields."""
    spec = walk.spec
    out = []
    children = 1 << sum(walk.widths)
    empty = [child for child in range(children) if child not in spec["leaves"] and child not in (spec["chain"], spec["wide"])]
    for child in spec["leaves"] + rng.sample(empty, 12):
        rule = walk.leaf_rules.get(("child", child))
        for _ in range(4):
            out.append((walk.key(rng, child, ingress_class), hit(rule) if rule else dict(NO_HIT)))
    for bit in range(8):
        # First zero at bit (0 to 6), or bits 0 to 6 all ones
        low = ((1 << bit) - 1, bit + 1) if bit < 7 else (0x7F, 7)
        rule = walk.leaf_rules.get(("chain", bit))
        for _ in range(4):
            out.append((walk.key(rng, spec["chain"], ingress_class, tcp_low=low), hit(rule) if rule else dict(NO_HIT)))
    for index in range(4):
        rule = walk.leaf_rules[("wide", index)]
        for _ in range(4):
            out.append((walk.key(rng, spec["wide"], ingress_class, dscp_high=index), hit(rule)))
    return out


@cocotb.test()
async def acl_walk_levels(dut):
    """Trees of both families whose root cuts three fields at once (destination, DSCP and
    source port, cut 0 on top) into a child block that ends at the last word of the level-2
    bank. One child starts a chain of internal nodes down to a leaf in level 9, with width-0
    cuts of junk field and offset, and ends that are a leaf, an empty node, a kind-3 node or,
    in level 9, an internal node. Another child cuts DSCP at offset 4 and width 4, so only its
    children 0 to 3 can be reached and 4 to 15 hold catch-all traps. Keys of every path must
    get the leaf's rule or the default action."""
    env, loader, entries = await setup(dut, seed=5905)
    rng = env.rng
    await default_routes(loader)
    walks = {}
    for family, table in WALK_TABLES.items():
        walk = Walk(family)
        walk.build(table)
        walks[family] = walk
        await loader.run(walk.commands)
    profile = profile_word(acl4_enable=1, acl4_table=WALK_TABLES[FAMILY_IPV4], acl6_enable=1, acl6_table=WALK_TABLES[FAMILY_IPV6])
    await env.set_profile(CLASS_WALK, profile)

    keys, wants = [], []
    for family, walk in walks.items():
        for key, acl in walk_keys(walk, rng, CLASS_WALK):
            keys.append(key)
            wants.append(dict(forward(entries, routed_hop(family), SRC_DEFAULT, 0), **acl))
    await check_shuffled(env, rng, keys, wants, "ACL walk levels")
    await finish(env)


# RULE COMPARES AT THEIR EDGES
COMPARE_ROW_BASE = 70
COMPARE_TABLE_BASE = 30
COMPARE_CLASS_BASE = 16
V4_PREFIX = ipv4(172, 20, 99, 76)
V6_PREFIX = 0x2A00_1450_4001_0809_0000_0000_0000_200E


def compare_cases():
    """(rule, raw, [(field values, matches)]) per table. raw rules go in by MEM_WRITE, because
    ACL_RULE refuses their lengths. A field value is a dict of key attributes."""
    v4, v6 = FAMILY_IPV4, FAMILY_IPV6
    top = 1 << 31
    return [
        (dict(family=v4, src_port_lo=0x1234, src_port_hi=0x5678), False,
         [({"src_port": 0x1233}, 0), ({"src_port": 0x1234}, 1), ({"src_port": 0x3000}, 1), ({"src_port": 0x5678}, 1), ({"src_port": 0x5679}, 0)]),
        (dict(family=v6, dst_port_lo=0, dst_port_hi=0), False, [({"dst_port": 0}, 1), ({"dst_port": 1}, 0), ({"dst_port": 0x8000}, 0)]),
        (dict(family=v4, dst_port_lo=0xFFFF, dst_port_hi=0xFFFF), False,
         [({"dst_port": 0xFFFF}, 1), ({"dst_port": 0xFFFE}, 0), ({"dst_port": 0x7FFF}, 0)]),
        (dict(family=v4, src_port_lo=0x5000, src_port_hi=0x4FFF), False, [({"src_port": 0x4FFF}, 0), ({"src_port": 0x5000}, 0)]),
        (dict(family=v4, src_prefix=top, src_len=1), False, [({"src_addr": top | 0x1234}, 1), ({"src_addr": top - 1}, 0)]),
        (dict(family=v4, dst_prefix=V4_PREFIX, dst_len=31), False,
         [({"dst_addr": V4_PREFIX}, 1), ({"dst_addr": V4_PREFIX | 1}, 1), ({"dst_addr": V4_PREFIX ^ 2}, 0)]),
        (dict(family=v4, src_prefix=V4_PREFIX, src_len=33), True,
         [({"src_addr": V4_PREFIX}, 1), ({"src_addr": V4_PREFIX ^ 1}, 0), ({"src_addr": V4_PREFIX ^ top}, 0)]),
        (dict(family=v4, dst_prefix=V4_PREFIX, dst_len=63), True, [({"dst_addr": V4_PREFIX}, 1), ({"dst_addr": V4_PREFIX ^ 1}, 0)]),
        (dict(family=v6, src_prefix=V6_PREFIX, src_len=127), False,
         [({"src_addr": V6_PREFIX}, 1), ({"src_addr": V6_PREFIX ^ 1}, 1), ({"src_addr": V6_PREFIX ^ 2}, 0)]),
        (dict(family=v6, dst_prefix=V6_PREFIX, dst_len=129), True, [({"dst_addr": V6_PREFIX}, 1), ({"dst_addr": V6_PREFIX ^ 1}, 0)]),
        (dict(family=v6, src_prefix=V6_PREFIX, src_len=255), True,
         [({"src_addr": V6_PREFIX}, 1), ({"src_addr": V6_PREFIX ^ 1}, 0), ({"src_addr": V6_PREFIX ^ (1 << 127)}, 0)]),
        (dict(family=v4, proto=0xF6, proto_mask=0x0F), False, [({"proto": 0x06}, 1), ({"proto": 0x16}, 1), ({"proto": 0x07}, 0)]),
        (dict(family=v6, tcp_flags=0x12, tcp_flags_mask=0x12), False, [({"tcp_flags": 0x12}, 1), ({"tcp_flags": 0xFF}, 1), ({"tcp_flags": 0x10}, 0)]),
        (dict(family=v4, dscp=0x3F, dscp_mask=0x20), False, [({"dscp": 0x20}, 1), ({"dscp": 0x3F}, 1), ({"dscp": 0x1F}, 0)]),
        (dict(family=v6, port_class=0xA5, port_class_mask=0xF0), False,
         [({"port_class": 0xA0}, 1), ({"port_class": 0xAF}, 1), ({"port_class": 0xB5}, 0)]),
    ]


# ACL_RULE words that the checks refuse, sent to the row of the first case, and one they take
# unchecked, sent to a row of its own: (family, rules of the word, status)
RULE_CHECKS = [
    (FAMILY_IPV4, [dict(src_len=33)], ST_BAD_COMMAND),
    (FAMILY_IPV4, [dict(), dict(dst_len=40)], ST_BAD_COMMAND),
    (FAMILY_IPV6, [dict(dst_len=129)], ST_BAD_COMMAND),
    (FAMILY_IPV4, [dict(src_len=33, valid=0)], ST_OK),
]
UNCHECKED_ROW = COMPARE_ROW_BASE + 20
UNCHECKED_TABLE = COMPARE_TABLE_BASE + 20
UNCHECKED_CLASS = 61


@cocotb.test()
async def acl_rule_compares(dut):
    """One rule per table, each compared at its edges: port ranges at lo - 1, lo, hi and
    hi + 1, ranges at 0 and 0xFFFF and an empty range, prefix lengths 1 and 31 (IPv4), 127
    (IPv6) and lengths above the address width (33, 63, 129, 255, written by MEM_WRITE), which
    compare every bit, and masked compares of protocol, TCP flags, DSCP and port class with
    value bits outside the mask. ACL_RULE must refuse valid rules with those lengths without
    writing them, and take a rule with valid clear unchecked."""
    env, loader, entries = await setup(dut, seed=5906)
    rng = env.rng
    await default_routes(loader)
    cases = compare_cases()
    commands = []
    for number, (fields, raw, _) in enumerate(cases):
        family = fields["family"]
        rule = AclRule(rule_id=10 + number, rank=1, action=AclAction(qos=number % 15, count=1), **fields)
        row = COMPARE_ROW_BASE + number
        if raw:
            commands.append(mem_write(MEM_ACL_LANE0, row, rule.encode()))
        else:
            commands += placed_lanes(family, row, {0: rule})
        commands.append(root_command(COMPARE_TABLE_BASE + number, family, acl_leaf(row, 1), [rule]))
    await loader.run(commands)

    # Command checks of the lengths
    sent = []
    for family, rules, status in RULE_CHECKS:
        word = 0
        for half, extra in enumerate(rules):
            word |= AclRule(family=family, rule_id=90 + half, rank=0, action=TRAP, **extra).encode() << (256 * half)
        row = UNCHECKED_ROW if status == ST_OK else COMPARE_ROW_BASE
        sent.append((acl_rule(0, row, family, word), status, word))
    records = await env.run_commands([command for command, _, _ in sent])
    for record, (command, status, _) in zip(records, sent):
        assert record.completion.status == status, f"{command}: completed {record.completion.status_name}, expected status {status}"
    unchecked = AclRule.decode(FAMILY_IPV4, sent[-1][2])
    await loader.run([root_command(UNCHECKED_TABLE, FAMILY_IPV4, acl_leaf(UNCHECKED_ROW, 1), [unchecked])])
    await env.set_profile(UNCHECKED_CLASS, profile_word(acl4_enable=1, acl4_table=UNCHECKED_TABLE))

    keys, wants = [], []

    def add(key, acl):
        keys.append(key)
        wants.append(dict(forward(entries, routed_hop(key.family), SRC_DEFAULT, 0), **acl))

    for number, (fields, _, probes) in enumerate(cases):
        family = fields["family"]
        table = COMPARE_TABLE_BASE + number
        enable = dict(acl4_enable=1, acl4_table=table) if family == FAMILY_IPV4 else dict(acl6_enable=1, acl6_table=table)
        for probe_number, (values, matches) in enumerate(probes):
            ingress_class = COMPARE_CLASS_BASE + 3 * number + probe_number % 3
            await env.set_profile(ingress_class, profile_word(port_class=values.get("port_class", 0), **enable))
            acl = dict(acl_hit=1, acl_count=1, qos=number % 15, rule_id=10 + number) if matches else dict(NO_HIT)
            for _ in range(4):
                key = key_to(rng.getrandbits(16), 0, family, rng.getrandbits(ADDR_BITS[family]), rng, ingress_class)
                for name, value in values.items():
                    if name != "port_class":
                        setattr(key, name, value)
                add(key, acl)
    for _ in range(6):
        add(key_to(rng.getrandbits(16), 0, FAMILY_IPV4, rng.getrandbits(32), rng, UNCHECKED_CLASS), dict(NO_HIT))
    await check_shuffled(env, rng, keys, wants, "ACL rule compares")
    await finish(env)


# MERGE PRECEDENCE
T_BOTH, T_REDIRECT, T_DEFAULT_BOTH, T_ROOT_ERROR, T_DEFAULT_COUNT = 40, 41, 42, 43, 44
HOST_ERROR_VRF = 2
BAD_HOP = 9
REDIRECT_HOP = 5
MERGE_CLASSES = {
    "both": (50, dict(acl4_enable=1, acl4_table=T_BOTH)),
    "both_bypass": (51, dict(route_enable=0, acl4_enable=1, acl4_table=T_BOTH)),
    "redirect": (52, dict(acl4_enable=1, acl4_table=T_REDIRECT)),
    "redirect_bypass": (53, dict(route_enable=0, acl4_enable=1, acl4_table=T_REDIRECT)),
    "default_both": (54, dict(acl4_enable=1, acl4_table=T_DEFAULT_BOTH)),
    "root_error_bypass": (55, dict(route_enable=0, acl4_enable=1, acl4_table=T_ROOT_ERROR)),
    "default_count": (56, dict(acl4_enable=1, acl4_table=T_DEFAULT_COUNT)),
}
BOTH_RULE = AclRule(
    family=FAMILY_IPV4,
    rule_id=40,
    rank=2,
    action=AclAction(deny=1, redirect=1, count=1, qos=3, target=route_result(KIND_NEXT_HOP, BAD_HOP)),
    dst_prefix=ipv4(10, 0, 0, 0),
    dst_len=8,
)
REDIRECT_RULE = AclRule(
    family=FAMILY_IPV4,
    rule_id=41,
    rank=2,
    action=AclAction(redirect=1, qos=4, target=route_result(KIND_NEXT_HOP, REDIRECT_HOP)),
    dst_prefix=ipv4(10, 0, 0, 0),
    dst_len=8,
)


def host_error_address(rng):
    """An address in 10/8 of the host-error VRF, and the way-0 bucket it reads."""
    address = ipv4(10, 77, rng.getrandbits(8), rng.getrandbits(8))
    return address, host_buckets(HOST_ERROR_VRF, FAMILY_IPV4, address, SMALL["host_buckets"])[0]


@cocotb.test()
async def acl_merge_precedence(dut):
    """Merge rows met together. A rule and a default action with both deny and redirect must
    give DENY without reading their uncorrectable redirect target. An uncorrectable host slot
    on the route path must give LOOKUP_ERROR ahead of deny and redirect with route_enable set,
    and must not be read with it clear, where deny and redirect apply. An uncorrectable root
    gives LOOKUP_ERROR also to a bypassed key. A redirect with route_enable clear forwards with
    source ACL redirect. A default action with count set must leave acl_count clear and its
    counter unchanged, while the deny rule counts every denied key."""
    env, loader, entries = await setup(dut, seed=5907)
    rng = env.rng
    await loader.routes([Route(0, FAMILY_IPV4, 0, 0, KIND_NEXT_HOP, 1), Route(0, FAMILY_IPV4, 8, ipv4(10, 0, 0, 0), KIND_NEXT_HOP, 4)])
    await loader.routes([Route(HOST_ERROR_VRF, FAMILY_IPV4, 0, 0, KIND_NEXT_HOP, 6)])
    error_address, bucket = host_error_address(rng)
    commands = placed_lanes(FAMILY_IPV4, 90, {0: BOTH_RULE}) + [root_command(T_BOTH, FAMILY_IPV4, acl_leaf(90, 1), [BOTH_RULE], AclAction(qos=12))]
    commands += placed_lanes(FAMILY_IPV4, 91, {0: REDIRECT_RULE})
    commands.append(root_command(T_REDIRECT, FAMILY_IPV4, acl_leaf(91, 1), [REDIRECT_RULE], AclAction(qos=6, count=1)))
    both_default = AclAction(deny=1, redirect=1, qos=8, target=route_result(KIND_NEXT_HOP, BAD_HOP))
    commands.append(root_command(T_DEFAULT_BOTH, FAMILY_IPV4, 0, [], both_default))
    commands.append(root_command(T_ROOT_ERROR, FAMILY_IPV4, 0, [], AclAction(qos=2)))
    commands.append(root_command(T_DEFAULT_COUNT, FAMILY_IPV4, 0, [], AclAction(count=1, qos=7)))
    root_word = AclRoot(valid=1, family=FAMILY_IPV4, default_action=AclAction(qos=2)).encode()
    commands.append(double_error(MEM_ACL_ROOT, 2 * T_ROOT_ERROR, root_word))
    commands.append(double_error(MEM_NEXT_HOP, BAD_HOP, entries.get(BAD_HOP, 0)))
    commands.append(double_error(MEM_HOST_SLOT0, bucket, 0))
    await loader.run(commands)
    for name, (ingress_class, fields) in MERGE_CLASSES.items():
        await env.set_profile(ingress_class, profile_word(**fields))

    lookup_error = dict(status=RES_LOOKUP_ERROR, source=SRC_NONE, match_len=0, **ZERO_NEXT_HOP, **NO_ACL)
    deny_rule = dict(status=RES_DENY, source=SRC_NONE, match_len=0, **ZERO_NEXT_HOP, **hit(BOTH_RULE))
    deny_default = dict(status=RES_DENY, source=SRC_NONE, match_len=0, **ZERO_NEXT_HOP, acl_hit=0, acl_count=0, qos=8, rule_id=0)
    redirect = dict(forward(entries, REDIRECT_HOP, SRC_REDIRECT, 0), **hit(REDIRECT_RULE))
    bypass_default = dict(status=RES_BYPASS, source=SRC_NONE, match_len=0, **ZERO_NEXT_HOP, acl_hit=0, acl_count=0, qos=6, rule_id=0)
    # (class name, VRF, address or None for 10/8, expected)
    cases = [
        ("both", 0, None, deny_rule),
        ("both", 0, ipv4(11, 1, 1, 1), dict(forward(entries, 1, SRC_DEFAULT, 0), acl_hit=0, acl_count=0, qos=12, rule_id=0)),
        ("both", 50, None, deny_rule),
        ("both", HOST_ERROR_VRF, error_address, lookup_error),
        ("both_bypass", HOST_ERROR_VRF, error_address, deny_rule),
        ("redirect", 0, None, redirect),
        ("redirect", HOST_ERROR_VRF, error_address, lookup_error),
        ("redirect_bypass", HOST_ERROR_VRF, error_address, redirect),
        ("redirect_bypass", 50, None, redirect),
        ("redirect_bypass", 0, ipv4(11, 1, 1, 1), bypass_default),
        ("default_both", 0, None, deny_default),
        ("default_both", 50, ipv4(12, 1, 1, 1), deny_default),
        ("root_error_bypass", 0, None, lookup_error),
        ("default_count", 0, None, dict(forward(entries, 4, SRC_TRIE, 8), acl_hit=0, acl_count=0, qos=7, rule_id=0)),
    ]
    keys, wants = [], []
    for name, vrf, address, want in cases:
        ingress_class, fields = MERGE_CLASSES[name]
        routed = fields.get("route_enable", 1)
        for _ in range(8):
            if address is not None:
                key = key_to(rng.getrandbits(16), vrf, FAMILY_IPV4, address, rng, ingress_class)
            else:
                # Keys that must not meet the planted host slot stay out of its bucket
                while True:
                    key = key_in(rng, FAMILY_IPV4, vrf, ipv4(10, 0, 0, 0), 8, ingress_class)
                    if not routed or host_buckets(vrf, FAMILY_IPV4, key.dst_addr, SMALL["host_buckets"])[0] != bucket:
                        break
            keys.append(key)
            wants.append(want)
    await check_shuffled(env, rng, keys, wants, "ACL merge precedence")

    denied = [key for key, want in zip(keys, wants) if want["status"] == RES_DENY and want["acl_hit"]]
    seen = await counter_values(env, MEM_RULE_COUNTER, [0, BOTH_RULE.rule_id])
    assert seen[0] == (0, 0), f"rule counter 0 counted {seen[0]} for a default action with count set"
    assert seen[BOTH_RULE.rule_id] == (len(denied), sum(key.pkt_len for key in denied)), f"deny rule counter {seen[BOTH_RULE.rule_id]}"
    await finish(env)


# ACL_SWITCH UNDER TRAFFIC
SWITCH_TABLES = (0, 31, 32, 63)
SWITCH_FAMILY = {0: FAMILY_IPV4, 31: FAMILY_IPV4, 32: FAMILY_IPV4, 63: FAMILY_IPV6}
SWITCH_CLASS = {0: 60, 31: 61, 32: 62, 63: 63}
# Batches of ACL_SWITCH, each sent at once, with the clocks to wait after it
SWITCH_BATCHES = [([0], 150), ([31, 32], 90), ([63, 63], 200), ([0, 31, 32, 63], 60), ([32], 300), ([0, 0, 0], 120), ([63, 31], 100)]


def switch_rules(table):
    """Version 0: a rule for destination top bit 0, the default forwards. Version 1: a rule
    for top bit 1, the default denies. Every key tells the versions apart."""
    family = SWITCH_FAMILY[table]
    width = ADDR_BITS[family]
    old = AclRule(family=family, rule_id=table + 1, rank=1, action=AclAction(qos=1), dst_prefix=0, dst_len=1)
    new = AclRule(family=family, rule_id=table + 100, rank=1, action=AclAction(qos=2), dst_prefix=1 << (width - 1), dst_len=1)
    return family, old, new


def switch_outcome(table, version, key):
    """(status, acl_hit, qos, rule id) by the specification."""
    family, old, new = switch_rules(table)
    top = key.dst_addr >> (ADDR_BITS[family] - 1) & 1
    if version == 0:
        return (RES_FORWARD, 1, 1, old.rule_id) if top == 0 else (RES_FORWARD, 0, 5, 0)
    return (RES_FORWARD, 1, 2, new.rule_id) if top == 1 else (RES_DENY, 0, 9, 0)


@cocotb.test()
async def acl_switch_traffic(dut):
    """ACL_SWITCH of tables 0, 31, 32 and 63, whose versions classify every key differently,
    alone, back to back and on the same table twice, under keys offered every clock. Each key
    must use the version given by the switches whose commit point is at or below its number,
    each completion must carry the new version in data bit 0, and ACL_VERSION_LO and
    ACL_VERSION_HI read after each batch must show exactly the switched bits."""
    env, loader, entries = await setup(dut, seed=5908)
    rng = env.rng
    await default_routes(loader)
    commands = []
    row = 110
    for table in SWITCH_TABLES:
        family, old, new = switch_rules(table)
        commands += placed_lanes(family, row, {0: old}) + placed_lanes(family, row + 1, {0: new})
        commands.append(root_command(table, family, acl_leaf(row, 1), [old], AclAction(qos=5), version=0))
        commands.append(root_command(table, family, acl_leaf(row + 1, 1), [new], AclAction(deny=1, qos=9), version=1))
        row += 2
        enable = dict(acl4_enable=1, acl4_table=table) if family == FAMILY_IPV4 else dict(acl6_enable=1, acl6_table=table)
        await env.set_profile(SWITCH_CLASS[table], profile_word(**enable))
    await loader.run(commands)

    def make_key():
        table = rng.choice(SWITCH_TABLES)
        family = SWITCH_FAMILY[table]
        return key_to(rng.getrandbits(16), 0, family, rng.getrandbits(ADDR_BITS[family]), rng, SWITCH_CLASS[table])

    first_key = env.sb.keys_accepted
    traffic = Traffic(env, make_key, depth=64).start()
    await env.clocks(200)
    switches = []  # (table, commit point)
    active = {table: 0 for table in SWITCH_TABLES}
    for batch, wait in SWITCH_BATCHES:
        records = await env.run_commands([acl_switch(table, tag=0x5D00 + len(switches) + n) for n, table in enumerate(batch)])
        for table, record in zip(batch, records):
            active[table] ^= 1
            completion = record.completion
            assert completion.status == ST_OK
            assert completion.data == active[table], f"ACL_SWITCH of table {table}: data {completion.data:#x}, new version {active[table]}"
            switches.append((table, completion.commit_point))
        low = await env.csr_read(CSR_ACL_VERSION_LO)
        high = await env.csr_read(CSR_ACL_VERSION_HI)
        want = sum(version << table for table, version in active.items())
        assert (high << 32) | low == want, f"ACL_VERSION reads {high:#010x}_{low:08x}, expected {want:#018x}"
        await env.clocks(wait)
    await traffic.stop()

    # Every key against the switches by commit point
    wrong = []
    near = {index: 0 for index in range(len(switches))}
    for record in env.sb.records:
        if record.number is None or record.number < first_key:
            continue
        key = record.key
        table = next(table for table, ingress_class in SWITCH_CLASS.items() if ingress_class == key.ingress_class)
        version = sum(1 for switched, point in switches if switched == table and point <= record.number) % 2
        result = record.result
        seen = (result.status, result.acl_hit, result.qos, result.rule_id)
        if seen != switch_outcome(table, version, key):
            wrong.append(f"key {record.number} table {table} version {version}: {seen}, expected {switch_outcome(table, version, key)}")
        for index, (switched, point) in enumerate(switches):
            if switched == table and abs(record.number - point) <= 32:
                near[index] += 1
    assert not wrong, f"{len(wrong)} keys used the wrong version, first {wrong[:3]}"
    lonely = [switches[index] for index, count in near.items() if count == 0]
    assert not lonely, f"switches with no key of their table within 32 keys of the commit point: {lonely}"
    await finish(env)


# ACL COMMAND CHECKS
CHECK_TABLE = 50
CHECK_CLASS = 57
LIVE_L2, LIVE_L3 = 200, 200
NODE_DEPTH = SMALL["acl_nodes"]
ROWS = SMALL["acl_rows"]


def cut_pair(field_id, width, good_offset):
    """A cut that ends at the field's top bit, and the same cut one bit higher."""
    return acl_internal(0, [(field_id, good_offset, width)]), acl_internal(0, [(field_id, good_offset + 1, width)])


def node_checks():
    """(level, address, node word, status) of ACL_NODE. The refused words go to live words of
    the check table, the taken ones to unused words."""
    out = []
    for field_id, width, offset in ((F_DST_ADDR, 3, 125), (F_SRC_ADDR, 8, 120), (F_SRC_PORT, 4, 12), (F_DST_PORT, 1, 15),
                                    (F_PROTO, 4, 4), (F_DSCP, 4, 2), (F_TCP_FLAGS, 1, 7), (F_PORT_CLASS, 8, 0)):
        good, bad = cut_pair(field_id, width, offset)
        out += [(2, 10 + field_id, good, ST_OK), (2, LIVE_L2, bad, ST_BAD_COMMAND)]
    out += [
        (2, 20, acl_internal(0, [(F_DSCP, 127, 0), (F_PROTO, 0, 2), (F_PORT_CLASS, 99, 0)]), ST_OK),
        (2, 21, acl_internal(0, [(F_DST_ADDR, 0, 3), (F_SRC_ADDR, 0, 3), (F_PROTO, 0, 2)]), ST_OK),
        (3, LIVE_L3, acl_internal(0, [(F_DST_ADDR, 0, 3), (F_SRC_ADDR, 0, 3), (F_PROTO, 0, 3)]), ST_BAD_COMMAND),
        (2, 22, acl_internal(NODE_DEPTH - 1, []), ST_OK),
        (2, LIVE_L2, acl_internal(NODE_DEPTH - 1, [(F_PROTO, 0, 1)]), ST_BAD_COMMAND),
        (3, LIVE_L3, acl_internal(1, [(F_PROTO, 0, 8)]), ST_BAD_COMMAND),
        (8, 23, acl_internal(NODE_DEPTH - 2, [(F_PROTO, 0, 1)]), ST_OK),
        (9, 24, acl_internal(0, [(F_PROTO, 0, 1)]), ST_BAD_COMMAND),
        (9, 25, acl_leaf(ROWS - 1, 0x00FF), ST_OK),
        (2, LIVE_L2, 3, ST_BAD_COMMAND),
        (3, 26, acl_leaf(ROWS - 1, 0xFF00), ST_OK),
        (3, LIVE_L3, acl_leaf(ROWS, 1), ST_BAD_COMMAND),
        (3, LIVE_L3, acl_leaf(5, 0x01FF), ST_BAD_COMMAND),
        (2, NODE_DEPTH - 1, 0, ST_OK),
    ]
    return out


def root_checks():
    """(table, version, root, status) of ACL_ROOT."""
    ipv6_leaf = AclRoot(valid=1, family=FAMILY_IPV6, default_action=AclAction(qos=1), node=acl_leaf(5, 0x0101))
    ipv4_leaf = AclRoot(valid=1, family=FAMILY_IPV4, default_action=AclAction(qos=1), node=acl_leaf(5, 0xFF00))
    unchecked = AclRoot(valid=0, family=FAMILY_IPV6, default_action=AclAction(qos=1), node=3)
    kind3 = AclRoot(valid=1, family=FAMILY_IPV4, default_action=AclAction(qos=1), node=3)
    beyond = AclRoot(valid=1, family=FAMILY_IPV4, default_action=AclAction(qos=1), node=acl_internal(NODE_DEPTH - 7, [(F_PROTO, 0, 3)]))
    cut = AclRoot(valid=1, family=FAMILY_IPV4, default_action=AclAction(qos=1), node=acl_internal(0, [(F_DSCP, 3, 4)]))
    return [
        (51, 0, ipv6_leaf, ST_BAD_COMMAND),
        (52, 0, ipv4_leaf, ST_OK),
        (53, 1, unchecked, ST_OK),
        (CHECK_TABLE, 0, kind3, ST_BAD_COMMAND),
        (CHECK_TABLE, 0, beyond, ST_BAD_COMMAND),
        (CHECK_TABLE, 0, cut, ST_BAD_COMMAND),
    ]


@cocotb.test()
async def acl_command_checks(dut):
    """ACL_NODE and ACL_ROOT words at the edges of the format checks: a cut of every field
    ending at the field's top bit and one bit higher, width-0 cuts of junk field and offset,
    cut widths of 8 and 9, child blocks ending at and one word past the next bank, internal
    nodes in levels 8 and 9, kind 3, leaf rows at and past the row count, slot masks of 8 and 9
    bits, and roots whose family decides mask bits 15:8, with valid clear taken unchecked.
    Each must complete OK or BAD_COMMAND as the checks say, and a refused word aimed at a live
    word of a tree must leave it, so keys keep their rules."""
    env, loader, entries = await setup(dut, seed=5909)
    rng = env.rng
    await default_routes(loader)
    rule_low = AclRule(family=FAMILY_IPV4, rule_id=70, rank=1, action=AclAction(qos=3, count=1), dst_prefix=0, dst_len=1)
    rule_high = AclRule(family=FAMILY_IPV4, rule_id=71, rank=1, action=AclAction(qos=4, count=1), dst_prefix=2 << 30, dst_len=2)
    live = placed_lanes(FAMILY_IPV4, 120, {0: rule_low}) + placed_lanes(FAMILY_IPV4, 121, {0: rule_high})
    live += [
        acl_node(2, LIVE_L2, acl_leaf(120, 1)),
        acl_node(2, LIVE_L2 + 1, acl_internal(LIVE_L3, [(F_DST_ADDR, 30, 1)])),
        acl_node(3, LIVE_L3, acl_leaf(121, 1)),
        root_command(CHECK_TABLE, FAMILY_IPV4, acl_internal(LIVE_L2, [(F_DST_ADDR, 31, 1)]), [rule_low, rule_high]),
    ]
    await loader.run(live)
    await env.set_profile(CHECK_CLASS, profile_word(acl4_enable=1, acl4_table=CHECK_TABLE))

    checks = [(acl_node(level, addr, word), status) for level, addr, word, status in node_checks()]
    checks += [(acl_node(level, 30, acl_leaf(1, 1)), ST_BAD_COMMAND) for level in (0, 1, 10, 15)]
    checks += [(acl_node(2, NODE_DEPTH, acl_leaf(1, 1)), ST_BAD_COMMAND)]
    checks += [(acl_root(table, version, root.encode()), status) for table, version, root, status in root_checks()]
    records = await env.run_commands([command for command, _ in checks])
    wrong = [
        f"{command}: {record.completion.status_name}, expected status {status}"
        for record, (command, status) in zip(records, checks)
        if record.completion.status != status
    ]
    assert not wrong, f"{len(wrong)} ACL commands completed against the checks: {wrong[:4]}"

    keys, wants = [], []
    for top, acl in ((0, hit(rule_low)), (1, hit(rule_low)), (2, hit(rule_high)), (3, dict(NO_HIT))):
        for _ in range(8):
            keys.append(key_in(rng, FAMILY_IPV4, 0, top << 30, 2, CHECK_CLASS))
            wants.append(dict(forward(entries, 1, SRC_DEFAULT, 0), **acl))
    await check_shuffled(env, rng, keys, wants, "tree after refused ACL commands")
    await finish(env)
