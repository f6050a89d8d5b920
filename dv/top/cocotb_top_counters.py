"""Next-hop counters under route traffic: reads during traffic, reads with clear, the
same counter hit by every key, and totals against the model. Then raw access to a counter
word and a poisoned word under traffic."""

import os

import cocotb

from builder import KeyMaker, TableLoader, random_plan
from env import UaruEnv, ready_bursts, ready_random
from uaru_model import Command, mem_read, mem_write, nh_write, secded
from uaru_model.consts import OP_COUNTER_READ, RES_FORWARD, ST_BAD_COMMAND, ST_ECC_ERROR, ST_OK

VRFS = [0, 3, 17]
MEM_RULE_COUNTER = 42
MEM_NH_COUNTER = 43
WORD_BITS = 128
POISON_CHECK = 0x003

SCALE = {
    "full": dict(prefixes=300, next_hops=128, groups=20, keys=6000, reads=60),
    "small": dict(prefixes=120, next_hops=48, groups=10, keys=3000, reads=40),
}


def counter_read(mem, index, clear=False, tag=0):
    payload = (mem & 0x3F) | ((index & 0xFFFFFF) << 8) | (int(clear) << 32)
    return Command(OP_COUNTER_READ, tag, payload, info=dict(mem=mem, index=index, clear=clear))


@cocotb.test()
async def test_counters(dut):
    """Requirement use case 6 for next-hop counters."""
    size = os.environ.get("UARU_SIZE", "full")
    scale = SCALE[size]
    env = UaruEnv(dut, seed=606, max_errors=int(os.environ.get("UARU_MAX_ERRORS", "25")), counters_built=True)
    await env.start()
    rng = env.rng

    plan = random_plan(rng, scale["prefixes"], VRFS, next_hops=scale["next_hops"], groups=scale["groups"])
    await TableLoader(env).load(plan)
    maker = KeyMaker(rng, plan.routes, VRFS)
    direct = [route for route in plan.routes if route.kind == 0 and route.length > 0]
    hot = direct[0]
    tag = 0x100

    # A counter of zero, a rule counter with no ACL, and indexes the command refuses
    first = await env.run_commands([
        counter_read(MEM_NH_COUNTER, hot.index), counter_read(MEM_RULE_COUNTER, 3),
        counter_read(MEM_NH_COUNTER, 1 << 20), counter_read(12, 0), counter_read(MEM_RULE_COUNTER, 1 << 16)])
    statuses = [record.completion.status for record in first]
    assert statuses == [ST_OK, ST_OK, ST_BAD_COMMAND, ST_BAD_COMMAND, ST_BAD_COMMAND], statuses

    # Every key to one route, so one counter is hit in every cycle, read during the burst
    maker.aim_at([hot], 1.0)
    env.send_keys(maker() for _ in range(scale["keys"] // 3))
    reads = []
    for index in range(scale["reads"] // 2):
        reads.append(env.send_command(counter_read(MEM_NH_COUNTER, hot.index, clear=index % 2 == 1, tag=tag)))
        tag += 1
    await env.drain()

    # Mixed traffic with result and completion backpressure, reads of random next hops
    maker.aim_at([hot], 0.2)
    env.set_result_backpressure(ready_bursts(rng, ready_fraction=0.7))
    env.set_completion_backpressure(ready_random(rng, 0.5))
    env.send_keys(maker() for _ in range(scale["keys"] * 2 // 3))
    for index in range(scale["reads"] // 2):
        target = rng.choice(sorted(plan.next_hops))
        if rng.random() < 0.5:
            target = hot.index
        reads.append(env.send_command(counter_read(MEM_NH_COUNTER, target, clear=rng.random() < 0.5, tag=tag)))
        tag += 1
        if index % 4 == 3:
            # A write of an entry the keys use does not disturb its counter
            entry = plan.next_hops[target] if target in plan.next_hops else 0
            env.send_command(nh_write(target, entry, tag=tag))
            tag += 1
        await env.clocks(rng.randrange(20, 200))
    await env.drain()
    env.set_result_backpressure(None)
    env.set_completion_backpressure(None)

    # Final reads with clear of every next hop, then every counter must read zero
    finals = [counter_read(MEM_NH_COUNTER, index, clear=True, tag=tag) for index in sorted(plan.next_hops)]
    records = await env.run_commands(finals)
    again = await env.run_commands([counter_read(MEM_NH_COUNTER, hot.index)])
    await env.drain()
    sb, counters = env.sb, env.model.counters
    sb.check_ready()
    for text in counters.settle(sb.keys_accepted):
        sb.error(text)
    assert not sb.errors, f"{len(sb.errors)} scoreboard errors, first: {sb.errors[0]}"

    statuses = [record.completion.status for record in reads + records + again]
    assert all(status == ST_OK for status in statuses), statuses
    assert not counters.pending, f"{len(counters.pending)} counter reads were never checked"
    expected_reads = len(reads) + len(records) + len(again) + 2
    assert counters.reads_checked == expected_reads, (counters.reads_checked, expected_reads)
    total = sum(record.completion.extra & ((1 << 64) - 1) for record in reads + records if record.command.info["clear"])
    forwarded = sb.result_counts.get(RES_FORWARD, 0)
    env.log.info("%d counter reads checked, %d keys, %d forwarded, %d packets read with clear",
                 counters.reads_checked, sb.keys_accepted, forwarded, total)
    assert total == forwarded, (total, forwarded)
    assert again[0].completion.extra == 0
    checked_before = counters.reads_checked

    # Raw access: a cleared word reads as the zero codeword, and a written value counts on
    (cleared,) = await env.run_commands([mem_read(MEM_NH_COUNTER, hot.index, tag=tag)])
    assert cleared.completion.status == ST_OK and cleared.completion.extra == 0
    assert cleared.completion.mem_read_fields()[0] == 0
    start = (((1 << 64) - 3) << 64) | ((1 << 32) - 2)  # bytes and packets near a carry
    await env.run_commands([mem_write(MEM_NH_COUNTER, hot.index, start, tag=tag + 1)])
    maker.aim_at([hot], 1.0)
    env.send_keys(maker() for _ in range(200))
    await env.clocks(100)
    mid = await env.run_commands([counter_read(MEM_NH_COUNTER, hot.index, tag=tag + 2)])
    await env.drain()

    # A double-bit error stays poisoned under increments until a read with clear
    poison = start ^ 1
    check = secded.encode(start, WORD_BITS) ^ 0x4  # data bit 0 and check bit 2
    await env.run_commands([mem_write(MEM_NH_COUNTER, hot.index, poison, check=check, encode=False, tag=tag + 3)])
    env.send_keys(maker() for _ in range(100))
    await env.drain()
    poisoned = await env.run_commands([
        mem_read(MEM_NH_COUNTER, hot.index, tag=tag + 4),
        counter_read(MEM_NH_COUNTER, hot.index, tag=tag + 5),
        counter_read(MEM_NH_COUNTER, hot.index, clear=True, tag=tag + 6),
    ])
    env.send_keys(maker() for _ in range(50))
    await env.drain()
    restored = await env.run_commands([counter_read(MEM_NH_COUNTER, hot.index, clear=True, tag=tag + 7)])
    await env.drain()
    sb.check_ready()
    for text in counters.settle(sb.keys_accepted):
        sb.error(text)
    env.finish()

    raw, plain, clear = (record.completion for record in poisoned)
    assert (raw.status, raw.extra, raw.mem_read_fields()[0]) == (ST_OK, 0, POISON_CHECK), raw
    assert raw.mem_read_fields()[3] == 1
    assert (plain.status, clear.status) == (ST_ECC_ERROR, ST_ECC_ERROR)
    assert mid[0].completion.status == ST_OK and restored[0].completion.status == ST_OK
    assert restored[0].completion.extra & ((1 << 64) - 1) == 50
    assert counters.reads_checked == checked_before + 4, (counters.reads_checked, checked_before)
