import logging

import pytest

from scoreboard import Scoreboard
from uaru_model import Key, Result, UaruModel, flow_hash, mem_write, next_hop_entry, nh_write, route_add, route_mod, secded
from uaru_model.consts import FAMILY_IPV4, FAMILY_IPV6, MEM_LP_ARRAY, RES_LOOKUP_ERROR, ST_OK
from uaru_model.hostlp import lp_entry


class Flag:
    def __init__(self):
        self.value = False

    def set(self):
        self.value = True

    def is_set(self):
        return self.value


def completion_beats(cmd, status, commit_point):
    return [cmd.opcode | (1 << 8) | (cmd.tag << 16) | (status << 32) | (commit_point << 64)]


def run_command(sb, cmd, *, beat_cycle, keys_before, commit_point, completion_cycle, keys_now):
    """One single-beat command and its OK completion."""
    sb.command_queued(cmd)
    sb.on_command_beat(beat_cycle, True, keys_before)
    sb.on_completion(completion_beats(cmd, ST_OK, commit_point), completion_cycle, completion_cycle, keys_now)


def accept_keys(sb, keys, first_cycle):
    """Queue keys and accept one per cycle from first_cycle on."""
    for number, key in enumerate(keys):
        sb.key_queued(key)
        sb.on_key_accepted(first_cycle + number)


def model_with_next_hops():
    """A model that holds next hops 1 and 2 and no route."""
    model = UaruModel("small")
    for cmd in (nh_write(1, next_hop_entry(egress_port=1)), nh_write(2, next_hop_entry(egress_port=2))):
        model.head.apply(model.decide(cmd)[1])
        model.view.apply(model.decide(cmd)[1])
    return model


def loaded_scoreboard():
    model = UaruModel("small")
    sb = Scoreboard(model, 52, logging.getLogger("test"), Flag, max_errors=100)
    setup = [
        nh_write(1, next_hop_entry(egress_port=1)),
        nh_write(2, next_hop_entry(egress_port=2)),
        route_add(0, FAMILY_IPV4, 8, 10 << 24, index=1),
    ]
    for cmd in setup:
        run_command(sb, cmd, beat_cycle=1, keys_before=0, commit_point=0, completion_cycle=5, keys_now=0)
    return model, sb


def result_for(model, key, number):
    return model.expected(key, number).encode()


@pytest.mark.parametrize("wrong", [False, True])
def test_results_wait_for_commit_points(wrong):
    model, sb = loaded_scoreboard()
    keys = [Key(tag=n, dst_addr=(10 << 24) | n) for n in range(3)]
    for key in keys:
        sb.key_queued(key)
    sb.on_key_accepted(10)
    change = route_mod(0, FAMILY_IPV4, 8, 10 << 24, index=2)
    sb.command_queued(change)
    sb.on_command_beat(100, True, sb.keys_accepted)
    sb.on_key_accepted(101)
    sb.on_key_accepted(102)

    # Old-table results, made by a separate model that never sees the change
    old = model_with_next_hops()
    old.view.apply(("add", 0, FAMILY_IPV4, 8, 10, 1))
    sb.on_result(old.expected(keys[0], 0).encode(), 62, 62)
    assert sb.results_checked == 1
    sb.on_result(old.expected(keys[1], 1).encode(), 153, 153)
    last = old.expected(keys[2], 2) if wrong else None
    if last is None:
        new = UaruModel("small")
        new.view.apply(new.decide(nh_write(2, next_hop_entry(egress_port=2)))[1])
        new.view.apply(("add", 0, FAMILY_IPV4, 8, 10, 2))
        last = new.expected(keys[2], 2)
    sb.on_result(last.encode(), 154, 154)
    assert sb.results_checked == 1, "results of keys that a pending command may cover must wait"
    sb.on_completion(completion_beats(change, ST_OK, 2), 170, 170, 3)
    assert sb.results_checked == 3
    assert bool(sb.errors) == wrong
    assert sb.final_check() == (not wrong)


@pytest.mark.parametrize("commit_point, wrong", [(0, False), (0xFFFFFFFF, True), (1, True)])
def test_commit_points_across_the_wrap(commit_point, wrong):
    """Keys numbered 2^32 - 2, 2^32 - 1, 0 and 1, and a write that keys 0 and 1 see."""
    model, sb = loaded_scoreboard()
    model.first_key = (1 << 32) - 2
    keys = [Key(tag=n, dst_addr=(10 << 24) | n) for n in range(4)]
    accept_keys(sb, keys, 10)
    change = nh_write(1, next_hop_entry(egress_port=9))
    run_command(sb, change, beat_cycle=12, keys_before=3, commit_point=commit_point, completion_cycle=80, keys_now=4)

    old = model_with_next_hops()
    old.view.apply(("add", 0, FAMILY_IPV4, 8, 10, 1))
    new = model_with_next_hops()
    new.view.apply(new.decide(change)[1])
    new.view.apply(("add", 0, FAMILY_IPV4, 8, 10, 1))
    for number, key in enumerate(keys):
        sb.on_result((old if number < 2 else new).expected(key, number).encode(), 62 + number, 62 + number)
    assert sb.results_checked == 4
    assert bool(sb.errors) == wrong


def test_commit_point_bounds():
    model, sb = loaded_scoreboard()
    accept_keys(sb, [Key(tag=n) for n in range(4)], 10)
    change = nh_write(1, next_hop_entry(egress_port=9))
    run_command(sb, change, beat_cycle=200, keys_before=4, commit_point=3, completion_cycle=230, keys_now=4)
    assert any("below" in error for error in sb.errors)
    change = nh_write(1, next_hop_entry(egress_port=8))
    run_command(sb, change, beat_cycle=240, keys_before=4, commit_point=9, completion_cycle=250, keys_now=4)
    assert any("above" in error for error in sb.errors)


@pytest.mark.parametrize("commit_point, wrong", [(7, True), (8, False)])
def test_commit_floor_is_latency(commit_point, wrong):
    # Keys in cycles 100 to 110 and a last beat in cycle 160 with L = 52: the 8 keys of
    # cycles 100 to 107 came L cycles or more before the last beat
    model, sb = loaded_scoreboard()
    accept_keys(sb, [Key(tag=n) for n in range(11)], 100)
    change = nh_write(1, next_hop_entry(egress_port=9))
    run_command(sb, change, beat_cycle=160, keys_before=11, commit_point=commit_point, completion_cycle=240,
                keys_now=11)
    assert any("below" in error for error in sb.errors) == wrong


def test_latency_and_order():
    model, sb = loaded_scoreboard()
    keys = [Key(tag=n, dst_addr=(10 << 24) | n) for n in range(3)]
    accept_keys(sb, keys, 100)
    sb.on_result(model.expected(keys[0], 0).encode(), 152, 152)
    assert not sb.errors
    sb.on_stall(150)
    sb.on_result(model.expected(keys[1], 1).encode(), 165, 165)
    assert not sb.errors and sb.latency_stalled == 1
    sb.on_result(model.expected(keys[2], 2).encode(), 155, 155)
    assert not sb.errors
    sb.on_result(model.expected(keys[2], 2).encode(), 156, 156)
    assert any("no key in flight" in error for error in sb.errors)


def test_lost_result_is_reported():
    model, sb = loaded_scoreboard()
    keys = [Key(tag=n) for n in range(2)]
    accept_keys(sb, keys, 100)
    sb.on_result(model.expected(keys[1], 1).encode(), 152, 152)
    assert any("tag" in error for error in sb.errors)
    assert not sb.final_check()


def test_completion_before_keys_pass_their_reads():
    model, sb = loaded_scoreboard()
    accept_keys(sb, [Key(tag=n) for n in range(4)], 10)
    change = nh_write(1, next_hop_entry(egress_port=9))
    run_command(sb, change, beat_cycle=20, keys_before=4, commit_point=4, completion_cycle=30, keys_now=4)
    assert any("cycles after key 3" in error for error in sb.errors)
    change = nh_write(1, next_hop_entry(egress_port=8))
    run_command(sb, change, beat_cycle=40, keys_before=4, commit_point=4, completion_cycle=70, keys_now=4)
    assert len(sb.errors) == 1


@pytest.mark.parametrize("packets", [2, 3])
def test_counter_read_waits_for_its_keys(packets):
    from uaru_model import counter_read
    from uaru_model.consts import ALL_UNITS, MEM_NH_COUNTER

    model = UaruModel("small", units=ALL_UNITS)
    sb = Scoreboard(model, 52, logging.getLogger("test"), Flag, max_errors=100)
    for cmd in (nh_write(1, next_hop_entry(egress_port=1)), route_add(0, FAMILY_IPV4, 8, 10 << 24, index=1)):
        run_command(sb, cmd, beat_cycle=1, keys_before=0, commit_point=0, completion_cycle=5, keys_now=0)
    keys = [Key(tag=n, dst_addr=(10 << 24) | n, pkt_len=100 + n) for n in range(4)]
    accept_keys(sb, keys, 10)

    # Three keys below the commit point, whose results are still queued at the completion
    read = counter_read(MEM_NH_COUNTER, 1, clear=True)
    sb.command_queued(read)
    sb.on_command_beat(12, True, 3)
    value = (100 + 101 + 102) << 64 | packets
    header = read.opcode | (2 << 8) | (read.tag << 16) | (ST_OK << 32) | (3 << 64)
    sb.on_completion([header, value], 70, 70, 4)
    assert not sb.errors and model.counter_reads_checked == 0
    for number, key in enumerate(keys):
        sb.on_result(model.expected(key, number).encode(), 62 + number, 62 + number)
    assert sb.final_check() == (packets == 3)
    assert model.counter_reads_checked == 1
    assert model.counter_total(MEM_NH_COUNTER, 1) == (1, 103)


# LONG-PREFIX REPAIR AGAINST A ROUTE COMMAND
LONG_PREFIX = 0x2001_0DB8 << 96
REPAIR_SEQUENCES = {
    "broken until the commit": ("error", "error", "error", "error", "new", "new"),
    "repaired with the old entry": ("error", "error", "old", "old", "new", "new"),
    "new entry ahead of the commit": ("error", "error", "new", "new", "new", "new"),
    "broken again after the repair": ("error", "old", "error", "old", "new", "new"),
    "repaired before any key met the error": ("old", "old", "old", "old", "new", "new"),
}


def long_prefix_results(hop):
    """A model whose /96 long-prefix route goes to next hop hop."""
    model = model_with_next_hops()
    model.view.apply(model.decide(route_add(0, FAMILY_IPV6, 96, LONG_PREFIX, index=hop))[1])
    return model


@pytest.mark.parametrize("sequence", sorted(REPAIR_SEQUENCES))
def test_repair_never_shows_a_command_early(sequence):
    model, sb = loaded_scoreboard()
    setup = [route_add(0, FAMILY_IPV6, 96, LONG_PREFIX, index=1)]
    word = lp_entry(0, 96, LONG_PREFIX, 1)
    setup.append(mem_write(MEM_LP_ARRAY, 0, word ^ 0b11, check=secded.encode(word, 163), encode=False))
    for cmd in setup:
        run_command(sb, cmd, beat_cycle=2, keys_before=0, commit_point=0, completion_cycle=6, keys_now=0)
    keys = [Key(tag=n, family=FAMILY_IPV6, dst_addr=LONG_PREFIX | n) for n in range(6)]
    accept_keys(sb, keys, 10)
    change = route_mod(0, FAMILY_IPV6, 96, LONG_PREFIX, index=2)
    run_command(sb, change, beat_cycle=11, keys_before=2, commit_point=4, completion_cycle=80, keys_now=6)
    views = {"old": long_prefix_results(1), "new": long_prefix_results(2)}
    for number, (key, seen) in enumerate(zip(keys, REPAIR_SEQUENCES[sequence])):
        if seen == "error":
            result = Result(tag=key.tag, flow_hash=flow_hash(key), status=RES_LOOKUP_ERROR)
        else:
            result = views[seen].expected(key, number)
        sb.on_result(result.encode(), 62 + number, 62 + number)
    wrong = sequence not in ("broken until the commit", "repaired with the old entry")
    assert bool(sb.errors) == wrong, sb.errors
