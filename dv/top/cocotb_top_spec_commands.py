import cocotb

from builder import Route, TableLoader, random_next_hop
from cocotb_top_exhaust import Filler
from env import UaruEnv, ready_random
from review_support import (
    STRIDE,
    AimedKeys,
    Traffic,
    check_counters,
    find_trie_node,
    internal_bit,
    ipv4,
    key_to,
    node_fields,
    read_word,
)
from uaru_model import (
    acl_node,
    acl_root,
    acl_rule,
    acl_switch,
    counter_read,
    ecmp_group,
    ecmp_group_raw,
    ecmp_member,
    malformed,
    mem_inject,
    mem_read,
    mem_write,
    nh_write,
    route_add,
    route_del,
    route_mod,
    route_raw,
    secded,
    sync,
)
from uaru_model.acl import AclAction, AclRoot, acl_leaf
from uaru_model.codec import next_hop_entry
from uaru_model.model import CommitEntry, UaruModel, prefix_top
from uaru_model.consts import (
    ADDR_BITS,
    CSR_HOST_ROUTES,
    CSR_LONG_PREFIX_ROUTES,
    FAMILY_IPV4,
    FAMILY_IPV6,
    KIND_ECMP,
    KIND_NEXT_HOP,
    MEM_ACL_L2,
    MEM_ACL_LANE0,
    MEM_ACL_ROOT,
    MEM_ECMP_GROUP,
    MEM_ECMP_MEMBER,
    MEM_NEXT_HOP,
    MEM_NH_COUNTER,
    MEM_ROUTE_RESULT,
    MEM_RULE_COUNTER,
    OP_MEM_WRITE,
    OP_NH_WRITE,
    OP_ROUTE_ADD,
    OP_ROUTE_DEL,
    OP_ROUTE_MOD,
    RESULT_WORD_BITS,
    SIZES,
    STATUS_NAMES,
    ST_BAD_COMMAND,
    ST_EXISTS,
    ST_NOT_FOUND,
    ST_OK,
    ST_TABLE_FULL,
)

V4 = FAMILY_IPV4
V6 = FAMILY_IPV6
SMALL = SIZES["small"]
MASK128 = (1 << 128) - 1
NEXT_HOPS = 16
DOC6 = 0x2001_0DB8 << 96


# SETUP
async def setup(dut, seed, model_class=None, **options):
    env = UaruEnv(dut, size="small", seed=seed, **options)
    await env.start()
    if model_class is not None:
        env.model = env.sb.model = model_class(env.size, **env.model_options)
    loader = TableLoader(env)
    await loader.next_hops({index: next_hop_entry(egress_port=index, rewrite_idx=0x100 + index) for index in range(NEXT_HOPS + 1)})
    return env, loader


async def finish(env, traffic=None):
    if traffic is not None:
        await traffic.stop()
    env.set_completion_backpressure(None)
    await env.drain()
    await check_counters(env)
    env.finish()


def expect(records, expected):
    """Each record's status against the specification's outcome for its command."""
    assert len(records) == len(expected)
    for record, status in zip(records, expected):
        assert record.completion.status == status, (
            f"{record.command}: completed {record.completion.status_name}, the specification gives {STATUS_NAMES[status]}"
        )


def with_beats(command, beats):
    """A copy of command whose beats 1 and up are the given 128-bit values."""
    copy = malformed(command)
    for number, value in enumerate(beats, start=1):
        shift = 128 * number - 32
        copy.payload = (copy.payload & ~(MASK128 << shift)) | (value << shift)
    return copy


def with_reserved(command, masks):
    """A copy of command with header bits 15:12 and every listed reserved payload range set."""
    copy = malformed(command)
    copy.info.pop("malformed")
    copy.reserved_header = 0xF
    for high, low in masks:
        copy.payload |= ((1 << (high - low + 1)) - 1) << low
    return copy


# MALFORMED FRAMES WITH LOOK-ALIKE BEATS
@cocotb.test()
async def spec_cmd_resync_lookalike(dut):
    """Malformed frames of every kind whose discarded beats are well-formed NH_WRITE and SYNC
    headers, sent back to back under full key rate. Each frame must give exactly one
    BAD_COMMAND, no discarded beat may act, and the beat after each tlast is a header."""
    env, loader = await setup(dut, seed=7101)
    rng = env.rng
    await loader.routes([Route(0, V4, 8, ipv4(10, 0, 0, 0), KIND_NEXT_HOP, 1), Route(0, V4, 16, ipv4(10, 9, 0, 0), KIND_NEXT_HOP, 2)])
    traffic = Traffic(env, AimedKeys(rng, [(0, V4, ipv4(10, 0, 0, 0), 8), (0, V4, ipv4(10, 9, 0, 0), 16)], miss_share=0), depth=64).start()
    env.set_completion_backpressure(ready_random(rng, 0.6))
    await env.clocks(200)

    # Look-alike headers that would move every key if they acted
    poison = [nh_write(index, next_hop_entry(egress_port=0xE0 + index, drop=1), tag=0xDEAD).beat_values()[0] for index in (1, 2)]
    barrier = sync(tag=0xBEEF).beat_values()[0]
    good_add = route_add(0, V4, 24, ipv4(10, 9, 9, 0), index=3)
    frames = [
        ("tlast late by two", with_beats(malformed(nh_write(4, 0x44), frame_beats=3), poison)),
        ("beats field 3 on a one-beat opcode", with_beats(malformed(nh_write(4, 0x45), beats=3, frame_beats=3), poison)),
        ("beats field 0", with_beats(malformed(sync(), beats=0, frame_beats=2), poison[:1])),
        ("beats field 15", with_beats(malformed(sync(), beats=15, frame_beats=4), [poison[0], barrier, poison[1]])),
        ("unknown opcode, two beats", with_beats(malformed(sync(), opcode=0x7E, beats=2, frame_beats=2), poison[1:])),
        ("unknown opcode 0x00", with_beats(malformed(sync(), opcode=0x00, beats=3, frame_beats=3), [barrier, poison[0]])),
        ("MEM_WRITE cut at beat 3", with_beats(malformed(mem_write(MEM_NEXT_HOP, 1, 0), frame_beats=3), poison)),
        ("ROUTE_ADD with tlast on its header", malformed(good_add, frame_beats=1)),
        ("ROUTE_ADD beats field 1, two beats", with_beats(malformed(good_add, beats=1), poison[:1])),
        ("ACL_RULE one beat long", with_beats(malformed(acl_rule(0, 0, V4, 0), frame_beats=6), [0, 0, 0, 0, poison[0]])),
    ]
    commands, expected = [], []
    for number, (label, frame) in enumerate(frames):
        frame.tag = 0x7100 + number
        frame.info["case"] = label
        commands.append(frame)
        expected.append(ST_BAD_COMMAND)
        follower = nh_write(5 + number % 8, random_next_hop(rng), tag=0x7180 + number)
        commands.append(follower)
        expected.append(ST_OK)
    commands.append(good_add)
    expected.append(ST_OK)
    good_add.tag = 0x71FF
    records = await env.run_commands(commands, limit=100_000)

    expect(records, expected)
    for record in records:
        assert record.completion.opcode == record.command.opcode & 0xFF and record.completion.tag == record.command.tag
    for hop_index in (1, 2):
        word = await read_word(env, MEM_NEXT_HOP, hop_index)
        want = next_hop_entry(egress_port=hop_index, rewrite_idx=0x100 + hop_index)
        assert word.data == want, f"next hop {hop_index} changed by a discarded beat: {word.data:#x}"
    await finish(env, traffic)


# RESERVED BITS OF EVERY OPCODE
RESERVED = {
    "route": [(15, 9), (95, 42)],
    "nh": [(95, 48)],
    "member": [(95, 32)],
    "node": [(7, 4), (63, 20), (223, 128)],
    "rule": [(7, 3), (23, 19), (95, 25)],
    "root": [(7, 6), (95, 9), (223, 187)],
    "switch": [(95, 6)],
    "counter": [(7, 6), (95, 33)],
    "read": [(7, 6), (95, 32)],
    "write": [(7, 6), (95, 49)],
    "inject": [(7, 6), (46, 42), (95, 58)],
    "sync": [(95, 0)],
}


@cocotb.test()
async def spec_cmd_reserved_every_opcode(dut):
    """Every opcode with header bits 15:12 and every reserved payload bit set, under traffic.
    Each must act exactly as its clean form: status, stored words and the keys' results."""
    env, loader = await setup(dut, seed=7102)
    rng = env.rng
    node_word = acl_leaf(9, 0b11) | (rng.getrandbits(35) << 29)
    rule_word = rng.getrandbits(512) & ~((1 << 511) | (1 << 255))  # both IPv4 rules invalid
    root = AclRoot(default_action=AclAction()).encode()
    nh_entry = next_hop_entry(egress_port=0x5A, rewrite_idx=0x777)
    dirty = [
        (with_reserved(nh_write(5, nh_entry), RESERVED["nh"]), ST_OK),
        (with_reserved(ecmp_member(200, 5), RESERVED["member"]), ST_OK),
        (with_reserved(ecmp_member(201, 6), RESERVED["member"]), ST_OK),
        (with_reserved(ecmp_group(3, 200, 2), RESERVED["nh"]), ST_OK),
        (with_reserved(route_add(0, V4, 16, ipv4(10, 5, 0, 0), kind=KIND_ECMP, index=3), RESERVED["route"]), ST_OK),
        (with_reserved(route_add(0, V4, 16, ipv4(10, 6, 0, 0), index=5), RESERVED["route"]), ST_OK),
        (with_reserved(route_mod(0, V4, 16, ipv4(10, 6, 0, 0), index=6), RESERVED["route"]), ST_OK),
        (with_reserved(route_raw(OP_ROUTE_DEL, 0, V4, 16, ipv4(10, 7, 0, 0), (3 << 16) | 0xFFFF), RESERVED["route"]), ST_NOT_FOUND),
        (with_reserved(acl_node(4, 17, node_word), RESERVED["node"]), ST_OK),
        (with_reserved(acl_rule(2, 9, V4, rule_word), RESERVED["rule"]), ST_OK),
        (with_reserved(acl_root(12, 1, root), RESERVED["root"]), ST_OK),
        (with_reserved(acl_switch(12), RESERVED["switch"]), ST_OK),
        (with_reserved(counter_read(MEM_NH_COUNTER, 6, clear=True), RESERVED["counter"]), ST_OK),
        (with_reserved(counter_read(MEM_RULE_COUNTER, 3), RESERVED["counter"]), ST_OK),
        (with_reserved(mem_write(MEM_NEXT_HOP, 9, 0x1234_5678), RESERVED["write"]), ST_OK),
        (with_reserved(mem_inject(MEM_NEXT_HOP, 10, 4), RESERVED["inject"]), ST_OK),
        (with_reserved(sync(), RESERVED["sync"]), ST_OK),
        (with_reserved(mem_read(MEM_NEXT_HOP, 5), RESERVED["read"]), ST_OK),
        (with_reserved(mem_read(MEM_ECMP_GROUP, 3), RESERVED["read"]), ST_OK),
        (with_reserved(mem_read(MEM_ACL_ROOT, 2 * 12 + 1), RESERVED["read"]), ST_OK),
    ]
    # bit_b equal to bit_a is ignored while two_bits is clear
    lone = mem_inject(MEM_NEXT_HOP, 11, 4)
    lone.payload |= 4 << 48
    dirty.append((lone, ST_OK))

    regions = [(0, V4, ipv4(10, 5, 0, 0), 16), (0, V4, ipv4(10, 6, 0, 0), 16), (0, V4, ipv4(10, 7, 0, 0), 16)]
    await loader.routes([Route(0, V4, 8, ipv4(10, 0, 0, 0), KIND_NEXT_HOP, 1)])
    traffic = Traffic(env, AimedKeys(rng, regions, miss_share=0), depth=64).start()
    await env.clocks(100)
    for number, (command, _) in enumerate(dirty):
        command.tag = 0x7200 + number
    records = await env.run_commands([command for command, _ in dirty], limit=200_000)
    expect(records, [status for _, status in dirty])

    # Node and lane words as sent
    node = await read_word(env, MEM_ACL_L2 + 2, 17)
    assert node.data == node_word and not node.syndrome, f"ACL_NODE stored {node.data:#x}, sent {node_word:#x}"
    rule = await read_word(env, MEM_ACL_LANE0 + 2, 9)
    assert rule.data == rule_word and not rule.syndrome, "ACL_RULE stored another lane word than the one sent"
    await finish(env, traffic)


# REFUSALS AT THEIR BOUNDARIES
def boundary_cases(rng):
    """(command, status) pairs on both sides of every refusal condition of the small build."""
    next_hops, groups, members = SMALL["next_hop"], SMALL["ecmp_group"], SMALL["ecmp_member"]
    nodes, rows = SMALL["acl_nodes"], SMALL["acl_rows"]
    rule_counters, nh_counters = SMALL["rule_counters"], SMALL["nh_counters"]
    width = 32
    top_bit = width + secded.check_bits(width) - 1  # W + r
    host6 = DOC6 | rng.getrandbits(96)
    leaf = acl_leaf(1, 1)
    cases = [
        # Prefix lengths
        (route_add(0, V4, 32, ipv4(10, 3, 3, 3), index=1), ST_OK),
        (route_add(0, V4, 33, ipv4(10, 3, 3, 3), index=1), ST_BAD_COMMAND),
        (route_add(0, V4, 255, ipv4(10, 3, 3, 3), index=1), ST_BAD_COMMAND),
        (route_add(0, V6, 128, host6, index=1), ST_OK),
        (route_add(0, V6, 129, host6, index=1), ST_BAD_COMMAND),
        (route_del(0, V4, 33, ipv4(10, 3, 3, 3)), ST_BAD_COMMAND),
        (route_mod(0, V4, 33, ipv4(10, 3, 3, 3), index=2), ST_BAD_COMMAND),
        (route_mod(0, V6, 129, host6, index=2), ST_BAD_COMMAND),
        # Route results
        (route_add(0, V4, 20, ipv4(10, 4, 0, 0), index=next_hops - 1), ST_OK),
        (route_add(0, V4, 20, ipv4(10, 4, 16, 0), index=next_hops), ST_BAD_COMMAND),
        (route_add(0, V4, 20, ipv4(10, 4, 16, 0), kind=KIND_ECMP, index=groups - 1), ST_OK),
        (route_add(0, V4, 20, ipv4(10, 4, 32, 0), kind=KIND_ECMP, index=groups), ST_BAD_COMMAND),
        (route_raw(OP_ROUTE_ADD, 0, V4, 20, ipv4(10, 4, 32, 0), 2 << 16), ST_BAD_COMMAND),
        (route_raw(OP_ROUTE_MOD, 0, V4, 20, ipv4(10, 4, 0, 0), (3 << 16) | 1), ST_BAD_COMMAND),
        (route_mod(0, V4, 20, ipv4(10, 4, 0, 0), kind=KIND_ECMP, index=groups), ST_BAD_COMMAND),
        (route_mod(0, V4, 32, ipv4(10, 3, 3, 3), index=next_hops), ST_BAD_COMMAND),
        (route_raw(OP_ROUTE_DEL, 0, V4, 20, ipv4(10, 4, 16, 0), (3 << 16) | 0xFFFF), ST_OK),
        # Next hops, groups and members
        (nh_write(next_hops - 1, 0x3FF), ST_OK),
        (nh_write(next_hops, 0x2AA), ST_BAD_COMMAND),
        (nh_write(0xFFFF, 0x155), ST_BAD_COMMAND),
        (ecmp_member(members - 1, next_hops - 1), ST_OK),
        (ecmp_member(members, 1), ST_BAD_COMMAND),
        (ecmp_member(0, next_hops), ST_BAD_COMMAND),
        (ecmp_group(groups - 1, members - 1, 1), ST_OK),
        (ecmp_group(groups, 0, 1), ST_BAD_COMMAND),
        (ecmp_group(5, members - 4, 4), ST_OK),
        (ecmp_group(5, members - 4, 5), ST_BAD_COMMAND),
        (ecmp_group(6, members, 0), ST_OK),
        (ecmp_group(6, members + 1, 0), ST_BAD_COMMAND),
        (ecmp_group_raw(7, 4097 << 16), ST_BAD_COMMAND),
        (ecmp_group_raw(7, 0xFFFF | (1 << 16)), ST_BAD_COMMAND),
        # ACL words
        (acl_node(2, nodes - 1, 0), ST_OK),
        (acl_node(9, nodes - 1, 0), ST_OK),
        (acl_node(1, 0, leaf), ST_BAD_COMMAND),
        (acl_node(10, 0, leaf), ST_BAD_COMMAND),
        (acl_node(0, 0, leaf), ST_BAD_COMMAND),
        (acl_node(15, 0, leaf), ST_BAD_COMMAND),
        (acl_node(2, nodes, leaf), ST_BAD_COMMAND),
        (acl_node(9, nodes, leaf), ST_BAD_COMMAND),
        (acl_rule(7, rows - 1, V6, 0), ST_OK),
        (acl_rule(0, rows, V4, 0x5A5A << 100), ST_BAD_COMMAND),
        (acl_root(63, 1, AclRoot().encode()), ST_OK),
        # Counters
        (counter_read(MEM_RULE_COUNTER, rule_counters - 1), ST_OK),
        (counter_read(MEM_RULE_COUNTER, rule_counters), ST_BAD_COMMAND),
        (counter_read(MEM_NH_COUNTER, nh_counters - 1), ST_OK),
        (counter_read(MEM_NH_COUNTER, nh_counters), ST_BAD_COMMAND),
        (counter_read(MEM_RULE_COUNTER - 1, 0), ST_BAD_COMMAND),
        (counter_read(MEM_NH_COUNTER + 1, 0), ST_BAD_COMMAND),
        # Raw access
        (mem_read(MEM_NEXT_HOP, next_hops - 1), ST_OK),
        (mem_read(MEM_NEXT_HOP, next_hops), ST_BAD_COMMAND),
        (mem_read(63, 0), ST_BAD_COMMAND),
        (mem_write(MEM_ECMP_MEMBER, members, 1), ST_BAD_COMMAND),
        (mem_write(44, 0, 1), ST_BAD_COMMAND),
        (mem_inject(MEM_NEXT_HOP, next_hops - 2, top_bit), ST_OK),
        (mem_inject(MEM_NEXT_HOP, next_hops - 2, top_bit + 1), ST_BAD_COMMAND),
        (mem_inject(MEM_NEXT_HOP, next_hops - 2, top_bit), ST_OK),
        (mem_inject(MEM_NEXT_HOP, next_hops - 3, 0, top_bit), ST_OK),
        (mem_inject(MEM_NEXT_HOP, next_hops - 3, 0, top_bit + 1), ST_BAD_COMMAND),
        (mem_inject(MEM_NEXT_HOP, next_hops - 3, 5, 5), ST_BAD_COMMAND),
        (mem_inject(MEM_NEXT_HOP, next_hops - 3, 0, top_bit), ST_OK),
        (mem_inject(MEM_NEXT_HOP, next_hops, 0), ST_BAD_COMMAND),
        (mem_inject(63, 0, 0), ST_BAD_COMMAND),
        (mem_inject(MEM_ACL_LANE0 + 3, 100, 522), ST_OK),
        (mem_inject(MEM_ACL_LANE0 + 3, 100, 523), ST_BAD_COMMAND),
        (mem_inject(MEM_ACL_LANE0 + 3, 100, 522), ST_OK),
        (mem_inject(MEM_NH_COUNTER, nh_counters - 4, 136), ST_OK),
        (mem_inject(MEM_NH_COUNTER, nh_counters - 4, 137), ST_BAD_COMMAND),
        (mem_inject(MEM_NH_COUNTER, nh_counters - 4, 136), ST_OK),
        # High index bits
        (nh_write(0x8000 | 5, 0x1AB), ST_BAD_COMMAND),
        (ecmp_member(0x8000 | 1, 4), ST_BAD_COMMAND),
        (ecmp_group(0x4000 | 1, 0, 1), ST_BAD_COMMAND),
        (mem_write(MEM_NEXT_HOP, (1 << 23) | 6, 0x1CD), ST_BAD_COMMAND),
        (mem_read(MEM_NEXT_HOP, 1 << 23), ST_BAD_COMMAND),
        (counter_read(MEM_NH_COUNTER, 1 << 23), ST_BAD_COMMAND),
        (mem_inject(MEM_NEXT_HOP, (1 << 20) | 7, 3), ST_BAD_COMMAND),
        (acl_node(3, 0x800 | 5, leaf), ST_BAD_COMMAND),
        (acl_rule(1, 0x400 | 6, V4, 0x77 << 100), ST_BAD_COMMAND),
    ]
    return cases


@cocotb.test()
async def spec_cmd_refusal_boundaries(dut):
    """Every refusal condition of every opcode at its boundary: the last value in range is
    taken and the first beyond it completes BAD_COMMAND, under traffic. A refused index
    must not fold onto word 0, so the words at index 0 are read back afterwards."""
    env, loader = await setup(dut, seed=7103)
    rng = env.rng
    await loader.run([ecmp_member(0, 2), ecmp_member(1, 3), ecmp_group(0, 0, 2)])
    await loader.routes([Route(0, V4, 8, ipv4(10, 0, 0, 0), KIND_NEXT_HOP, 0), Route(0, V4, 16, ipv4(10, 8, 0, 0), KIND_ECMP, 0)])
    regions = [(0, V4, ipv4(10, 0, 0, 0), 8), (0, V4, ipv4(10, 8, 0, 0), 16), (0, V4, ipv4(10, 3, 3, 3), 32)]
    regions.append((0, V4, ipv4(10, 4, 0, 0), 18))
    traffic = Traffic(env, AimedKeys(rng, regions, miss_share=0), depth=64).start()
    env.set_completion_backpressure(ready_random(rng, 0.7))
    await env.clocks(100)

    cases = boundary_cases(rng)
    for number, (command, _) in enumerate(cases):
        command.tag = 0x7300 + number
    records = await env.run_commands([command for command, _ in cases], limit=400_000)
    expect(records, [status for _, status in cases])
    for record in records:
        if record.completion.status == ST_BAD_COMMAND:
            assert record.completion.commit_point == 0, f"{record.command}: refused with commit point {record.completion.commit_point}"

    # Words a folded index would have hit
    folded = [(MEM_NEXT_HOP, addr) for addr in (0, 5, 6, 7, SMALL["next_hop"] - 1)]
    folded += [(MEM_ECMP_GROUP, 0), (MEM_ECMP_GROUP, 1), (MEM_ECMP_MEMBER, 0), (MEM_ECMP_MEMBER, 1), (MEM_ACL_ROOT, 0)]
    for mem, addr in folded:
        await read_word(env, mem, addr, tag=0x73F0 + mem)
    for level, addr in ((2, 0), (9, 0), (3, 5)):
        word = await read_word(env, MEM_ACL_L2 + level - 2, addr)
        assert word.data == 0, f"ACL level {level} word {addr} holds {word.data:#x} after refused node writes"
    for lane, row in ((0, 0), (1, 6)):
        word = await read_word(env, MEM_ACL_LANE0 + lane, row)
        assert word.data == 0, f"rule row {row} of lane {lane} changed by an ACL_RULE beyond the row count"
    await finish(env, traffic)


# EVERY KEY SIDE OF EVERY COMMIT POINT
A_ADDRESS = ipv4(10, 1, 2, 7)


def boundary_steps():
    """(command, whether it changes the result of every key to A_ADDRESS). The steps that
    change nothing put the tables back for the next round."""
    return [
        (nh_write(1, next_hop_entry(egress_port=0x91)), True),
        (route_mod(0, V4, 16, ipv4(10, 1, 0, 0), index=2), True),
        (route_add(0, V4, 24, ipv4(10, 1, 2, 0), index=3), True),
        (route_add(0, V4, 32, A_ADDRESS, index=4), True),
        (route_mod(0, V4, 32, A_ADDRESS, kind=KIND_ECMP, index=5), True),
        (ecmp_member(100, 7), True),
        (ecmp_group(5, 101, 1), True),
        (mem_write(MEM_NEXT_HOP, 8, next_hop_entry(egress_port=0x98, punt=1)), True),
        (route_del(0, V4, 32, A_ADDRESS), True),
        (route_mod(0, V4, 24, ipv4(10, 1, 2, 0), kind=KIND_ECMP, index=5), True),
        (route_del(0, V4, 24, ipv4(10, 1, 2, 0)), True),
        (route_del(0, V4, 16, ipv4(10, 1, 0, 0)), True),
        (route_mod(0, V4, 0, 0, index=10), True),
        (route_del(0, V4, 0, 0), True),
        (route_add(0, V4, 0, 0, index=9), True),
        (route_add(0, V4, 16, ipv4(10, 1, 0, 0), index=1), True),
        (nh_write(1, next_hop_entry(egress_port=1, rewrite_idx=0x101)), True),
        (ecmp_member(100, 6), False),
        (ecmp_group(5, 100, 1), False),
        (mem_write(MEM_NEXT_HOP, 8, next_hop_entry(egress_port=8, rewrite_idx=0x108)), False),
    ]


B_ADDRESS = DOC6 | (0xC0DE << 64) | (0x5A << 40) | 0x1234
B_LONG = B_ADDRESS >> 48 << 48
B_LONGER = B_ADDRESS >> 28 << 28


def boundary_steps_v6():
    """The IPv6 counterpart of boundary_steps, through the long-prefix and host tables."""
    return [
        (route_add(0, V6, 80, B_LONG, index=2), True),
        (route_mod(0, V6, 80, B_LONG, index=3), True),
        (route_add(0, V6, 100, B_LONGER, index=5), True),
        (route_add(0, V6, 128, B_ADDRESS, index=4), True),
        (route_mod(0, V6, 128, B_ADDRESS, kind=KIND_ECMP, index=5), True),
        (route_del(0, V6, 128, B_ADDRESS), True),
        (route_del(0, V6, 100, B_LONGER), True),
        (route_del(0, V6, 80, B_LONG), True),
        (route_add(0, V6, 64, B_ADDRESS >> 64 << 64, index=7), True),
        (route_mod(0, V6, 64, B_ADDRESS >> 64 << 64, index=8), True),
        (route_del(0, V6, 64, B_ADDRESS >> 64 << 64), True),
        (route_del(0, V6, 48, DOC6), True),
        (route_mod(0, V6, 0, 0, index=10), True),
        (route_del(0, V6, 0, 0), True),
        (route_add(0, V6, 0, 0, index=9), True),
        (route_add(0, V6, 48, DOC6, index=1), True),
    ]


async def walk_boundaries(env, family, address, make_steps, tag_base):
    """Three rounds of make_steps() with keys to address at one per clock: one command at a
    time, the same under completion backpressure, then all queued at once. The two keys
    around the commit point of every changing step must get different results."""
    rng = env.rng
    tags = iter(range(1 << 30))
    traffic = Traffic(env, lambda: key_to(next(tags), 0, family, address, rng), depth=64).start()
    await env.clocks(200)
    exercised = 0
    for round_number in range(3):
        steps = make_steps()
        for number, (command, _) in enumerate(steps):
            command.tag = tag_base + 32 * round_number + number
        if round_number == 1:
            env.set_completion_backpressure(ready_random(rng, 0.5))
        if round_number < 2:
            records = []
            for command, _ in steps:
                records += await env.run_commands([command])
                await env.clocks(rng.randint(0, 40))
        else:
            records = await env.run_commands([command for command, _ in steps], limit=200_000)
        expect(records, [ST_OK] * len(steps))
        await env.clocks(3 * env.latency)
        for record, (_, changes) in zip(records, steps):
            point = record.completion.commit_point
            assert 0 < point < record.keys_at_completion, f"{record.command}: commit point {point} not inside the key stream"
            before, after = env.sb.records[point - 1], env.sb.records[point]
            assert after.accept_cycle - before.accept_cycle <= 8, f"{record.command}: keys {point - 1} and {point} are not close"
            if changes and before.result is not None and after.result is not None:
                assert before.result.differences(after.result, ignore=("tag", "flow_hash")), (
                    f"{record.command}: keys {point - 1} and {point} got the same result, so the commit point "
                    "does not separate the old table from the new one"
                )
                exercised += 1
    env.log.info("%d commit points with both neighbours checked", exercised)
    changing = sum(1 for _, changes in make_steps() if changes)
    assert exercised == 3 * changing, f"{exercised} of {3 * changing} commit points had both neighbouring results"
    await finish(env, traffic)


@cocotb.test()
async def spec_cmd_commit_boundary(dut):
    """Keys to one IPv4 address at one per clock while each opcode that writes a route, next
    hop, group or member table changes their result. Keys below each commit point must see
    the old result and keys at or above it the new one (the scoreboard checks every key), and
    the key just below and the key at each commit point must differ, so every boundary is
    exercised."""
    env, loader = await setup(dut, seed=7104)
    await loader.run([ecmp_member(100, 6), ecmp_member(101, 8), ecmp_group(5, 100, 1)])
    await loader.routes([Route(0, V4, 0, 0, KIND_NEXT_HOP, 9), Route(0, V4, 16, ipv4(10, 1, 0, 0), KIND_NEXT_HOP, 1)])
    await walk_boundaries(env, V4, A_ADDRESS, boundary_steps, 0x7400)


@cocotb.test()
async def spec_cmd_commit_boundary_v6(dut):
    """The same for one IPv6 address through the trie, the long-prefix table, the host table
    and the /0 route."""
    env, loader = await setup(dut, seed=7107)
    await loader.run([ecmp_member(100, 6), ecmp_group(5, 100, 1)])
    await loader.routes([Route(0, V6, 0, 0, KIND_NEXT_HOP, 9), Route(0, V6, 48, DOC6, KIND_NEXT_HOP, 1)])
    await walk_boundaries(env, V6, B_ADDRESS, boundary_steps_v6, 0x7600)


# COMMANDS THAT MEET ON ONE WORD
@cocotb.test()
async def spec_cmd_same_word_order(dut):
    """Commands that touch the same word, sent back to back so that one waits whole behind
    the running one, with keys through that word and a stalling completion port. Each
    takes effect in command order and a read sees exactly the writes ahead of it."""
    env, loader = await setup(dut, seed=7105)
    rng = env.rng
    await loader.run([ecmp_member(300, 7), ecmp_member(301, 8), ecmp_group(4, 300, 2)])
    await loader.routes([Route(0, V4, 16, ipv4(10, 7, 0, 0), KIND_NEXT_HOP, 7), Route(0, V4, 16, ipv4(10, 4, 0, 0), KIND_ECMP, 4)])
    traffic = Traffic(env, AimedKeys(rng, [(0, V4, ipv4(10, 7, 0, 0), 16), (0, V4, ipv4(10, 4, 0, 0), 16)], miss_share=0), depth=64).start()
    env.set_completion_backpressure(ready_random(rng, 0.5))
    root_a = AclRoot(default_action=AclAction(qos=3)).encode()
    root_b = AclRoot(default_action=AclAction(qos=5)).encode()
    for round_number in range(4):
        entries = [next_hop_entry(egress_port=rng.getrandbits(8), rewrite_idx=rng.getrandbits(16)) for _ in range(4)]
        commands = [
            nh_write(7, entries[0]),
            nh_write(7, entries[1]),
            mem_read(MEM_NEXT_HOP, 7),
            mem_write(MEM_NEXT_HOP, 7, entries[2]),
            mem_read(MEM_NEXT_HOP, 7),
            mem_inject(MEM_NEXT_HOP, 7, rng.randrange(32)),
            mem_read(MEM_NEXT_HOP, 7),
            nh_write(7, entries[3]),
            ecmp_member(300, 8),
            ecmp_member(300, 7),
            mem_read(MEM_ECMP_MEMBER, 300),
            ecmp_group(4, 301, 1),
            ecmp_group(4, 300, 2),
            mem_read(MEM_ECMP_GROUP, 4),
            acl_root(20, 1, root_a),
            acl_root(20, 1, root_b),
            mem_read(MEM_ACL_ROOT, 41),
            acl_switch(20),
            acl_switch(20),
            mem_write(MEM_NEXT_HOP, 7, entries[0], check=0x7F, encode=False),
            nh_write(7, entries[3]),
            mem_read(MEM_NEXT_HOP, 7),
            sync(),
        ]
        for number, command in enumerate(commands):
            command.tag = 0x7500 + 32 * round_number + number
        records = await env.run_commands(commands, limit=200_000)
        expect(records, [ST_OK] * len(commands))
        final = records[-2].completion
        assert final.extra == entries[3] and not final.mem_read_fields()[1], f"next hop 7 reads {final.extra:#x} after the last NH_WRITE"
        versions = [records[17].completion.data, records[18].completion.data]
        assert versions == [1, 0], f"ACL_SWITCH pair reported versions {versions}"
        points = [record.completion.commit_point for record in records if record.command.opcode in (OP_NH_WRITE, OP_MEM_WRITE)]
        assert points == sorted(points), f"commit points of the writes to next hop 7 fall back: {points}"
    await finish(env, traffic)


# ROUTE COMMANDS THAT SHARE A RESULT WORD
BASE6 = DOC6 | (0xA0 << 68)
LEVELS = {V4: 3, V6: 11}
RESULT_BITS = 18


def shared_routes(family):
    """(routes of one trie node, sibling, witness regions). Each witness region has its
    route as the longest match while the sibling is absent, the sibling's own region
    included, which falls back to the shortest route."""
    if family == V4:
        routes = [
            Route(0, V4, 13, ipv4(10, 16, 0, 0), KIND_NEXT_HOP, 1),
            Route(0, V4, 15, ipv4(10, 16, 0, 0), KIND_NEXT_HOP, 2),
            Route(0, V4, 14, ipv4(10, 24, 0, 0), KIND_NEXT_HOP, 3),
        ]
        routes += [Route(0, V4, 16, ipv4(10, second, 0, 0), KIND_NEXT_HOP, 4 + n) for n, second in enumerate((18, 19, 20, 21, 28))]
        sibling = Route(0, V4, 16, ipv4(10, 22, 0, 0), KIND_NEXT_HOP, 10)
        witnesses = [ipv4(10, 23, 0, 0), ipv4(10, 16, 0, 0), ipv4(10, 25, 0, 0)] + [route.prefix for route in routes[3:]]
        return routes, sibling, [(0, V4, address, 16) for address in witnesses] + [(0, V4, sibling.prefix, 16)]
    routes = [
        Route(0, V6, 61, BASE6, KIND_NEXT_HOP, 1),
        Route(0, V6, 62, BASE6, KIND_NEXT_HOP, 2),
        Route(0, V6, 63, BASE6 | (6 << 64), KIND_NEXT_HOP, 3),
        Route(0, V6, 61, BASE6 | (8 << 64), KIND_NEXT_HOP, 4),
    ]
    routes += [Route(0, V6, 64, BASE6 | (n << 64), KIND_NEXT_HOP, 5 + n) for n in (2, 3)]
    sibling = Route(0, V6, 64, BASE6 | (4 << 64), KIND_NEXT_HOP, 10)
    witnesses = [BASE6 | (5 << 64), BASE6, BASE6 | (7 << 64), BASE6 | (9 << 64)] + [route.prefix for route in routes[4:]]
    return routes, sibling, [(0, V6, address, 64) for address in witnesses] + [(0, V6, sibling.prefix, 64)]


def node_result_lanes(word, level, routes):
    """(route result word, lane) of each route held by one trie node word, by rank."""
    fields = node_fields(word)
    lanes = {}
    for route in routes:
        relative = route.length - STRIDE * (level - 1)
        value = (route.prefix >> (ADDR_BITS[route.family] - route.length)) & ((1 << relative) - 1)
        bit = internal_bit(relative, value)
        assert (fields["int_bitmap"] >> bit) & 1, f"route {route.ident()} missing from its node"
        rank = bin(fields["int_bitmap"] & ((1 << bit) - 1)).count("1")
        lanes[route.ident()] = (fields["result_base"] + rank // 4, rank % 4)
    return lanes


class ResultWordModel(UaruModel):
    """UaruModel that reads the route results of a MEM_WRITE into a route result word
    whose lanes the test has mapped to routes, as the keys from its commit point on will."""

    def __init__(self, *args, **kwargs):
        super().__init__(*args, **kwargs)
        self.lanes = {}  # word address: {lane: route ident}

    def complete(self, cmd, cpl):
        check = super().complete(cmd, cpl)
        mem, addr = cmd.payload & 0x3F, (cmd.payload >> 8) & 0xFFFFFF
        if cmd.opcode != OP_MEM_WRITE or not check.writes or mem != MEM_ROUTE_RESULT or addr not in self.lanes:
            return check
        data = (cmd.payload >> 96) & ((1 << RESULT_WORD_BITS) - 1)
        for lane, (vrf, family, length, prefix) in self.lanes.pop(addr).items():
            result = (data >> (RESULT_BITS * lane)) & ((1 << RESULT_BITS) - 1)
            if self.head.route_get(vrf, family, length, prefix) != result:
                operation = ("mod", vrf, family, length, prefix_top(family, length, prefix), result)
                self.head.apply(operation)
                self.commit_log.append(CommitEntry(self.commands_completed - 1, cpl.commit_point, operation, str(cmd)))
        return check


def shared_round(rng, routes, sibling, results):
    """ROUTE_MOD of every route of the node in rank order, then around an insert and a
    delete of a sibling in the same node, with the same route modified twice in a row."""
    commands = []

    def modify(route):
        kind, index = rng.choice(results)
        commands.append(route_mod(*route.ident(), kind=kind, index=index))
        route.kind, route.index = kind, index

    ordered = sorted(routes, key=lambda route: (route.length, route.prefix))
    for route in ordered:
        modify(route)
    commands.append(sibling.add())
    for route in reversed(ordered):
        modify(route)
    modify(sibling)
    twice = rng.choice(ordered)
    modify(twice)
    modify(twice)
    commands.append(route_del(*sibling.ident()))
    for route in rng.sample(ordered, len(ordered)):
        modify(route)
    return commands


@cocotb.test()
async def spec_cmd_shared_result_word(dut):
    """ROUTE_MOD of routes that share a route result word, back to back so that one waits
    whole behind the running one, with an insert and a delete in the same node between them,
    on an IPv4 and an IPv6 node under full key rate and completion backpressure. Each must
    read the word as the previous one left it, so no change is lost. Keys to each route
    after the last command must show the last result sent for it."""
    env, loader = await setup(dut, seed=7108, model_class=ResultWordModel)
    model = env.model
    rng = env.rng
    await loader.next_hops({17 + group: next_hop_entry(egress_port=0x40 + group, rewrite_idx=0x200 + group) for group in range(4)})
    await loader.run([ecmp_member(400 + group, 17 + group) for group in range(4)])
    await loader.run([ecmp_group(group, 400 + group, 1) for group in range(4)])
    results = [(KIND_NEXT_HOP, index) for index in range(1, NEXT_HOPS + 1)] + [(KIND_ECMP, group) for group in range(4)]
    nodes = {family: shared_routes(family) for family in (V4, V6)}
    await loader.routes([route for routes, _, _ in nodes.values() for route in routes])

    # Routes that share a word, from the node as stored
    for family, level in LEVELS.items():
        routes = nodes[family][0]
        node = await find_trie_node(env, 0, family, routes[0].prefix, level)
        words = {addr for addr, _ in node_result_lanes(node.data, level, routes).values()}
        env.log.info("family %d: %d routes in %d result words", family, len(routes), len(words))
        assert len(routes) - len(words) >= 2, f"the routes of the family {family} node share no result word"

    regions = [region for _, _, witnesses in nodes.values() for region in witnesses]
    traffic = Traffic(env, AimedKeys(rng, regions, miss_share=0), depth=64).start()
    env.set_completion_backpressure(ready_random(rng, 0.5))
    await env.clocks(200)
    for _ in range(3):
        for family in (V4, V6):
            routes, sibling, _ = nodes[family]
            commands = shared_round(rng, routes, sibling, results)
            records = await env.run_commands(commands, limit=300_000)
            expect(records, [ST_OK] * len(commands))

    # MEM_WRITE of a shared word, then ROUTE_MOD of another route in it
    for family, level in LEVELS.items():
        routes = nodes[family][0]
        node = await find_trie_node(env, 0, family, routes[0].prefix, level)
        lanes = node_result_lanes(node.data, level, routes)
        addr = max({addr for addr, _ in lanes.values()}, key=lambda addr: sum(1 for word, _ in lanes.values() if word == addr))
        held = [route for route in routes if lanes[route.ident()][0] == addr]
        written, modified = held[0], held[-1]
        word = await read_word(env, MEM_ROUTE_RESULT, addr)
        for route in held:
            stored = (word.data >> (RESULT_BITS * lanes[route.ident()][1])) & ((1 << RESULT_BITS) - 1)
            assert stored == (route.kind << 16) | route.index, f"result word {addr} holds {stored:#x} for {route.ident()}"
        written.kind, written.index = KIND_NEXT_HOP, 1 + (written.index + 5) % NEXT_HOPS
        shift = RESULT_BITS * lanes[written.ident()][1]
        data = (word.data & ~(((1 << RESULT_BITS) - 1) << shift)) | (written.index << shift)
        model.lanes[addr] = {lanes[route.ident()][1]: route.ident() for route in held}
        modified.kind, modified.index = KIND_ECMP, (modified.index + 1) % 4
        commands = [mem_write(MEM_ROUTE_RESULT, addr, data), route_mod(*modified.ident(), kind=KIND_ECMP, index=modified.index)]
        records = await env.run_commands(commands)
        expect(records, [ST_OK, ST_OK])
    await traffic.stop()

    # One key per witness after the last command
    witnesses = [(route, region) for family in (V4, V6) for route, region in zip(nodes[family][0], nodes[family][2])]
    first = env.sb.keys_accepted + len(env.sb.sent_keys)
    env.send_keys([key_to(0x7700 + number, vrf, family, address, rng) for number, (_, (vrf, family, address, _)) in enumerate(witnesses)])
    await finish(env)
    for number, (route, _) in enumerate(witnesses):
        result = env.sb.records[first + number].result
        want = route.index if route.kind == KIND_NEXT_HOP else 17 + route.index
        assert result.next_hop == want, f"route {route.ident()} leads to next hop {result.next_hop}, its last ROUTE_MOD gave {want}"


# IPV6 REFUSALS AND NEAR MISSES
P64 = DOC6 | (0x11 << 64)
P65 = DOC6 | (0x22 << 64) | (1 << 63)
P127 = DOC6 | (0x33 << 64) | 0xABCD_0000_1234_5678
HOST6 = DOC6 | (0x44 << 64) | ipv4(10, 1, 2, 3)
HOST4 = ipv4(10, 1, 2, 3)


def boundary_cases_v6():
    """(command, status, host routes added, long-prefix routes added) on both sides of the
    length and route result checks of IPv6 routes in every table, and route commands that
    miss a present route by one VRF, family, length or prefix bit."""
    next_hops, groups = SMALL["next_hop"], SMALL["ecmp_group"]
    bad_results = [(KIND_NEXT_HOP << 16) | next_hops, (KIND_ECMP << 16) | groups, 2 << 16, (3 << 16) | 1]
    n33, n56, n64, n65 = 0x2001_0DB9 << 96, DOC6 | (0x56 << 72), DOC6 | (0x64 << 64), DOC6 | (0x65 << 64)
    n100, n127, n128 = DOC6 | (0x100 << 60) | (0xF << 28), DOC6 | (0x127 << 64) | 0xFFFE, DOC6 | (0x128 << 64) | 0x99
    cases = [
        # Lengths and families
        (route_add(0, V6, 129, HOST6, index=1), ST_BAD_COMMAND, 0, 0),
        (route_add(0, V6, 255, HOST6, index=1), ST_BAD_COMMAND, 0, 0),
        (route_del(0, V6, 129, HOST6), ST_BAD_COMMAND, 0, 0),
        (route_mod(0, V6, 129, HOST6, index=2), ST_BAD_COMMAND, 0, 0),
        (route_add(0, V4, 33, HOST4, index=1), ST_BAD_COMMAND, 0, 0),
        (route_add(0, V4, 128, HOST6, index=1), ST_BAD_COMMAND, 0, 0),
        (route_mod(0, V4, 64, HOST4, index=2), ST_BAD_COMMAND, 0, 0),
        (route_del(0, V4, 128, HOST4), ST_BAD_COMMAND, 0, 0),
        (route_add(0, V6, 33, n33, index=10), ST_OK, 0, 0),
        (route_add(0, V6, 64, n64, index=11), ST_OK, 0, 0),
        (route_add(0, V6, 65, n65, index=12), ST_OK, 0, 1),
        (route_add(0, V6, 127, n127, index=13), ST_OK, 0, 1),
        (route_add(0, V6, 128, n128, index=14), ST_OK, 1, 0),
    ]

    # Route results of present routes in every table
    for length, prefix in ((128, HOST6), (65, P65), (64, P64), (0, 0)):
        cases += [(route_raw(OP_ROUTE_MOD, 0, V6, length, prefix, result), ST_BAD_COMMAND, 0, 0) for result in bad_results]
    cases += [
        (route_mod(0, V6, 128, HOST6, index=next_hops - 1), ST_OK, 0, 0),
        (route_mod(0, V6, 65, P65, kind=KIND_ECMP, index=groups - 1), ST_OK, 0, 0),
        (route_mod(0, V6, 0, 0, kind=KIND_ECMP, index=1), ST_OK, 0, 0),
    ]

    # Refused inserts leave nothing behind
    cases += [
        (route_raw(OP_ROUTE_ADD, 0, V6, 100, n100, bad_results[0]), ST_BAD_COMMAND, 0, 0),
        (route_add(0, V6, 100, n100, index=next_hops - 1), ST_OK, 0, 1),
        (route_raw(OP_ROUTE_ADD, 0, V6, 128, n128 + 1, bad_results[1]), ST_BAD_COMMAND, 0, 0),
        (route_add(0, V6, 128, n128 + 1, kind=KIND_ECMP, index=groups - 1), ST_OK, 1, 0),
        (route_raw(OP_ROUTE_ADD, 2, V6, 0, 0, bad_results[3]), ST_BAD_COMMAND, 0, 0),
        (route_add(2, V6, 0, 0, index=12), ST_OK, 0, 0),
        (route_raw(OP_ROUTE_ADD, 0, V6, 56, n56, bad_results[2]), ST_BAD_COMMAND, 0, 0),
        (route_add(0, V6, 56, n56, index=13), ST_OK, 0, 0),
        (route_raw(OP_ROUTE_DEL, 0, V6, 100, n100, bad_results[3]), ST_OK, 0, -1),
        (route_add(0, V6, 100, n100, index=14), ST_OK, 0, 1),
    ]

    # Near misses of present routes
    cases += [
        (route_del(1, V6, 65, P65), ST_NOT_FOUND, 0, 0),
        (route_del(0, V6, 66, P65), ST_NOT_FOUND, 0, 0),
        (route_del(0, V6, 64, P65), ST_NOT_FOUND, 0, 0),
        (route_mod(0, V6, 65, P65 ^ (1 << 63), index=5), ST_NOT_FOUND, 0, 0),
        (route_add(0, V6, 65, P65 | (1 << 62) | 1, index=6), ST_EXISTS, 0, 0),
        (route_del(0, V6, 127, P127 ^ 2), ST_NOT_FOUND, 0, 0),
        (route_add(0, V6, 127, P127 | 1, index=7), ST_EXISTS, 0, 0),
        (route_del(0, V6, 128, P127), ST_NOT_FOUND, 0, 0),
        (route_del(0, V6, 128, HOST6 ^ 1), ST_NOT_FOUND, 0, 0),
        (route_mod(1, V6, 128, HOST6, index=3), ST_NOT_FOUND, 0, 0),
        (route_del(0, V6, 128, HOST4), ST_NOT_FOUND, 0, 0),
        (route_add(0, V6, 128, HOST6, index=9), ST_EXISTS, 0, 0),
        (route_mod(0, V4, 32, HOST6, index=8), ST_OK, 0, 0),
        (route_del(0, V6, 63, P64), ST_NOT_FOUND, 0, 0),
        (route_del(0, V6, 64, P64 ^ (1 << 64)), ST_NOT_FOUND, 0, 0),
        (route_add(0, V6, 64, P64 | 0xFFFF, index=9), ST_EXISTS, 0, 0),
        (route_mod(2, V6, 64, P64, index=3), ST_NOT_FOUND, 0, 0),
        (route_del(1, V6, 0, 0), ST_NOT_FOUND, 0, 0),
        (route_mod(0, V4, 0, 0, index=4), ST_NOT_FOUND, 0, 0),
        (route_add(0, V6, 0, 0xFFFF << 112, index=3), ST_EXISTS, 0, 0),
        (route_del(0, V6, 48, DOC6 ^ (1 << 80)), ST_NOT_FOUND, 0, 0),
    ]
    regions = [(0, V6, n33, 33), (0, V6, n56, 56), (0, V6, n64, 64), (0, V6, n65, 65), (0, V6, n100, 100), (0, V6, n127, 127)]
    regions += [(0, V6, n128, 128), (0, V6, n128 + 1, 128), (2, V6, 0, 0)]
    return cases, regions


@cocotb.test()
async def spec_cmd_refusal_boundaries_v6(dut):
    """IPv6 routes in the trie, the long-prefix table, the host table and the /0 route
    against both sides of the length and route result checks, and route commands that miss a
    present route by one VRF, family, length or prefix bit, under keys aimed at every route.
    Refused commands must leave every table as it was, with commit point 0, and the host and
    long-prefix route counts must change by the inserts and deletes that completed OK."""
    env, loader = await setup(dut, seed=7109)
    rng = env.rng
    await loader.next_hops({SMALL["next_hop"] - 1: next_hop_entry(egress_port=0xFF, rewrite_idx=0xFFFF)})
    await loader.run([ecmp_member(500, 8), ecmp_member(501, SMALL["next_hop"] - 1)])
    await loader.run([ecmp_group(1, 500, 1), ecmp_group(SMALL["ecmp_group"] - 1, 501, 1)])
    routes = [
        Route(0, V6, 0, 0, KIND_NEXT_HOP, 9),
        Route(0, V6, 48, DOC6, KIND_NEXT_HOP, 1),
        Route(0, V6, 64, P64, KIND_NEXT_HOP, 2),
        Route(0, V6, 65, P65, KIND_NEXT_HOP, 3),
        Route(0, V6, 127, P127, KIND_NEXT_HOP, 4),
        Route(0, V6, 128, HOST6, KIND_NEXT_HOP, 5),
        Route(0, V4, 32, HOST4, KIND_NEXT_HOP, 6),
        Route(1, V6, 64, P64, KIND_NEXT_HOP, 7),
    ]
    await loader.routes(routes)
    hosts_before = await env.csr_read(CSR_HOST_ROUTES)
    longs_before = await env.csr_read(CSR_LONG_PREFIX_ROUTES)

    cases, regions = boundary_cases_v6()
    regions += [(route.vrf, route.family, route.prefix, route.length) for route in routes]
    regions += [(0, V6, P65 ^ (1 << 63), 65), (0, V6, P127 | 1, 128), (0, V6, HOST6 ^ 1, 128), (0, V6, HOST4, 128)]
    regions += [(1, V6, HOST6, 128), (2, V6, P64, 64)]
    traffic = Traffic(env, AimedKeys(rng, regions, miss_share=0), depth=64).start()
    env.set_completion_backpressure(ready_random(rng, 0.6))
    await env.clocks(200)
    for number, (command, *_) in enumerate(cases):
        command.tag = 0x7900 + number
    records = await env.run_commands([command for command, *_ in cases], limit=400_000)
    expect(records, [status for _, status, _, _ in cases])
    for record in records:
        if record.completion.status == ST_BAD_COMMAND:
            assert record.completion.commit_point == 0, f"{record.command}: refused with commit point {record.completion.commit_point}"
    await traffic.stop()

    hosts = await env.csr_read(CSR_HOST_ROUTES)
    longs = await env.csr_read(CSR_LONG_PREFIX_ROUTES)
    want = (hosts_before + sum(case[2] for case in cases), longs_before + sum(case[3] for case in cases))
    assert (hosts, longs) == want, f"HOST_ROUTES and LONG_PREFIX_ROUTES read {(hosts, longs)}, the commands that completed OK leave {want}"
    await finish(env)


# GROUP BOUNDS OF THE FULL-SIZE BUILD
@cocotb.test()
async def spec_cmd_group_bounds_full(dut):
    """ECMP_GROUP and route result bounds that only the full-size build separates: a
    slot_count of 4,096 is taken and 4,097 refused with its slot range inside the member
    slots, slot ranges that end at or one beyond slot 65,536, groups 4,095 and 4,096, and the
    last next hop, member slot and next-hop counter. Keys through two 4,096-slot groups must
    keep using them across the refused rewrites."""
    full = SIZES["full"]
    members, groups = full["ecmp_member"], full["ecmp_group"]
    top_base = members - 4096
    env = UaruEnv(dut, size="full", seed=7110)
    await env.start()
    rng = env.rng
    loader = TableLoader(env)
    await loader.next_hops({index: next_hop_entry(egress_port=index, rewrite_idx=0x300 + index) for index in range(1, 65)})
    await loader.run([ecmp_member(slot, 1 + slot % 64) for slot in range(4096)])
    await loader.run([ecmp_member(top_base + slot, 1 + (slot // 8) % 64) for slot in range(0, 4096, 8)])
    await loader.run([ecmp_group(1, 0, 4096), ecmp_group(groups - 1, top_base, 4096)])
    routes = [
        Route(0, V4, 16, ipv4(10, 1, 0, 0), KIND_ECMP, 1),
        Route(0, V4, 16, ipv4(10, 2, 0, 0), KIND_ECMP, groups - 1),
        Route(0, V4, 16, ipv4(10, 3, 0, 0), KIND_NEXT_HOP, 64),
    ]
    await loader.routes(routes)
    regions = [(0, V4, second << 16 | ipv4(10, 0, 0, 0), 16) for second in range(1, 7)]
    traffic = Traffic(env, AimedKeys(rng, regions, miss_share=0), depth=64).start()
    env.set_completion_backpressure(ready_random(rng, 0.6))
    await env.clocks(200)

    last_hop = full["next_hop"] - 1
    cases = [
        (ecmp_group(1, 0, 4096), ST_OK),
        (ecmp_group(1, 0, 4097), ST_BAD_COMMAND),
        (ecmp_group_raw(1, 0x1FFF << 16), ST_BAD_COMMAND),
        (ecmp_group(groups - 1, top_base, 4096), ST_OK),
        (ecmp_group(groups - 1, top_base + 1, 4096), ST_BAD_COMMAND),
        (ecmp_group(groups - 1, 0xFFFF, 4096), ST_BAD_COMMAND),
        (ecmp_group(groups - 2, members - 1, 1), ST_OK),
        (ecmp_group(groups - 2, members - 1, 2), ST_BAD_COMMAND),
        (ecmp_group(groups, 0, 1), ST_BAD_COMMAND),
        (ecmp_group(0xFFFF, 0, 1), ST_BAD_COMMAND),
        (route_add(0, V4, 16, ipv4(10, 4, 0, 0), kind=KIND_ECMP, index=groups - 2), ST_OK),
        (route_add(0, V4, 16, ipv4(10, 5, 0, 0), kind=KIND_ECMP, index=groups), ST_BAD_COMMAND),
        (route_mod(0, V4, 16, ipv4(10, 1, 0, 0), kind=KIND_ECMP, index=groups), ST_BAD_COMMAND),
        (nh_write(last_hop, next_hop_entry(egress_port=0xEE, rewrite_idx=0xFFFF, punt=1)), ST_OK),
        (ecmp_member(members - 1, last_hop), ST_OK),
        (route_add(0, V4, 16, ipv4(10, 6, 0, 0), index=last_hop), ST_OK),
        (counter_read(MEM_NH_COUNTER, last_hop), ST_OK),
        (counter_read(MEM_NH_COUNTER, last_hop + 1), ST_BAD_COMMAND),
        (counter_read(MEM_RULE_COUNTER, full["rule_counters"] - 1), ST_OK),
        (counter_read(MEM_RULE_COUNTER, full["rule_counters"]), ST_BAD_COMMAND),
        (acl_node(9, full["acl_nodes"] - 1, 0), ST_OK),
        (acl_rule(7, full["acl_rows"] - 1, V6, 0), ST_OK),
        (mem_read(MEM_ROUTE_RESULT, full["result"] - 1), ST_OK),
        (mem_read(MEM_ROUTE_RESULT, full["result"]), ST_BAD_COMMAND),
    ]
    for number, (command, _) in enumerate(cases):
        command.tag = 0x7A00 + number
    records = await env.run_commands([command for command, _ in cases], limit=200_000)
    expect(records, [status for _, status in cases])
    for record in records:
        if record.completion.status == ST_BAD_COMMAND:
            assert record.completion.commit_point == 0, f"{record.command}: refused with commit point {record.completion.commit_point}"
    await env.clocks(2_000)
    await traffic.stop()
    for group_index in (1, groups - 2, groups - 1):
        await read_word(env, MEM_ECMP_GROUP, group_index, tag=0x7AF0)

    # Keys through group 1 must have reached members across its 4,096 slots
    hops = {record.result.next_hop for record in env.sb.records if record.key.dst_addr >> 16 == ipv4(10, 1, 0, 0) >> 16}
    env.log.info("keys through group 1 reached %d of its 64 next hops", len(hops))
    assert len(hops) >= 48, f"keys through group 1 reached only {len(hops)} of its 64 next hops"
    await finish(env)


# ROUTE_MOD AND ROUTE_DEL IN FULL TABLES
@cocotb.test()
async def spec_cmd_mod_when_full(dut):
    """With the trie out of memory and the long-prefix table full, ROUTE_MOD of trie, /0,
    host and long-prefix routes and ROUTE_DEL complete OK under traffic, never OUT_OF_MEMORY
    or TABLE_FULL. Refused inserts leave the tables unchanged for keys aimed at them, and a
    freed long-prefix entry takes exactly one more route."""
    env, loader = await setup(dut, seed=7106, allow_out_of_memory=True)
    rng = env.rng
    entries = SMALL["long_prefix"]
    hosts = [Route(0, V4, 32, ipv4(10, 3, 0, n), KIND_NEXT_HOP, 2 + n) for n in range(4)]
    await loader.routes([Route(0, V4, 0, 0, KIND_NEXT_HOP, 1)] + hosts)
    maker = AimedKeys(rng, [(0, V4, route.prefix, 32) for route in hosts], vrfs=[0, 1, 2])
    traffic = Traffic(env, maker, depth=64).start()
    await env.clocks(100)

    # Long-prefix table to the last entry
    longs = []
    for number in range(entries):
        length = 65 + (number * 5) % 62
        prefix = (DOC6 | rng.getrandbits(96)) >> (128 - length) << (128 - length)
        longs.append(Route(0, V6, length, prefix, KIND_NEXT_HOP, 1 + number % NEXT_HOPS))
    maker.regions += [(0, V6, route.prefix, route.length) for route in longs]
    await loader.routes(longs)
    extra = Route(0, V6, 100, (DOC6 | (0xABCD << 40)) >> 28 << 28, KIND_NEXT_HOP, 3)
    maker.regions.append((0, V6, extra.prefix, extra.length))
    records = await loader.run([extra.add()], require_ok=False)
    expect(records, [ST_TABLE_FULL])

    # Dense nodes, then the trie until each route shape runs out
    dense = shared_routes(V4)[0] + shared_routes(V6)[0] + [Route(0, V4, 24, ipv4(10, 1, n, 0), KIND_NEXT_HOP, 1 + n) for n in range(6)]
    maker.regions += [(route.vrf, route.family, route.prefix, route.length) for route in dense]
    await loader.routes(dense)
    filler = Filler(env, maker)
    shapes = {
        "/12 per VRF": [
            (vrf, family, 12, base, 1 + vrf % NEXT_HOPS) for vrf in range(1, 256) for family, base in ((V4, ipv4(10, 0, 0, 0)), (V6, DOC6))
        ],
        "/1 per VRF": [(vrf, family, 1, 0, 1 + vrf % NEXT_HOPS) for vrf in range(256) for family in (V4, V6)],
        "/20 in VRF 0": [(0, V4, 20, ipv4(172, 16 + n // 16, (n % 16) << 4, 0), 1 + n % NEXT_HOPS) for n in range(256)],
    }
    for shape, candidates in shapes.items():
        full = await filler.add(candidates)
        env.log.info("%s: %d routes held, %d refused, ran out %s", shape, len(filler.added), len(filler.refused), full)
        assert full or shape != "/12 per VRF", f"the trie never ran out after {len(filler.added)} routes"
    maker.vrfs = sorted({route[0] for route in filler.added[:64]})
    await env.clocks(200)

    # Modifies of every kind of route
    mods = [route_mod(*route[:4], index=1 + (route[4] + 5) % NEXT_HOPS) for route in rng.sample(filler.added, 40)]
    mods += [route_mod(*route.ident(), index=1 + (route.index + 7) % NEXT_HOPS) for route in dense]
    mods += [route_mod(0, V4, 0, 0, index=11), route_mod(0, V4, 32, ipv4(10, 3, 0, 1), index=12)]
    mods += [route_mod(0, V6, route.length, route.prefix, index=1 + (route.index + 3) % NEXT_HOPS) for route in longs]
    records = await loader.run(mods, require_ok=False)
    expect(records, [ST_OK] * len(mods))

    # Deletes that shrink or empty a node, then the freed entry
    gone = [route.ident() for route in dense[1::2]] + [route[:4] for route in rng.sample(filler.added, 20)]
    gone.append(longs[5].ident())
    records = await loader.run([route_del(*route) for route in gone], require_ok=False)
    expect(records, [ST_OK] * len(records))
    records = await loader.run([extra.add(), Route(0, V6, 90, DOC6 | (0x77 << 40), KIND_NEXT_HOP, 4).add()], require_ok=False)
    expect(records, [ST_OK, ST_TABLE_FULL])
    await finish(env, traffic)
