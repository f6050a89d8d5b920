"""Next-hop counters under route traffic: reads during traffic, reads with clear, the
same counter hit by every key, and totals against the model."""

import os

import cocotb

from builder import KeyMaker, TableLoader, random_plan
from env import UaruEnv, ready_bursts, ready_random
from uaru_model import Command, nh_write
from uaru_model.consts import OP_COUNTER_READ, RES_FORWARD, ST_BAD_COMMAND, ST_OK

VRFS = [0, 3, 17]
MEM_RULE_COUNTER = 42
MEM_NH_COUNTER = 43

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
    env.finish()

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
