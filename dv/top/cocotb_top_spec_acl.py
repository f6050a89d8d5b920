import cocotb

from cocotb_top_spec_keys import CSR_ACL_VERSION_HI, CSR_ACL_VERSION_LO, DEFAULT_QOS, NO_HIT, default_routes, hit, placed_lanes, root_command
from cocotb_top_spec_results import NO_ACL, ZERO_NEXT_HOP, check_all, check_shuffled, finish, forward, key_in, send_and_check, setup
from env import UaruEnv
from pin_access import PinCsr
from review_support import Traffic, double_error, errlog_head, key_to, read_word
from uaru_model import acl_switch, mem_read, profile_word, secded
from uaru_model.acl import F_DST_ADDR, AclAction, AclRoot, AclRule, acl_internal, acl_leaf
from uaru_model.codec import acl_node, acl_root, acl_rule
from uaru_model.consts import (
    ADDR_BITS,
    CSR_ECC_CORRECTED,
    CSR_ECC_UNCORRECTABLE,
    CSR_ERRLOG_STATUS,
    FAMILY_IPV4,
    FAMILY_IPV6,
    MEM_ACL_L2,
    MEM_ACL_LANE0,
    MEM_ACL_ROOT,
    NUM_MEMS,
    RES_DENY,
    RES_FORWARD,
    RES_LOOKUP_ERROR,
    SIZES,
    SRC_DEFAULT,
    SRC_NONE,
    ST_BAD_COMMAND,
    ST_OK,
    mem_data_bits,
)

SMALL = SIZES["small"]
ROWS = SMALL["acl_rows"]
SMALL_WORDS = 12_064  # every word of every memory with depth, small build
LANES = 8


async def error_counts(env):
    return await env.csr_read(CSR_ECC_CORRECTED), await env.csr_read(CSR_ECC_UNCORRECTABLE)


# INIT CLEARS EVERY WORD
READ_BATCH = 256


@cocotb.test()
async def init_every_word(dut):
    """MEM_READ of every word of every memory of the small build right after init, 12,064
    words in all. Each must return zero data, zero check bits and a zero syndrome, and no
    error may be counted or logged."""
    env = UaruEnv(dut, size="small", seed=6101)
    await env.start()
    words = [(mem, addr) for mem in range(NUM_MEMS) for addr in range(env.model.depth(mem))]
    assert len(words) == SMALL_WORDS, f"{len(words)} words with depth, the specification gives {SMALL_WORDS}"

    wrong = []
    for start in range(0, len(words), READ_BATCH):
        batch = words[start : start + READ_BATCH]
        records = await env.run_commands([mem_read(mem, addr, tag=n & 0xFFFF) for n, (mem, addr) in enumerate(batch, start)])
        for (mem, addr), record in zip(batch, records):
            completion = record.completion
            check, syndrome, corrected, uncorrectable = completion.mem_read_fields()
            if completion.status != ST_OK or completion.extra or check or syndrome or corrected or uncorrectable:
                wrong.append(f"memory {mem} word {addr}: {completion.status_name}, data {completion.extra:#x}, check {check:#x}, syndrome {syndrome:#x}")
    assert not wrong, f"{len(wrong)} words not all-zero after init, first {wrong[:4]}"

    counts = await error_counts(env)
    status = await env.csr_read(CSR_ERRLOG_STATUS)
    assert counts == (0, 0) and status == 0, f"after the reads ECC_CORRECTED, ECC_UNCORRECTABLE {counts}, ERRLOG_STATUS {status:#x}"
    await finish(env)


# ACL_VERSION AT THE SWITCH CYCLE
VERSION_TABLES = (3, 29, 34, 61)
VERSION_SWITCHES = 40
PERFORM_STAGE = 1


@cocotb.test()
async def acl_version_cycle(dut):
    """ACL_SWITCH of tables in both registers, one at a time, under keys offered every clock,
    with ACL_VERSION_LO or ACL_VERSION_HI read on the pins every three to five cycles from
    before the command to after its completion. The switch is performed at stage 1 of the
    bubble that takes the key slot just before key number commit point, and a read returns the
    register at the end of its AR cycle. So a read whose AR handshake falls in the perform cycle
    or later must show the new bit, and an earlier one the old bit. Reads must land both on the
    perform cycle and on the cycle before it."""
    env, loader, entries = await setup(dut, seed=6102)
    rng = env.rng
    await default_routes(loader)
    pins = PinCsr(dut, env)
    traffic = Traffic(env, lambda: key_to(rng.getrandbits(16), 0, FAMILY_IPV4, rng.getrandbits(32), rng), depth=64).start()
    await env.clocks(100)

    active = {table: 0 for table in VERSION_TABLES}
    trials = []
    for number in range(VERSION_SWITCHES):
        table = VERSION_TABLES[number % len(VERSION_TABLES)]
        address = CSR_ACL_VERSION_LO if table < 32 else CSR_ACL_VERSION_HI
        reads = []
        record = None
        stop_at = None
        while stop_at is None or env.cycle < stop_at:
            value, response, edge = await pins.read(address, at=env.cycle + 2 + rng.randint(0, 2))
            assert response == 0
            reads.append((edge, value))
            if record is None and len(reads) == 3:
                record = env.send_command(acl_switch(table, tag=0x6200 + number))
            if record is not None and stop_at is None and record.done.is_set():
                stop_at = env.cycle + 12
        old = sum(version << (table & 31) for table, version in active.items() if (table < 32) == (address == CSR_ACL_VERSION_LO))
        active[table] ^= 1
        new = old ^ (1 << (table & 31))
        assert record.completion.status == ST_OK and record.completion.data == active[table]
        trials.append((table, record.completion.commit_point, reads, old, new))
    await traffic.stop()

    # Perform cycle from the key slots around the commit point
    accept = env.sb.accept_cycles
    wrong, unresolved = [], []
    landed = {-1: 0, 0: 0}
    for table, point, reads, old, new in trials:
        before, after = accept[point - 1], accept[point]
        if after - before != 2:
            unresolved.append((table, point, after - before))
            continue
        perform = before + 1 + PERFORM_STAGE
        for edge, value in reads:
            want = new if edge >= perform else old
            if value != want:
                offset = edge - perform
                wrong.append(f"table {table} commit point {point}: read at perform cycle {offset:+d} gave {value:#010x}, expected {want:#010x}")
            if edge - perform in landed:
                landed[edge - perform] += 1
    env.log.info("reads on the cycle before and on the perform cycle %s, unresolved switches %s", landed, unresolved)
    assert not wrong, f"{len(wrong)} ACL_VERSION reads against the perform cycle, first {wrong[:4]}"
    assert len(unresolved) <= VERSION_SWITCHES // 4, f"switches with no single bubble between the keys around the commit point: {unresolved}"
    assert landed[-1] and landed[0], f"reads landed {landed} on the cycle before and on the perform cycle"
    await finish(env)


# ACL_ROOT REWRITE UNDER TRAFFIC
REWRITE_TABLES = {FAMILY_IPV4: 7, FAMILY_IPV6: 45}
REWRITE_CLASS = {FAMILY_IPV4: 20, FAMILY_IPV6: 21}
REWRITE_ROW = {FAMILY_IPV4: 30, FAMILY_IPV6: 32}
# Per batch, the tree written into each family's active root, and the clocks to wait after it
REWRITE_BATCHES = [("new", 150), ("off", 120), ("old", 90), ("new", 60), ("new", 200), ("off", 80), ("new", 100), ("old", 150)]


def rewrite_trees(family):
    width = ADDR_BITS[family]
    old = AclRule(family=family, rule_id=20 + family, rank=1, action=AclAction(qos=1, count=1), dst_prefix=0, dst_len=1)
    new = AclRule(family=family, rule_id=40 + family, rank=1, action=AclAction(qos=2, count=1), dst_prefix=1 << (width - 1), dst_len=1)
    return old, new


def rewrite_root(family, tree):
    old, new = rewrite_trees(family)
    table = REWRITE_TABLES[family]
    row = REWRITE_ROW[family]
    if tree == "old":
        return root_command(table, family, acl_leaf(row, 1), [old], AclAction(qos=5))
    if tree == "new":
        return root_command(table, family, acl_leaf(row + 1, 1), [new], AclAction(deny=1, qos=9))
    root = AclRoot(valid=0, family=family, default_action=AclAction(deny=1, qos=11), node=acl_leaf(row + 1, 1))
    return acl_root(table, 0, root.encode())


def rewrite_outcome(family, tree, key):
    """(status, acl_hit, qos, rule id) by the specification."""
    old, new = rewrite_trees(family)
    top = key.dst_addr >> (ADDR_BITS[family] - 1) & 1
    if tree == "old":
        return (RES_FORWARD, 1, 1, old.rule_id) if top == 0 else (RES_FORWARD, 0, 5, 0)
    if tree == "new":
        return (RES_FORWARD, 1, 2, new.rule_id) if top == 1 else (RES_DENY, 0, 9, 0)
    return (RES_FORWARD, 0, 0, 0)


@cocotb.test()
async def acl_root_rewrite(dut):
    """ACL_ROOT rewrites of the active version of an IPv4 and an IPv6 table under keys
    offered every clock, cycling among an old tree, a new tree and a root with valid clear,
    with the same tree written twice in a row once. Every key must use exactly the root
    written by the last rewrite whose commit point is at or below its number, and each
    rewrite must have keys of its table within 32 keys on both sides of its commit point."""
    env, loader, entries = await setup(dut, seed=6103)
    rng = env.rng
    await default_routes(loader)
    commands = []
    for family in (FAMILY_IPV4, FAMILY_IPV6):
        old, new = rewrite_trees(family)
        row = REWRITE_ROW[family]
        commands += placed_lanes(family, row, {0: old}) + placed_lanes(family, row + 1, {0: new})
        commands.append(rewrite_root(family, "old"))
        enable = dict(acl4_enable=1, acl4_table=REWRITE_TABLES[family]) if family == FAMILY_IPV4 else dict(acl6_enable=1, acl6_table=REWRITE_TABLES[family])
        await env.set_profile(REWRITE_CLASS[family], profile_word(**enable))
    await loader.run(commands)

    def make_key():
        family = rng.choice((FAMILY_IPV4, FAMILY_IPV6))
        return key_to(rng.getrandbits(16), 0, family, rng.getrandbits(ADDR_BITS[family]), rng, REWRITE_CLASS[family])

    first_key = env.sb.keys_accepted
    traffic = Traffic(env, make_key, depth=64).start()
    await env.clocks(200)
    rewrites = {FAMILY_IPV4: [], FAMILY_IPV6: []}  # (commit point, tree)
    for number, (tree, wait) in enumerate(REWRITE_BATCHES):
        families = (FAMILY_IPV4, FAMILY_IPV6) if number % 2 else (FAMILY_IPV6, FAMILY_IPV4)
        commands = [rewrite_root(family, tree) for family in families]
        records = await env.run_commands(commands)
        for family, record in zip(families, records):
            assert record.completion.status == ST_OK, f"ACL_ROOT {tree} of family {family}: {record.completion.status_name}"
            rewrites[family].append((record.completion.commit_point, tree))
        await env.clocks(wait)
    await traffic.stop()

    wrong = []
    near = {(family, index): [0, 0] for family in rewrites for index in range(len(rewrites[family]))}
    for record in env.sb.records:
        if record.number is None or record.number < first_key:
            continue
        key = record.key
        family = key.family
        tree = "old"
        for point, written in rewrites[family]:
            if point <= record.number:
                tree = written
        result = record.result
        seen = (result.status, result.acl_hit, result.qos, result.rule_id)
        want = rewrite_outcome(family, tree, key)
        if seen != want:
            wrong.append(f"key {record.number} family {family} tree {tree}: {seen}, expected {want}")
        for index, (point, _) in enumerate(rewrites[family]):
            if 0 < point - record.number <= 32:
                near[(family, index)][0] += 1
            elif 0 <= record.number - point < 32:
                near[(family, index)][1] += 1
    assert not wrong, f"{len(wrong)} keys used the wrong root, first {wrong[:3]}"
    lonely = [name for name, sides in near.items() if not all(sides)]
    assert not lonely, f"rewrites without keys of their table on both sides of the commit point: {lonely}"
    await finish(env)


# RESERVED BITS STORED
RESERVED_TABLE = 48
LEAF_RESERVED = ((1 << 64) - 1) ^ ((1 << 29) - 1)
INTERNAL_RESERVED = ((1 << 64) - 1) ^ ((1 << 56) - 1)
RULE6_RESERVED = ((1 << 512) - 1) ^ ((1 << 452) - 1)


@cocotb.test()
async def acl_reserved_stored(dut):
    """ACL_NODE leaves with bits 63:29 set and internal nodes with bits 63:56 set, ACL_ROOT
    words whose node holds those bits, with valid set and clear, and an ACL_RULE lane word of
    family IPv6 with bits 511:452 set. Each must complete OK, and MEM_READ must return the word
    exactly as sent with the check bits of that word and a zero syndrome."""
    env, loader, entries = await setup(dut, seed=6104)
    rng = env.rng

    def junk(mask):
        return rng.getrandbits(mask.bit_length()) & mask | (1 << (mask.bit_length() - 1))

    writes = []  # (command, memory, address, word)
    for level, addr in ((2, 17), (5, 200), (9, ROWS - 1)):
        word = acl_leaf(rng.randrange(ROWS), 0x0303) | junk(LEAF_RESERVED)
        writes.append((acl_node(level, addr, word), MEM_ACL_L2 + level - 2, addr, word))
    for level, addr in ((3, 40), (8, 255)):
        word = acl_internal(16, [(F_DST_ADDR, 28, 4)]) | junk(INTERNAL_RESERVED)
        writes.append((acl_node(level, addr, word), MEM_ACL_L2 + level - 2, addr, word))
    node = acl_leaf(9, 0x00F0) | junk(LEAF_RESERVED)
    root = AclRoot(valid=1, family=FAMILY_IPV4, default_action=AclAction(qos=3), node=node).encode()
    writes.append((acl_root(RESERVED_TABLE, 0, root), MEM_ACL_ROOT, 2 * RESERVED_TABLE, root))
    node = acl_internal(32, [(F_DST_ADDR, 120, 3)]) | junk(INTERNAL_RESERVED)
    root = AclRoot(valid=1, family=FAMILY_IPV6, default_action=AclAction(qos=4), node=node).encode()
    writes.append((acl_root(RESERVED_TABLE, 1, root), MEM_ACL_ROOT, 2 * RESERVED_TABLE + 1, root))
    root = AclRoot(valid=0, family=FAMILY_IPV4, default_action=AclAction(qos=6), node=acl_leaf(3, 1) | junk(LEAF_RESERVED)).encode()
    writes.append((acl_root(RESERVED_TABLE + 1, 1, root), MEM_ACL_ROOT, 2 * RESERVED_TABLE + 3, root))
    rule = AclRule(family=FAMILY_IPV6, rule_id=77, rank=4, action=AclAction(qos=7), dst_prefix=1 << 127, dst_len=1)
    for lane, row in ((2, 5), (7, ROWS - 1)):
        word = rule.encode() | junk(RULE6_RESERVED)
        writes.append((acl_rule(lane, row, FAMILY_IPV6, word), MEM_ACL_LANE0 + lane, row, word))

    records = await env.run_commands([command for command, _, _, _ in writes])
    refused = [f"{command}: {record.completion.status_name}" for record, (command, *_) in zip(records, writes) if record.completion.status != ST_OK]
    assert not refused, f"commands with reserved bits set refused: {refused}"
    wrong = []
    for command, mem, addr, word in writes:
        stored = await read_word(env, mem, addr)
        want_check = secded.encode(word, mem_data_bits(mem))
        if (stored.data, stored.check, stored.syndrome) != (word, want_check, 0):
            seen = f"data {stored.data:#x} check {stored.check:#x} syndrome {stored.syndrome:#x}"
            wrong.append(f"memory {mem} word {addr}: {seen}, sent {word:#x} check {want_check:#x}")
    assert not wrong, f"{len(wrong)} words not stored as sent, first {wrong[:3]}"
    await finish(env)


# LANES THAT A KEY DOES NOT READ
LANE_TABLE4, LANE_TABLE6, LANE_TABLE_OFF = 14, 15, 16
CLASS_LANE4, CLASS_LANE6, CLASS_LANE_OFF, CLASS_ACL_NONE = 22, 23, 24, 25
LANE_BASE, LANE_BASE_V6 = 150, 160
ROW_READ, ROW_CONTROL, ROW_NONE, ROW_OFF, ROW_V6 = 60, 61, 62, 63, 64
CONTROL_LANE = 1


def region_rule(family, region, rule_id, qos, slot):
    """A rule for destination top bits region (two bits), or every key with region None."""
    fields = {} if region is None else dict(dst_prefix=region << (ADDR_BITS[family] - 2), dst_len=2)
    return AclRule(family=family, rule_id=rule_id, rank=2, action=AclAction(qos=qos, count=1), slot=slot, **fields)


@cocotb.test()
async def acl_unread_lanes(dut):
    """Uncorrectable words planted in every lane that a key does not read: the other seven
    lanes of a leaf's row, all lanes of a leaf with no slot, of row 0 behind an empty node,
    of the row named by a root with valid clear, of the rows of a table whose profile does not
    enable the ACL, and the lanes that an IPv6 leaf's mask bits 14:8 would name. Keys through
    all of them must get their rule or the default action and raise no error event. Control
    keys reading one broken lane must get LOOKUP_ERROR, each adding exactly one to
    ECC_UNCORRECTABLE and merging into one log entry."""
    env, loader, entries = await setup(dut, seed=6105)
    rng = env.rng
    await default_routes(loader)
    rule_read = region_rule(FAMILY_IPV4, 0, 90, 3, 0)
    rule_control = region_rule(FAMILY_IPV4, 2, 91, 4, 2 * CONTROL_LANE)
    rule_v6 = region_rule(FAMILY_IPV6, None, 92, 6, 3)
    commands = placed_lanes(FAMILY_IPV4, ROW_READ, {0: rule_read})
    commands += placed_lanes(FAMILY_IPV4, ROW_CONTROL, {2 * CONTROL_LANE: rule_control})
    commands += placed_lanes(FAMILY_IPV6, ROW_V6, {3: rule_v6})
    children = [acl_leaf(ROW_READ, 1), 0, acl_leaf(ROW_CONTROL, 1 << (2 * CONTROL_LANE)), acl_leaf(ROW_NONE, 0)]
    commands += [acl_node(2, LANE_BASE + index, word) for index, word in enumerate(children)]
    root_node = acl_internal(LANE_BASE, [(F_DST_ADDR, 30, 2)])
    commands.append(root_command(LANE_TABLE4, FAMILY_IPV4, root_node, [rule_read, rule_control], AclAction(qos=DEFAULT_QOS)))
    # IPv6 mask bits 15:8 name no lane, so slots 8 to 14 must not read lanes 0 to 6
    commands.append(acl_node(2, LANE_BASE_V6, acl_leaf(ROW_V6, (1 << 3) | 0x7F00)))
    commands.append(root_command(LANE_TABLE6, FAMILY_IPV6, acl_internal(LANE_BASE_V6, []), [rule_v6], AclAction(qos=DEFAULT_QOS)))
    off_root = AclRoot(valid=0, family=FAMILY_IPV4, default_action=AclAction(deny=1, qos=8), node=acl_leaf(ROW_OFF, 0xFFFF))
    commands.append(acl_root(LANE_TABLE_OFF, 0, off_root.encode()))

    # Broken words
    broken = [(lane, ROW_READ) for lane in range(1, LANES)]
    broken += [(CONTROL_LANE, ROW_CONTROL)]
    broken += [(lane, row) for row in (ROW_NONE, 0, ROW_OFF) for lane in range(LANES)]
    broken += [(lane, ROW_V6) for lane in range(LANES) if lane != 3]
    commands += [double_error(MEM_ACL_LANE0 + lane, row, 0) for lane, row in broken]
    await loader.run(commands)
    await env.set_profile(CLASS_LANE4, profile_word(acl4_enable=1, acl4_table=LANE_TABLE4))
    await env.set_profile(CLASS_LANE6, profile_word(acl6_enable=1, acl6_table=LANE_TABLE6))
    await env.set_profile(CLASS_LANE_OFF, profile_word(acl4_enable=1, acl4_table=LANE_TABLE_OFF, acl6_enable=1, acl6_table=LANE_TABLE_OFF))
    await env.set_profile(CLASS_ACL_NONE, profile_word(acl4_table=LANE_TABLE4, acl6_table=LANE_TABLE6))
    counts_before = await error_counts(env)
    assert await env.csr_read(CSR_ERRLOG_STATUS) == 0, "errors logged before any key"

    keys, wants = [], []
    control = 0
    for _ in range(12):
        for child in range(4):
            keys.append(key_in(rng, FAMILY_IPV4, 0, child << 30, 2, CLASS_LANE4))
            if child == 0:
                acl = hit(rule_read)
            elif child == 2:
                acl = None
                control += 1
            else:
                acl = dict(NO_HIT)
            if acl is None:
                wants.append(dict(status=RES_LOOKUP_ERROR, source=SRC_NONE, match_len=0, **ZERO_NEXT_HOP, **NO_ACL))
            else:
                wants.append(dict(forward(entries, 1, SRC_DEFAULT, 0), **acl))
        keys.append(key_in(rng, FAMILY_IPV6, 0, 0, 0, CLASS_LANE6))
        wants.append(dict(forward(entries, 2, SRC_DEFAULT, 0), **hit(rule_v6)))
        for family in (FAMILY_IPV4, FAMILY_IPV6):
            for ingress_class in (CLASS_LANE_OFF, CLASS_ACL_NONE, 0):
                keys.append(key_in(rng, family, 0, 0, 0, ingress_class))
                wants.append(forward(entries, 1 if family == FAMILY_IPV4 else 2, SRC_DEFAULT, 0))
    await check_shuffled(env, rng, keys, wants, "keys beside broken lanes")

    counts_after = await error_counts(env)
    status, head = await errlog_head(env)
    added = (counts_after[0] - counts_before[0], counts_after[1] - counts_before[1])
    assert added == (0, control), f"ECC_CORRECTED, ECC_UNCORRECTABLE rose by {added}, expected (0, {control}) from the control keys"
    assert status == 1, f"ERRLOG_STATUS {status:#x}, expected one uncorrectable entry"
    logged = (head["mem"], head["addr"], head["uncorrectable"], head["source"], head["repeat"])
    assert logged == (MEM_ACL_LANE0 + CONTROL_LANE, ROW_CONTROL, 1, 0, control), f"log head {head}"
    await finish(env)


# ACL_RULE ROWS BEYOND THE ROW COUNT
BEYOND_TABLE = 18
CLASS_BEYOND = 26
BEYOND_ROWS = (ROWS, ROWS + 1, ROWS + 72, 2 * ROWS - 1, 2 * ROWS, 1024, 2047)


@cocotb.test()
async def acl_rule_row_beyond(dut):
    """ACL_RULE of rows 128 to 2,047 in the small build, of both families, with a deny rule
    that matches every key, into each lane. Each must complete BAD_COMMAND with commit point 0.
    The live rows that the row bits would alias to (row modulo 128) must read back unchanged with MEM_READ, and keys through them must keep their rules."""
    env, loader, entries = await setup(dut, seed=6106)
    rng = env.rng
    await default_routes(loader)
    live_rows = sorted({row % ROWS for row in BEYOND_ROWS})
    rules = {}
    commands = []
    for index, row in enumerate(live_rows):
        rule = region_rule(FAMILY_IPV4, index, 100 + index, 1 + index, 2 * index)
        rules[row] = rule
        commands += placed_lanes(FAMILY_IPV4, row, {2 * index: rule})
        commands.append(acl_node(2, 60 + index, acl_leaf(row, 1 << (2 * index))))
    root_node = acl_internal(60, [(F_DST_ADDR, 30, 2)])
    commands.append(root_command(BEYOND_TABLE, FAMILY_IPV4, root_node, list(rules.values()), AclAction(qos=DEFAULT_QOS)))
    await loader.run(commands)
    await env.set_profile(CLASS_BEYOND, profile_word(acl4_enable=1, acl4_table=BEYOND_TABLE))
    before = {}
    for lane in range(LANES):
        for row in live_rows:
            before[(lane, row)] = (await read_word(env, MEM_ACL_LANE0 + lane, row)).data

    deny4 = AclRule(family=FAMILY_IPV4, rule_id=200, rank=0, action=AclAction(deny=1, qos=13))
    deny6 = AclRule(family=FAMILY_IPV6, rule_id=201, rank=0, action=AclAction(deny=1, qos=13))
    bad = []
    for number, row in enumerate(BEYOND_ROWS):
        for lane in (number % LANES, LANES - 1 - number % LANES):
            bad.append(acl_rule(lane, row, FAMILY_IPV4, deny4.encode() | (deny4.encode() << 256), tag=0x6300 + len(bad)))
            bad.append(acl_rule(lane, row, FAMILY_IPV6, deny6.encode(), tag=0x6300 + len(bad)))
    records = await env.run_commands(bad)
    wrong = [
        f"{record.command}: {record.completion.status_name}, commit point {record.completion.commit_point}"
        for record in records
        if (record.completion.status, record.completion.commit_point) != (ST_BAD_COMMAND, 0)
    ]
    assert not wrong, f"{len(wrong)} ACL_RULE commands beyond the row count not refused, first {wrong[:3]}"

    changed = []
    for (lane, row), data in before.items():
        stored = await read_word(env, MEM_ACL_LANE0 + lane, row)
        if stored.data != data or stored.syndrome:
            changed.append(f"lane {lane} row {row}: {stored.data:#x}, was {data:#x}")
    assert not changed, f"{len(changed)} lane words changed by refused commands, first {changed[:2]}"

    keys, wants = [], []
    for index, row in enumerate(live_rows):
        for _ in range(8):
            keys.append(key_in(rng, FAMILY_IPV4, 0, index << 30, 2, CLASS_BEYOND))
            wants.append(dict(forward(entries, 1, SRC_DEFAULT, 0), **hit(rules[row])))
    records = await send_and_check(env, keys)
    check_all(records, wants, "rules after refused ACL_RULE commands")
    await finish(env)
