import cocotb
from cocotb.triggers import FallingEdge
from cocotb.utils import get_sim_time

from builder import Route, TableLoader, random_next_hop
from cocotb_top_spec_order import bubble_numbers
from env import UaruEnv
from review_support import AimedKeys, Traffic, check_counters, ipv4
from uaru_model import (
    acl_root,
    acl_rule,
    acl_switch,
    counter_read,
    ecmp_group,
    ecmp_member,
    mem_read,
    next_hop_entry,
    nh_write,
    profile_word,
    route_add,
    route_del,
    route_mod,
    sync,
)
from uaru_model.acl import AclAction, AclRoot, AclRule, acl_leaf
from uaru_model.codec import bits
from uaru_model.consts import (
    CSR_BUBBLES,
    CSR_STATUS,
    FAMILY_IPV4,
    FAMILY_IPV6,
    KIND_ECMP,
    KIND_NEXT_HOP,
    LATENCY,
    MEM_NH_COUNTER,
    MEM_RULE_COUNTER,
    OP_ACL_ROOT,
    OP_ACL_RULE,
    OP_ACL_SWITCH,
    OP_COUNTER_READ,
    OP_MEM_READ,
    OP_NH_WRITE,
    OP_ROUTE_ADD,
    OP_ROUTE_DEL,
    OP_ROUTE_MOD,
    RES_FORWARD,
    SIZES,
    ST_BAD_COMMAND,
    ST_EXISTS,
    ST_NOT_FOUND,
    ST_OK,
    STATUS_CMD_BUSY,
)
from uaru_model.model import WRITING_OPCODES

V4 = FAMILY_IPV4
V6 = FAMILY_IPV6
KEY_NUMBERS = 1 << 32
KEY_NUM_MASK = KEY_NUMBERS - 1  # slot_t.key_num, bits 31:0 of the packed slot
READ_STAGES = LATENCY - 8  # table reads of a key end before this stage, as the scoreboard takes it
LOAD_MARK = "key number register loaded at"
COUNT_MASK = (1 << 64) - 1

# TABLES
TOGGLED = Route(0, V4, 20, ipv4(10, 1, 128, 0), KIND_NEXT_HOP, 13)
HOST = ipv4(10, 200, 0, 1)
V6_REGION = 0x2001_0DB8_00AA << 80
LONG_PREFIX = V6_REGION | (0xBB << 64)
WRAP_ROUTES = [
    Route(0, V4, 0, 0, KIND_NEXT_HOP, 1),
    Route(0, V4, 8, ipv4(10, 0, 0, 0), KIND_NEXT_HOP, 2),
    Route(0, V4, 16, ipv4(10, 1, 0, 0), KIND_NEXT_HOP, 3),
    Route(0, V4, 24, ipv4(10, 1, 2, 0), KIND_ECMP, 5),
    Route(0, V4, 32, HOST, KIND_NEXT_HOP, 8),
    Route(0, V6, 0, 0, KIND_NEXT_HOP, 9),
    Route(0, V6, 48, V6_REGION, KIND_NEXT_HOP, 10),
    Route(0, V6, 80, LONG_PREFIX, KIND_NEXT_HOP, 11),
]
GROUP, GROUP_MEMBERS = 5, [4, 5, 6, 7]
WRAP_REGIONS = [
    (0, V4, ipv4(10, 0, 0, 0), 8),
    (0, V4, ipv4(10, 0, 0, 0), 9),
    (0, V4, ipv4(10, 1, 0, 0), 16),
    (0, V4, ipv4(10, 1, 2, 0), 24),
    (0, V4, TOGGLED.prefix, 20),
    (0, V4, HOST, 32),
    (0, V4, HOST + 1, 32),
    (0, V6, V6_REGION, 48),
    (0, V6, LONG_PREFIX, 80),
]
VERSIONED_HOP = 2  # the next hop of 10/8, rewritten with its version in egress_port

# ACL of ingress class ACL_CLASS, IPv4 table ACL_TABLE, one leaf per version
ACL_CLASS, ACL_TABLE = 5, 7
ACL_ROWS = (20, 21)
SPARE_ROW = 30
COUNTED_RULE = 3
ACL_RULES = (
    AclRule(family=V4, rule_id=COUNTED_RULE, rank=1, action=AclAction(qos=1, count=1), dst_prefix=ipv4(10, 0, 0, 0), dst_len=9),
    AclRule(family=V4, rule_id=4, rank=1, action=AclAction(qos=2, count=1), dst_prefix=ipv4(10, 1, 0, 0), dst_len=16),
)
ACL_DEFAULTS = (AclAction(qos=5), AclAction(deny=1, qos=9))


def acl_rule_command(row, rule):
    return acl_rule(0, row, V4, rule.encode())


def acl_root_command(version, default, rule):
    root = AclRoot(valid=1, family=V4, default_action=default, node=acl_leaf(ACL_ROWS[version], 1))
    return acl_root(ACL_TABLE, version, root.encode(), rules=(rule,))


def versioned_entry(version):
    return next_hop_entry(egress_port=version & 0xFF, rewrite_idx=0x2000 + version)


# KEY NUMBERS
def at_or_above(number, point):
    """Modular order of key numbers over less than 2^31 keys."""
    return (number - point) & KEY_NUM_MASK < 1 << 31


def spec_number(env, index):
    return env.model.key_number(index)


def bits_of(command, high, low):
    return bits(command.payload, high, low)


async def start_near_wrap(env, keys_before_wrap):
    """Loads the intake's key number register so that the next key is numbered
    2^32 - keys_before_wrap, and numbers the scoreboard's keys from there.

    Simulating 2^32 keys is out of reach, so the load stands for 2^32 - keys_before_wrap keys
    accepted since reset. It is made while the block is idle: no key has been accepted, no
    command is in flight and no forced bubble has gone down the pipeline for 2 L cycles, so no
    table access waits in a slot that carries the old number.
    """
    sb = env.sb
    assert sb.keys_accepted == 0 and not sb.commands and not sb.sent_keys
    bubbles = await env.csr_read(CSR_BUBBLES)
    await env.clocks(2 * env.latency)
    status = await env.csr_read(CSR_STATUS)
    assert not status & STATUS_CMD_BUSY, f"STATUS {status:#x} shows a command before the key number load"
    assert await env.csr_read(CSR_BUBBLES) == bubbles, "forced bubbles went down the pipeline before the key number load"

    number = KEY_NUMBERS - keys_before_wrap
    register = env.dut.u_key_intake.slot_s1
    await FallingEdge(env.dut.clk)
    slot = int(register.value)
    register.value = (slot & ~KEY_NUM_MASK) | number
    env.log.info("%s %d ps", LOAD_MARK, get_sim_time("ps"))
    await env.clocks(4)
    await FallingEdge(env.dut.clk)
    loaded = int(register.value) & KEY_NUM_MASK
    assert loaded == number, f"slot_s1.key_num reads {loaded:#x} after the load of {number:#x}"
    env.model.first_key = number

    # The next bubble must carry the loaded number
    completion = await env.command(sync(tag=0x7700))
    assert completion.commit_point == number, (
        f"SYNC with no key accepted since the load reports commit point {completion.commit_point:#x}, expected {number:#x}"
    )
    return number


# SETUP
async def setup(dut, seed, keys_before_wrap):
    env = UaruEnv(dut, size="small", seed=seed)
    await env.start()
    await start_near_wrap(env, keys_before_wrap)
    loader = TableLoader(env)
    hops = {index: random_next_hop(env.rng) for index in range(1, 25)}
    hops[VERSIONED_HOP] = versioned_entry(0)
    await loader.next_hops(hops)
    members = [ecmp_member(slot, hop) for slot, hop in enumerate(GROUP_MEMBERS)]
    await loader.run(members + [ecmp_group(GROUP, 0, len(GROUP_MEMBERS))])
    await loader.routes(WRAP_ROUTES)
    commands = [acl_rule_command(ACL_ROWS[version], ACL_RULES[version]) for version in (0, 1)]
    commands += [acl_root_command(version, ACL_DEFAULTS[version], ACL_RULES[version]) for version in (0, 1)]
    await loader.run(commands)
    await env.set_profile(ACL_CLASS, profile_word(acl4_enable=1, acl4_table=ACL_TABLE))
    return env


class WrapKeys:
    """Keys aimed at the routes, a quarter of them in the ACL's ingress class."""

    def __init__(self, rng):
        self.rng = rng
        self.aimed = AimedKeys(rng, WRAP_REGIONS, tag_base=0x100)

    def __call__(self):
        key = self.aimed()
        if key.family == V4 and self.rng.random() < 0.25:
            key.ingress_class = ACL_CLASS
        return key


async def finish(env):
    await env.drain()
    await check_counters(env)
    env.finish()


# CHECKS BY KEY NUMBER
def versions_seen(env, writes):
    """Every FORWARD result to the versioned next hop against the NH_WRITE commit points, in
    the block's numbering and modular order. Returns the wrong keys and, per write, how many
    of those keys lie within 8 keys below and at or above its commit point."""
    wrong = []
    near = [[0, 0] for _ in writes]
    for record in env.sb.records:
        result = record.result
        if result is None or result.status != RES_FORWARD or result.next_hop != VERSIONED_HOP:
            continue
        number = spec_number(env, record.number)
        version = 0
        for position, (point, value) in enumerate(writes):
            if at_or_above(number, point):
                version = value
                if (number - point) & KEY_NUM_MASK < 8:
                    near[position][1] += 1
            elif (point - number) & KEY_NUM_MASK <= 8:
                near[position][0] += 1
        if result.egress_port != version & 0xFF or result.rewrite_idx != 0x2000 + version:
            wrong.append(f"key {number:#x}: egress_port {result.egress_port}, expected version {version}")
    return wrong, near


def counted(env, last_point, point, mem, index):
    """(packets, bytes) of the keys from last_point up to point, both in the block's
    numbering, that hit counter index of mem, by the results seen."""
    packets = total = 0
    first, last = env.model.key_index(last_point), env.model.key_index(point)
    for record in env.sb.records[first:last]:
        result = record.result
        if mem == MEM_NH_COUNTER:
            hit = result.status == RES_FORWARD and result.next_hop == index
        else:
            hit = result.acl_hit and result.acl_count and result.rule_id == index
        if hit:
            packets += 1
            total += record.key.pkt_len & 0xFFFF
    return packets, total


def point_errors(env, record):
    """The rules of a command with a table access: its commit point is the number of a bubble
    between L cycles before its last beat and its completion, and its completion comes after
    every key below that number has passed its table reads."""
    sb = env.sb
    point = record.completion.commit_point
    index = env.model.key_index(point)
    errors = []
    numbers = bubble_numbers(sb, record.last_beat_cycle - 2 * LATENCY, record.presented_cycle)
    if index < record.commit_floor:
        errors.append(
            f"{record.command}: commit point {point:#x} below {env.model.key_number(record.commit_floor):#x}, "
            "the next key's number L cycles before its last beat"
        )
    elif index not in numbers:
        errors.append(f"{record.command}: commit point {point:#x} is no bubble's number in its window")
    elif index and record.presented_cycle < sb.accept_cycles[index - 1] + READ_STAGES:
        errors.append(
            f"{record.command}: completion {record.presented_cycle - sb.accept_cycles[index - 1]} cycles after "
            f"key {(point - 1) & KEY_NUM_MASK:#x}, below its commit point {point:#x}"
        )
    return errors


# TRAFFIC ACROSS THE WRAP
BEFORE_WRAP = 600
WRAP_LEAD = 110  # keys before the wrap at which the short commands start
NEAR = LATENCY  # keys on either side of the wrap that count as near it
ROUTE_OPCODES = (OP_ROUTE_ADD, OP_ROUTE_DEL, OP_ROUTE_MOD)
ACL_OPCODES = (OP_ACL_ROOT, OP_ACL_RULE, OP_ACL_SWITCH)
COUNTER_OPCODES = (OP_COUNTER_READ, OP_MEM_READ)


class CommandPlan:
    """Builds the command list, tracking the versioned next hop and the active ACL version."""

    def __init__(self):
        self.hop_version = 0
        self.active = 0
        self.tag = 0x7000
        self.statuses = {}  # by tag

    def add(self, command, status=ST_OK):
        command.tag = self.tag
        self.tag += 1
        self.statuses[command.tag] = status
        return command

    def hop(self):
        self.hop_version += 1
        return self.add(nh_write(VERSIONED_HOP, versioned_entry(self.hop_version)))

    def switch(self):
        self.active ^= 1
        return self.add(acl_switch(ACL_TABLE))

    def root(self, qos):
        default = AclAction(qos=qos, deny=self.active)
        return self.add(acl_root_command(self.active, default, ACL_RULES[self.active]))

    def unchanged(self):
        """Commands that read a table and change nothing."""
        return [
            self.add(sync()),
            self.add(route_add(0, V4, 8, ipv4(10, 0, 0, 0), KIND_NEXT_HOP, 2), ST_EXISTS),
            self.add(mem_read(MEM_NH_COUNTER, VERSIONED_HOP)),
            self.add(route_del(0, V4, 24, ipv4(10, 9, 9, 0)), ST_NOT_FOUND),
        ]


def short_commands(plan, member, hop, toggle):
    """Short commands of every kind, each followed by a next-hop version change, so that a
    write commits every few dozen keys."""
    commands = [
        plan.add(ecmp_member(1, member)),
        plan.switch(),
        plan.add(route_mod(0, V4, 16, ipv4(10, 1, 0, 0), KIND_NEXT_HOP, hop)),
        plan.add(counter_read(MEM_NH_COUNTER, VERSIONED_HOP, clear=True)),
        plan.add(toggle),
        plan.root(qos=member & 0xF),
        plan.add(nh_write(SIZES["small"]["next_hop"], 0), ST_BAD_COMMAND),
        plan.add(counter_read(MEM_RULE_COUNTER, COUNTED_RULE, clear=member % 2 == 0)),
    ] + plan.unchanged()
    out = []
    for command in commands:
        out += [command, plan.hop()]
    return out


def commit_errors(env, records, plan):
    """Statuses, the commit points of commands that changed nothing, and the counter reads
    against the results seen."""
    errors = []
    last_clear = {}
    for record in records:
        command, completion = record.command, record.completion
        status = plan.statuses[command.tag]
        if completion.status != status:
            errors.append(f"{command}: status {completion.status_name}, expected {status}")
            continue
        if status == ST_BAD_COMMAND:
            if completion.commit_point:
                errors.append(f"{command}: commit point {completion.commit_point:#x} with no table access")
            continue
        errors += point_errors(env, record)
        if command.opcode in COUNTER_OPCODES and bits_of(command, 5, 0) in (MEM_NH_COUNTER, MEM_RULE_COUNTER):
            mem, index = bits_of(command, 5, 0), bits_of(command, 31, 8)
            since = last_clear.get((mem, index), env.model.first_key)
            want = counted(env, since, completion.commit_point, mem, index)
            if command.opcode == OP_COUNTER_READ:
                got = completion.counter_value()
                if bits_of(command, 32, 32):
                    last_clear[(mem, index)] = completion.commit_point
            else:
                got = (completion.extra & COUNT_MASK, (completion.extra >> 64) & COUNT_MASK)
            if got != want:
                errors.append(
                    f"{command}: {got[0]} packets {got[1]} bytes at commit point {completion.commit_point:#x}, "
                    f"the results from {since:#x} give {want[0]} and {want[1]}"
                )
    return errors


def near_wrap(point):
    return point >= KEY_NUMBERS - NEAR or point < NEAR


def coverage_errors(records, plan):
    """The commit points that the test is built to reach around the wrap."""
    wanted = {
        "a write just below 2^32": lambda op, point: op in WRITING_OPCODES and point >= KEY_NUMBERS - NEAR,
        "a write just above 0": lambda op, point: op in WRITING_OPCODES and 0 < point < NEAR,
        "a route command near the wrap": lambda op, point: op in ROUTE_OPCODES and near_wrap(point),
        "an ACL command near the wrap": lambda op, point: op in ACL_OPCODES and near_wrap(point),
        "a command that changed nothing near the wrap": lambda op, point: op not in WRITING_OPCODES and near_wrap(point),
    }
    missing = []
    for label, test in wanted.items():
        if not any(
            test(record.command.opcode, record.completion.commit_point)
            for record in records
            if record.completion.status == plan.statuses[record.command.tag] != ST_BAD_COMMAND
        ):
            missing.append(label)
    return missing


def versioned_writes(records):
    """(commit point, version) of every next-hop version change, in command order."""
    writes = []
    for record in records:
        command = record.command
        if command.opcode == OP_NH_WRITE and bits_of(command, 15, 0) == VERSIONED_HOP and record.completion.status == ST_OK:
            entry = bits_of(command, 47, 16)
            writes.append((record.completion.commit_point, (entry >> 8 & 0xFFFF) - 0x2000))
    return writes


@cocotb.test()
async def wrap_traffic_commits(dut):
    """Keys every clock from 600 keys below 2^32 to past the wrap, with route, next-hop, ECMP
    and ACL commands before, across and after it. Every result must match the model, which
    takes the commit points back to key counts. Every next-hop version must be seen from its
    commit point on, in the block's numbering and modular order, by keys on both sides of
    the points near the wrap. Commands that change nothing must report a bubble's number, and
    counter reads the counts of the results below their commit point."""
    env = await setup(dut, seed=7701, keys_before_wrap=BEFORE_WRAP)
    sb = env.sb
    plan = CommandPlan()
    traffic = Traffic(env, WrapKeys(env.rng), depth=64).start()

    early = [
        plan.add(TOGGLED.add()),
        plan.hop(),
        plan.add(route_mod(0, V4, 16, ipv4(10, 1, 0, 0), KIND_NEXT_HOP, 14)),
        plan.add(acl_rule_command(SPARE_ROW, ACL_RULES[1])),
    ]
    records = await env.run_commands(early)
    await env.wait_until(lambda: sb.keys_accepted >= BEFORE_WRAP - WRAP_LEAD, 4 * BEFORE_WRAP, "keys near the wrap")
    removal = route_del(TOGGLED.vrf, TOGGLED.family, TOGGLED.length, TOGGLED.prefix)
    records += await env.run_commands(short_commands(plan, 15, 3, removal) + short_commands(plan, 16, 14, TOGGLED.add()))
    late = [
        plan.add(route_del(TOGGLED.vrf, TOGGLED.family, TOGGLED.length, TOGGLED.prefix)),
        plan.add(route_add(0, V4, 32, HOST + 1, KIND_NEXT_HOP, 16)),
        plan.add(route_mod(0, V4, 16, ipv4(10, 1, 0, 0), KIND_NEXT_HOP, 3)),
        plan.hop(),
        plan.switch(),
        plan.add(Route(0, V4, 20, ipv4(10, 1, 192, 0), KIND_NEXT_HOP, 17).add()),
        plan.add(route_del(0, V4, 32, HOST + 1)),
        plan.add(route_add(0, V6, 56, V6_REGION | (0x12 << 72), KIND_NEXT_HOP, 18)),
        plan.add(counter_read(MEM_NH_COUNTER, VERSIONED_HOP, clear=True)),
        plan.hop(),
    ]
    records += await env.run_commands(late)
    await env.clocks(200)
    await traffic.stop()

    for record in records:
        completion = record.completion
        env.log.info(
            "%s: %s, commit point %#x, service %d clocks",
            record.command,
            completion.status_name,
            completion.commit_point,
            record.presented_cycle - record.last_beat_cycle,
        )
    errors = commit_errors(env, records, plan)
    assert not errors, f"{len(errors)} commit point errors, first {errors[:3]}"
    missing = coverage_errors(records, plan)
    assert not missing, f"no commit point came as planned for {missing}"
    writes = versioned_writes(records)
    wrong, near = versions_seen(env, writes)
    assert not wrong, f"{len(wrong)} keys saw the wrong next-hop version, first {wrong[:3]}"
    lonely = [hex(point) for (point, _), sides in zip(writes, near) if near_wrap(point) and not all(sides)]
    assert not lonely, f"next-hop versions near the wrap without keys on both sides of the commit point: {lonely}"
    await finish(env)


# EXACT COMMIT POINTS AT THE WRAP
async def send_exact(env, make_key, count):
    """count keys, then wait until the last is accepted, so that every later bubble carries
    the next key's number."""
    env.send_keys([make_key() for _ in range(count)])
    await env.wait_until(lambda: not env.keys_queued(), 4 * count + 100, f"acceptance of {count} keys")


@cocotb.test()
async def wrap_exact_points(dut):
    """Keys sent in counts that stop the numbering at 2^32 - 1, 0 and 1. A next-hop change
    follows each stop at once, so that its completion must wait for the keys below its
    commit point, which at the point 0 are the keys numbered just below 2^32. After 2 L quiet
    cycles, route and ACL commands, commands that change nothing and a refused one follow,
    and each must report exactly the next key's number, or 0 for the refused one. Keys then
    run every clock, and every result must match the model and see each next-hop version
    from its commit point on."""
    keys_before_wrap = 200
    env = await setup(dut, seed=7702, keys_before_wrap=keys_before_wrap)
    sb = env.sb
    plan = CommandPlan()
    make_key = WrapKeys(env.rng)
    records = []

    stops = [
        (keys_before_wrap - 1, [plan.add(TOGGLED.add()), plan.switch(), plan.hop()] + plan.unchanged()),
        (
            1,
            [plan.add(route_mod(0, V4, 16, ipv4(10, 1, 0, 0), KIND_NEXT_HOP, 14)), plan.root(qos=3), plan.hop()]
            + plan.unchanged()
            + [plan.add(nh_write(SIZES["small"]["next_hop"], 0), ST_BAD_COMMAND)],
        ),
        (1, [plan.add(route_del(TOGGLED.vrf, TOGGLED.family, TOGGLED.length, TOGGLED.prefix)), plan.switch()] + plan.unchanged()),
    ]
    wrong = []
    for count, commands in stops:
        await send_exact(env, make_key, count)
        records += await env.run_commands([plan.hop()])
        await env.clocks(2 * env.latency)
        point = env.model.key_number(sb.keys_accepted)
        batch = await env.run_commands(commands)
        for record in batch:
            completion = record.completion
            want = 0 if plan.statuses[record.command.tag] == ST_BAD_COMMAND else point
            if completion.commit_point != want:
                wrong.append(f"{record.command}: commit point {completion.commit_point:#x}, expected {want:#x}")
        records += batch
    assert env.model.key_number(sb.keys_accepted) == 1, "the stops did not end at key number 1"
    assert not wrong, f"{len(wrong)} commit points differ from the next key's number, first {wrong[:3]}"

    traffic = Traffic(env, make_key, depth=64).start()
    await env.clocks(400)
    await traffic.stop()

    errors = commit_errors(env, records, plan)
    assert not errors, f"{len(errors)} commit point errors, first {errors[:3]}"
    writes = versioned_writes(records)
    wrong, _ = versions_seen(env, writes)
    assert not wrong, f"{len(wrong)} keys saw the wrong next-hop version, first {wrong[:3]}"
    await finish(env)
