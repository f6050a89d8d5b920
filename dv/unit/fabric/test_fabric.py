"""uaru_fabric: maintenance ordering against a model of slots moving down the pipeline,
the init engine and the error log."""

import random
import sys
from pathlib import Path

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, Timer

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "common"))

from packing import (ECC_EVENT, INIT_BUS, MAINT_DONE, MAINT_HEAD, MAINT_PERF,  # noqa: E402
                     MAINT_REQ, MAINT_RSP, MEM_BARRIER, REQ_ACL, REQ_HOST, REQ_INJECT,
                     REQ_REPAIR, REQ_ROUTE, REQ_SCRUB, REQ_STATS, SLOT, seq_ge)
from unit_build import REPO, filelist, package, run_unit  # noqa: E402

NUM_REQUESTER = 7
NUM_ECC_PORT = 44
RETIRE_STAGE = 53
QUEUE_LIMIT = 5  # head register plus four queue entries
MAX_DEPTH_SMALL = 2048  # deepest memory of the small build
POP_SHOWN, POP_UNCORR, POP_CORR, POP_NONE = 0, 1, 2, 3  # log that a pop removes from
COUNTER_MEMS = (42, 43)  # rule and next-hop counters
COUNTER_STAGE = 53
COUNTER_RSP_AFTER_DONE = 6  # counter banks answer six cycles after their done
RAM_RSP_AFTER_HEAD = 3  # any other memory, from the first cycle it sees the head
RSP_HOLD = COUNTER_RSP_AFTER_DONE - RAM_RSP_AFTER_HEAD  # cycles a read head is hidden


async def reset(dut, ready=1):
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
    dut.req_fabric_valid.value = 0
    dut.req_fabric_req_flat.value = 0
    dut.ram_fabric_done.value = 0
    dut.ram_fabric_rsp.value = 0
    dut.ram_fabric_ecc_flat.value = 0
    dut.intake_fabric_slot_s1.value = 0
    dut.output_fabric_slot_retire.value = 0
    dut.update_fabric_ready.value = ready
    dut.csr_fabric_errlog_pop.value = 0
    dut.csr_fabric_errlog_pop_sel.value = POP_SHOWN
    dut.csr_fabric_errlog_clear.value = 0
    dut.rst_n.value = 0
    for _ in range(3):
        await RisingEdge(dut.clk)
    dut.rst_n.value = 1


# ---------------------------------------------------------------------------
# MAINTENANCE ORDERING
# ---------------------------------------------------------------------------
class Pipeline:
    """Slots at stages 0 to RETIRE_STAGE. None is an empty stage."""

    def __init__(self, seq):
        self.stages = [None] * (RETIRE_STAGE + 1)
        self.seq = seq
        self.key_num = 0

    def advance(self, bubble):
        if bubble:
            slot = dict(valid=1, key=0, seq=self.seq, key_num=self.key_num)
            self.seq = (self.seq + 1) & 0xFFFF
        else:
            slot = dict(valid=1, key=1, seq=0, key_num=self.key_num)
            self.key_num += 1
        self.stages = [slot] + self.stages[:-1]

    def packed(self, stage):
        slot = self.stages[stage]
        return SLOT.pack(**slot) if slot else 0

    def bubble_at(self, stage):
        slot = self.stages[stage]
        return slot if slot and not slot["key"] else None


class OrderBench:
    def __init__(self, dut, rng, mems, seq_start=1):
        self.dut = dut
        self.rng = rng
        self.mems = mems  # mem id -> access stage
        self.pipe = Pipeline(seq_start)
        self.offers = [None] * NUM_REQUESTER  # request held on each requester
        self.posted = []  # requests in posting order
        self.performed = 0  # accesses popped from the head
        self.in_flight = None  # (request, slot, cycles to its done) of the access performed
        self.last_seq = None
        self.min_seq = 0
        self.retired_seq = 0
        self.expect_perf = 0
        self.rsp_due = {}
        self.cycle = 0
        self.barriers = 0
        self.reads = 0
        self.backpressure = 0
        self.inject_open = False  # an inject read is posted and its write is not
        self.inject_pairs = False  # requester 4 offers a read, then a write, like the executor
        self.rsp_hold = 0  # cycles left in which a read of a non-counter memory is hidden
        self.hidden_cycles = 0
        self.held_cycles = 0
        self.log = []  # (cycle, event, request)
        self.head_shown = {}  # cycle -> head valid as seen by the memories
        self.mem_pool = list(mems)

    def new_request(self, requester):
        rng = self.rng
        if self.inject_pairs and requester == REQ_INJECT:
            return self.inject_request(write=self.inject_open)
        if rng.random() < 0.08:
            mem = MEM_BARRIER
        else:
            mem = rng.choice(self.mem_pool)
        return dict(requester=requester, mem=mem, addr=rng.randrange(1 << 12),
                    write=int(rng.random() < 0.6), raw=int(rng.random() < 0.1),
                    commit=int(rng.random() < 0.2), clear=0, flip=0,
                    wcheck=rng.getrandbits(16),
                    wdata=rng.getrandbits(64))

    def inject_request(self, write):
        mem = self.rng.choice([mem for mem in self.mems if mem not in COUNTER_MEMS])
        return dict(requester=REQ_INJECT, mem=mem, addr=self.rng.randrange(1 << 12),
                    write=int(write), raw=1, commit=int(write), clear=0, flip=0,
                    wcheck=self.rng.getrandbits(16), wdata=self.rng.getrandbits(64))

    @staticmethod
    def hidden_by_hold(request):
        # Counter reads, writes and barriers go on, because none of them can meet a counter response
        return (not request["write"] and request["mem"] not in COUNTER_MEMS
                and request["mem"] != MEM_BARRIER)

    async def cycle_once(self, bubble_prob, post_prob, others_prob):
        dut = self.dut
        rng = self.rng
        await FallingEdge(dut.clk)
        self.pipe.advance(rng.random() < bubble_prob)
        dut.intake_fabric_slot_s1.value = self.pipe.packed(1)
        dut.output_fabric_slot_retire.value = self.pipe.packed(RETIRE_STAGE)

        # requesters keep an offer until it is taken
        for requester in range(NUM_REQUESTER):
            chance = post_prob if requester == 1 else others_prob
            if self.offers[requester] is None and rng.random() < chance:
                self.offers[requester] = self.new_request(requester)
        valid = 0
        flat = 0
        for requester, offer in enumerate(self.offers):
            if offer is not None:
                valid |= 1 << requester
                flat |= MAINT_REQ.pack(**offer) << (requester * MAINT_REQ.width)
        dut.req_fabric_valid.value = valid
        dut.req_fabric_req_flat.value = flat

        # head as registered at the last edge. A performed head stays up for one more
        # cycle, in which it is popped and must not be performed again.
        waiting = len(self.posted) - self.performed
        hidden = (waiting > 0 and self.rsp_hold > 0
                  and self.hidden_by_hold(self.posted[self.performed]))
        if hidden:
            self.hidden_cycles += 1
        head = MAINT_HEAD.unpack(int(dut.fabric_ram_head.value))
        self.head_shown[self.cycle] = head["valid"]
        assert head["valid"] == int(waiting > 0 and not hidden), (
            self.cycle, "head valid", waiting, hidden)
        assert head["min_seq"] == self.min_seq, (self.cycle, head["min_seq"], self.min_seq)
        # a waiting scrub access asks the intake for no bubble
        needs_bubble = any(request["requester"] != REQ_SCRUB for request in self.posted[self.performed:])
        assert int(dut.fabric_intake_queue_busy.value) == int(needs_bubble), self.cycle
        performed = None
        if waiting and self.in_flight is None and not hidden:
            expected = self.posted[self.performed]
            assert MAINT_REQ.unpack(head["req"]) == expected, (self.cycle, "head out of order")
            if expected["mem"] == MEM_BARRIER:
                stage = 1
            else:
                stage = self.mems[expected["mem"]]
            slot = self.pipe.bubble_at(stage)
            if slot and seq_ge(slot["seq"], self.min_seq):
                performed = (expected, slot)

        # a table memory decides a stage ahead and reports its access from a register,
        # two cycles after the decision, a counter bank one cycle after, and the
        # arbiter does barriers itself
        popping = self.in_flight[:2] if self.in_flight and self.in_flight[2] == 1 else None
        if popping and popping[0]["mem"] != MEM_BARRIER:
            dut.ram_fabric_done.value = MAINT_DONE.pack(valid=1, seq=popping[1]["seq"],
                                                        key_num=popping[1]["key_num"])
        else:
            dut.ram_fabric_done.value = 0
        rsp = self.rsp_due.pop(self.cycle, 0)
        dut.ram_fabric_rsp.value = rsp
        await Timer(1, unit="ns")

        # outputs of this cycle
        assert int(dut.fabric_req_rsp.value) == rsp, self.cycle
        assert int(dut.fabric_req_perf.value) == self.expect_perf, (
            self.cycle, MAINT_PERF.unpack(int(dut.fabric_req_perf.value)))
        assert int(dut.fabric_req_retired_seq.value) == self.retired_seq, self.cycle
        ready = int(dut.fabric_req_ready.value)
        # between an inject's read and its write only the inject is granted
        eligible = valid & (1 << REQ_INJECT) if self.inject_open else valid
        if self.inject_open and valid & ~(1 << REQ_INJECT):
            self.held_cycles += 1
        expected_ready = 0
        if eligible and waiting < QUEUE_LIMIT:
            expected_ready = eligible & -eligible
        assert ready == expected_ready, (self.cycle, bin(valid), bin(ready), waiting,
                                         self.inject_open)
        if valid and not ready:
            self.backpressure += 1

        # state after the edge
        if ready:
            requester = ready.bit_length() - 1
            request = self.offers[requester]
            self.posted.append(request)
            self.offers[requester] = None
            self.log.append((self.cycle, "post", request))
            if request["requester"] == REQ_INJECT:
                self.inject_open = not request["write"]
        self.expect_perf = 0
        if performed:
            request, slot = performed
            if self.last_seq is not None:
                assert seq_ge(slot["seq"], self.last_seq), (self.cycle, "older bubble")
            self.last_seq = slot["seq"]
            self.log.append((self.cycle, "perform", request))
            if request["mem"] == MEM_BARRIER:
                self.barriers += 1
            elif not request["write"]:
                # responses at the memories' own latencies, merged by OR at the top
                self.reads += 1
                if request["mem"] in COUNTER_MEMS:
                    due = self.cycle + 1 + COUNTER_RSP_AFTER_DONE
                else:
                    due = self.cycle + RAM_RSP_AFTER_HEAD
                assert due not in self.rsp_due, (self.cycle, "two read responses meet", due)
                self.rsp_due[due] = MAINT_RSP.pack(
                    valid=1, requester=request["requester"], mem=request["mem"],
                    addr=request["addr"], rdata=request["wdata"] ^ 0x5A5A)
        counter_read_done = False
        if popping:
            request, slot = popping
            self.log.append((self.cycle, "done", request))
            counter_read_done = (request["mem"] in COUNTER_MEMS and not request["write"])
            self.performed += 1
            self.min_seq = slot["seq"]
            self.expect_perf = MAINT_PERF.pack(
                valid=1, requester=request["requester"], write=request["write"],
                commit=request["commit"], seq=slot["seq"], key_num=slot["key_num"])
        elif seq_ge(self.retired_seq, self.min_seq):
            self.min_seq = self.retired_seq
        if counter_read_done:
            self.rsp_hold = RSP_HOLD
        elif self.rsp_hold:
            self.rsp_hold -= 1
        if self.in_flight and self.in_flight[2] > 1:
            self.in_flight = self.in_flight[:2] + (self.in_flight[2] - 1,)
        elif performed:
            self.in_flight = performed + (self.done_delay(performed[0]),)
        else:
            self.in_flight = None
        retiring = self.pipe.bubble_at(RETIRE_STAGE)
        if retiring:
            self.retired_seq = retiring["seq"]
        self.cycle += 1

    @staticmethod
    def done_delay(request):
        """Cycles from the perform decision to the done that pops the head."""
        if request["mem"] in COUNTER_MEMS or request["mem"] == MEM_BARRIER:
            return 1
        return 2

    async def drain(self, limit):
        for _ in range(limit):
            if (len(self.posted) == self.performed and not any(self.offers)
                    and self.in_flight is None):
                return
            # the inject executor follows every read with its write
            if self.inject_open and self.offers[REQ_INJECT] is None:
                self.offers[REQ_INJECT] = self.inject_request(write=True)
            await self.cycle_once(0.5, 0.0, 0.0)
        raise AssertionError(f"{len(self.posted) - self.performed} accesses never performed")


def random_memories(rng):
    """Built memory ids at random access stages between 2 and 47."""
    return {mem: rng.randrange(2, 48) for mem in range(15)}


@cocotb.test()
async def arbiter_ordering(dut):
    """Random bubbles, memory stages and posting, in phases of sparse and dense bubbles."""
    rng = random.Random(21)
    await reset(dut)
    bench = OrderBench(dut, rng, random_memories(rng))
    for phase in range(16):
        bubble_prob = [0.125, 0.5, 0.05, 0.9][phase % 4]
        for _ in range(600):
            await bench.cycle_once(bubble_prob, 0.5, 0.03)
    await bench.drain(2000)
    dut._log.info("posted %d barriers %d reads %d backpressure cycles %d",
                  len(bench.posted), bench.barriers, bench.reads, bench.backpressure)
    assert len(bench.posted) > 400 and bench.barriers > 10 and bench.backpressure > 100


@cocotb.test()
async def arbiter_upstream_after_downstream(dut):
    """Alternating far and near memories: every access takes a newer bubble."""
    rng = random.Random(22)
    await reset(dut)
    bench = OrderBench(dut, rng, {0: 4, 12: 47, 5: 19})
    for _ in range(2000):
        await bench.cycle_once(0.125, 0.6, 0.0)
    await bench.drain(2000)
    assert len(bench.posted) > 100


@cocotb.test()
async def arbiter_seq_wrap(dut):
    """More than 65,536 bubbles, so every compare crosses the 16-bit wrap."""
    rng = random.Random(23)
    await reset(dut)
    bench = OrderBench(dut, rng, random_memories(rng))
    for _ in range(67000):
        await bench.cycle_once(1.0, 0.05, 0.0)
    assert bench.pipe.seq < 0x8000 and bench.cycle > 65536, (bench.pipe.seq, bench.cycle)
    await bench.drain(2000)


@cocotb.test()
async def arbiter_reset_mid_traffic(dut):
    """Reset with accesses queued empties the queue. An offer in the first cycle after
    reset is taken, and performed in order with what follows."""
    rng = random.Random(24)
    await reset(dut)
    bench = OrderBench(dut, rng, random_memories(rng))
    for _ in range(400):
        await bench.cycle_once(0.05, 0.8, 0.05)
    assert len(bench.posted) - bench.performed > 0, "nothing queued at reset"
    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    dut.req_fabric_valid.value = 0
    dut.ram_fabric_done.value = 0
    dut.ram_fabric_rsp.value = 0
    await Timer(100, unit="ps")
    head = MAINT_HEAD.unpack(int(dut.fabric_ram_head.value))
    assert (head["valid"], head["min_seq"]) == (0, 0)
    assert int(dut.fabric_req_perf.value) == 0
    assert int(dut.fabric_intake_queue_busy.value) == 0
    await RisingEdge(dut.clk)
    await RisingEdge(dut.clk)
    dut.rst_n.value = 1
    bench = OrderBench(dut, rng, random_memories(rng))
    bench.offers[1] = bench.new_request(1)
    await bench.cycle_once(0.3, 0.5, 0.05)
    assert len(bench.posted) == 1, "offer in the first cycle after reset not taken"
    for _ in range(800):
        await bench.cycle_once(0.3, 0.5, 0.05)
    await bench.drain(2000)


# ---------------------------------------------------------------------------
# RESPONSE SPACING AND INJECT HOLD
# ---------------------------------------------------------------------------
DIRECT_STAGE = 4
DIRECT_MEMS = {mem: DIRECT_STAGE for mem in (0, 5, 12) + COUNTER_MEMS}


def access(requester, mem, write=0, raw=0, addr=0x21):
    return dict(requester=requester, mem=mem, addr=addr, write=write, raw=raw, commit=write,
                clear=0, flip=0, wcheck=0, wdata=mem << 16 | addr)


async def idle(bench, cycles):
    """Every slot a bubble, so a head shown at a memory is performed in that cycle."""
    for _ in range(cycles):
        await bench.cycle_once(1.0, 0.0, 0.0)


async def offer_in_turn(bench, requests, settle=40):
    """One request per cycle, each taken in the cycle it is offered."""
    for request in requests:
        bench.offers[request["requester"]] = request
        await bench.cycle_once(1.0, 0.0, 0.0)
        assert bench.offers[request["requester"]] is None, (bench.cycle, "offer not taken")
    await idle(bench, settle)


def event_cycle(bench, event, request):
    cycles = [cycle for cycle, kind, logged in bench.log if kind == event and logged is request]
    assert len(cycles) == 1, (event, request["mem"], cycles)
    return cycles[0]


def assert_hidden_after(bench, done):
    """The head is hidden in the RSP_HOLD cycles after a counter read's done, then shown."""
    shown = [bench.head_shown[done + offset] for offset in range(1, RSP_HOLD + 2)]
    assert shown == [0] * RSP_HOLD + [1], (done, shown)


@cocotb.test()
async def arbiter_counter_read_spacing(dut):
    """After a counter read's done, a read of another memory waits three cycles, and writes,
    counter reads and barriers go on. A second counter read starts the three cycles again."""
    rng = random.Random(25)
    await reset(dut)
    bench = OrderBench(dut, rng, DIRECT_MEMS)
    await idle(bench, RETIRE_STAGE + 4)
    rule_counter, nh_counter = COUNTER_MEMS

    # counter read, then a read of a trie root
    counter_read = access(REQ_STATS, rule_counter)
    table_read = access(REQ_HOST, 5)
    await offer_in_turn(bench, [counter_read, table_read])
    done = event_cycle(bench, "done", counter_read)
    assert_hidden_after(bench, done)
    assert event_cycle(bench, "perform", table_read) == done + RSP_HOLD + 1

    # a write of another memory is not held, and the read behind it waits for the rest
    counter_read = access(REQ_STATS, nh_counter)
    table_write = access(REQ_ROUTE, 12, write=1)
    table_read = access(REQ_HOST, 0)
    await offer_in_turn(bench, [counter_read, table_write, table_read])
    done = event_cycle(bench, "done", counter_read)
    assert event_cycle(bench, "perform", table_write) == done + 1
    assert event_cycle(bench, "perform", table_read) == done + RSP_HOLD + 1

    # a second counter read is not held, and the wait starts again from its done
    first_read = access(REQ_STATS, rule_counter)
    second_read = access(REQ_SCRUB, nh_counter)
    table_read = access(REQ_HOST, 12)
    await offer_in_turn(bench, [first_read, second_read, table_read])
    first_done = event_cycle(bench, "done", first_read)
    second_done = event_cycle(bench, "done", second_read)
    assert event_cycle(bench, "perform", second_read) == first_done + 1
    assert_hidden_after(bench, second_done)
    assert event_cycle(bench, "perform", table_read) == second_done + RSP_HOLD + 1

    # a barrier is not held either
    counter_read = access(REQ_STATS, rule_counter)
    barrier = access(REQ_ACL, MEM_BARRIER)
    table_read = access(REQ_HOST, 5)
    await offer_in_turn(bench, [counter_read, barrier, table_read])
    done = event_cycle(bench, "done", counter_read)
    assert event_cycle(bench, "perform", barrier) == done + 1
    assert event_cycle(bench, "perform", table_read) == done + RSP_HOLD + 1

    # a counter write and a table read start no wait
    counter_write = access(REQ_HOST, rule_counter, write=1)
    first_read = access(REQ_HOST, 5)
    second_read = access(REQ_ROUTE, nh_counter)
    third_read = access(REQ_ACL, 0)
    await offer_in_turn(bench, [counter_write, first_read, second_read, third_read])
    assert event_cycle(bench, "perform", first_read) == event_cycle(bench, "done",
                                                                     counter_write) + 1
    assert event_cycle(bench, "perform", second_read) == event_cycle(bench, "done",
                                                                      first_read) + 1
    assert_hidden_after(bench, event_cycle(bench, "done", second_read))
    # a barrier between takes two of the cycles, its perform and its done, and a table
    # write takes all three, because its done comes two cycles after its perform
    assert bench.hidden_cycles == 3 * RSP_HOLD + (RSP_HOLD - 2), bench.hidden_cycles


@cocotb.test()
async def arbiter_inject_hold(dut):
    """Between the post of an inject read and the post of its write, every other requester
    waits, and then they are taken in priority order. A reset ends the wait."""
    rng = random.Random(26)
    await reset(dut)
    bench = OrderBench(dut, rng, DIRECT_MEMS)
    await idle(bench, RETIRE_STAGE + 4)
    others = [REQ_HOST, REQ_ROUTE, REQ_ACL, REQ_STATS, REQ_REPAIR, REQ_SCRUB]

    inject_read = access(REQ_INJECT, 5, raw=1)
    await offer_in_turn(bench, [inject_read], settle=0)
    requests = {requester: access(requester, 12, write=requester % 2, addr=requester)
                for requester in others}
    for requester, request in requests.items():
        bench.offers[requester] = request
    await idle(bench, 30)
    assert event_cycle(bench, "done", inject_read) < bench.cycle
    assert all(bench.offers[requester] is requests[requester] for requester in others)

    # the write is taken ahead of the lower requester numbers, then everyone in turn
    inject_write = access(REQ_INJECT, 5, write=1, raw=1)
    bench.offers[REQ_INJECT] = inject_write
    await idle(bench, 30)
    read_post = event_cycle(bench, "post", inject_read)
    write_post = event_cycle(bench, "post", inject_write)
    assert write_post == read_post + 31
    posts = [(cycle, logged) for cycle, kind, logged in bench.log
             if kind == "post" and cycle > read_post]
    assert [logged["requester"] for _, logged in posts] == [REQ_INJECT] + others
    assert posts[1][0] == write_post + 1
    assert bench.held_cycles == 31, bench.held_cycles  # the write's post cycle too

    # an inject read and a repair offered together: the read first, then the repair waits
    inject_read = access(REQ_INJECT, 0, raw=1)
    repair_read = access(REQ_REPAIR, 0)
    bench.offers[REQ_INJECT] = inject_read
    bench.offers[REQ_REPAIR] = repair_read
    await idle(bench, 12)
    assert bench.offers[REQ_REPAIR] is repair_read

    # reset with the repair still waiting: the first offer after it is taken
    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    dut.req_fabric_valid.value = 0
    dut.ram_fabric_done.value = 0
    dut.ram_fabric_rsp.value = 0
    await RisingEdge(dut.clk)
    await RisingEdge(dut.clk)
    dut.rst_n.value = 1
    bench = OrderBench(dut, rng, DIRECT_MEMS)
    repair_read = access(REQ_REPAIR, 0)
    await offer_in_turn(bench, [repair_read], settle=RETIRE_STAGE + 4)
    assert event_cycle(bench, "post", repair_read) == 0


@cocotb.test()
async def arbiter_rules_random(dut):
    """Random traffic with counter reads at their own stage and inject read and write pairs:
    no two read responses meet, and no other requester is taken inside an inject."""
    rng = random.Random(27)
    await reset(dut)
    mems = random_memories(rng)
    mems.update({mem: COUNTER_STAGE for mem in COUNTER_MEMS})
    bench = OrderBench(dut, rng, mems)
    bench.mem_pool = list(mems) + list(COUNTER_MEMS) * 6
    bench.inject_pairs = True
    for phase in range(16):
        bubble_prob = [0.125, 0.5, 0.05, 0.9][phase % 4]
        for _ in range(1000):
            await bench.cycle_once(bubble_prob, 0.1, 0.06)
    await bench.drain(2000)
    injects = sum(1 for _, kind, logged in bench.log
                  if kind == "post" and logged["requester"] == REQ_INJECT)
    dut._log.info("posted %d reads %d hidden cycles %d held cycles %d injects %d",
                  len(bench.posted), bench.reads, bench.hidden_cycles, bench.held_cycles, injects)
    assert bench.hidden_cycles > 40 and bench.held_cycles > 100 and injects > 15


# ---------------------------------------------------------------------------
# INIT ENGINE
# ---------------------------------------------------------------------------
async def check_init(dut, ready_cycle):
    done = 0
    for cycle in range(MAX_DEPTH_SMALL + 20):
        await FallingEdge(dut.clk)
        dut.update_fabric_ready.value = int(cycle >= ready_cycle)
        walking = cycle < MAX_DEPTH_SMALL
        init = INIT_BUS.unpack(int(dut.fabric_ram_init.value))
        assert init == dict(active=int(walking), addr=cycle if walking else MAX_DEPTH_SMALL
                            & 0xFFFFFF), (cycle, init)
        assert int(dut.fabric_csr_init_progress.value) == min(cycle, MAX_DEPTH_SMALL)
        assert int(dut.fabric_init_done.value) == done, cycle
        # done follows the end of the walk and the allocators' ready flag
        if not walking and cycle >= ready_cycle:
            done = 1
    assert done


@cocotb.test()
async def init_engine_walk(dut):
    """Every address of the deepest memory, then done once the allocators are ready."""
    await reset(dut, ready=0)
    await check_init(dut, ready_cycle=MAX_DEPTH_SMALL + 7)


@cocotb.test()
async def init_engine_ready_early(dut):
    await reset(dut, ready=0)
    await check_init(dut, ready_cycle=5)


@cocotb.test()
async def init_engine_reset_mid_walk(dut):
    """A reset in the middle of the walk starts it again from address 0."""
    await reset(dut, ready=1)
    for _ in range(700):
        await RisingEdge(dut.clk)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    await Timer(100, unit="ps")
    assert INIT_BUS.unpack(int(dut.fabric_ram_init.value)) == dict(active=1, addr=0)
    assert int(dut.fabric_init_done.value) == 0
    await RisingEdge(dut.clk)
    await RisingEdge(dut.clk)
    dut.rst_n.value = 1
    await check_init(dut, ready_cycle=0)


# ---------------------------------------------------------------------------
# ERROR LOG
# ---------------------------------------------------------------------------
class ErrorLogModel:
    DEPTH = 16

    def __init__(self):
        self.queues = {1: [], 0: []}  # uncorr flag -> list of entries
        self.overflow = {1: 0, 0: 0}
        self.counters = {1: 0, 0: 0}
        self.pipe = [[], []]  # events of the last two cycles, oldest first
        self.irq = {1: 0, 0: 0}
        self.irq_overflow = 0

    @staticmethod
    def entry_word(entry):
        return (entry["mem"] | entry["addr"] << 6 | entry["syndrome"] << 30
                | entry["uncorr"] << 46 | entry["source"] << 47 | entry["repeat"] << 49)

    def head(self):
        if self.queues[1]:
            return self.entry_word(self.queues[1][0])
        if self.queues[0]:
            return self.entry_word(self.queues[0][0])
        return 0

    def status(self):
        return (len(self.queues[1]) | len(self.queues[0]) << 8 | self.overflow[1] << 16
                | self.overflow[0] << 17)

    def edge(self, events, pop, clear, sel=POP_SHOWN):
        """Clock edge: events are this cycle's port inputs, pop and clear this cycle's CSR
        strobes, sel the log the pop names. Events reach the queues two edges later, after the
        group and final picks."""
        picked = self.pipe[0]
        self.pipe = [self.pipe[1], events]
        if sel == POP_SHOWN:
            sel = POP_UNCORR if self.queues[1] else POP_CORR
        pop_uncorr = pop and sel == POP_UNCORR and bool(self.queues[1])
        pop_corr = pop and sel == POP_CORR and bool(self.queues[0])
        overflow_pulse = 0
        for kind, popped in ((1, pop_uncorr), (0, pop_corr)):
            of_kind = [event for event in picked if event["uncorr"] == kind]
            self.counters[kind] = min(self.counters[kind] + len(of_kind), 0xFFFFFFFF)
            self.irq[kind] = int(bool(of_kind))
            queue = self.queues[kind]
            lost = len(of_kind) > 1
            event = of_kind[0] if of_kind else None
            drop = False
            if clear:
                queue.clear()
                if event:
                    queue.append(dict(event, repeat=1))
                self.overflow[kind] = int(lost)
            else:
                merge = (event is not None and queue and not (popped and len(queue) == 1)
                         and queue[-1]["mem"] == event["mem"]
                         and queue[-1]["addr"] == event["addr"])
                full = len(queue) == self.DEPTH
                if popped:
                    queue.pop(0)
                if merge:
                    queue[-1]["repeat"] = min(queue[-1]["repeat"] + 1, 0x7FFF)
                elif event is not None:
                    if full and not popped:
                        drop = True
                    else:
                        queue.append(dict(event, repeat=1))
                if drop or lost:
                    self.overflow[kind] = 1
            overflow_pulse |= int(drop or lost)
        self.irq_overflow = overflow_pulse


async def errlog_cycle(dut, model, events, pop=0, clear=0, sel=POP_SHOWN):
    """events: {port: event dict}. Checks the CSR view before the edge."""
    await FallingEdge(dut.clk)
    assert int(dut.fabric_csr_errlog_entry.value) == model.head()
    assert int(dut.fabric_csr_errlog_status.value) == model.status(), (
        hex(int(dut.fabric_csr_errlog_status.value)), hex(model.status()))
    assert int(dut.fabric_csr_ecc_uncorrectable.value) == model.counters[1]
    assert int(dut.fabric_csr_ecc_corrected.value) == model.counters[0]
    assert int(dut.fabric_csr_irq_uncorrectable.value) == model.irq[1]
    assert int(dut.fabric_csr_irq_corrected.value) == model.irq[0]
    assert int(dut.fabric_csr_irq_overflow.value) == model.irq_overflow
    flat = 0
    for port, event in events.items():
        flat |= ECC_EVENT.pack(valid=1, **event) << (port * ECC_EVENT.width)
    dut.ram_fabric_ecc_flat.value = flat
    dut.csr_fabric_errlog_pop.value = pop
    dut.csr_fabric_errlog_pop_sel.value = sel
    dut.csr_fabric_errlog_clear.value = clear
    model.edge([events[port] for port in sorted(events)], pop, clear, sel)


def event(mem, addr, uncorr=0, source=0, syndrome=0x21):
    return dict(uncorr=uncorr, source=source, mem=mem, addr=addr, syndrome=syndrome)


@cocotb.test()
async def error_log_merge_and_overflow(dut):
    """A hot corrected word folds into one entry, an uncorrectable one still gets in, a
    full queue overflows, and clear empties both queues."""
    await reset(dut)
    model = ErrorLogModel()
    for _ in range(3):
        await errlog_cycle(dut, model, {})
    for _ in range(100):
        await errlog_cycle(dut, model, {3: event(3, 0x55)})
    await errlog_cycle(dut, model, {3: event(3, 0x55), 9: event(9, 0x7, uncorr=1)})
    for _ in range(3):
        await errlog_cycle(dut, model, {})
    assert len(model.queues[0]) == 1 and model.queues[0][0]["repeat"] == 101
    assert len(model.queues[1]) == 1

    # two events of one type in a cycle: both counted, the lower port logged
    await errlog_cycle(dut, model, {2: event(2, 1), 6: event(6, 1), 4: event(4, 2, uncorr=1)})
    for _ in range(3):
        await errlog_cycle(dut, model, {})
    assert model.overflow[0] == 1

    # fill the uncorrectable queue past its depth
    for index in range(20):
        await errlog_cycle(dut, model, {index % 15: event(index % 15, 100 + index, uncorr=1)})
    for _ in range(3):
        await errlog_cycle(dut, model, {})
    assert model.overflow[1] == 1 and len(model.queues[1]) == 16

    # pop the uncorrectable entries first, then the corrected one
    for _ in range(18):
        await errlog_cycle(dut, model, {}, pop=1)
    await errlog_cycle(dut, model, {5: event(5, 9)}, clear=1)
    for _ in range(4):
        await errlog_cycle(dut, model, {})
    assert model.overflow == {1: 0, 0: 0}


@cocotb.test()
async def error_log_random(dut):
    rng = random.Random(31)
    await reset(dut)
    model = ErrorLogModel()
    for _ in range(4000):
        events = {}
        if rng.random() < 0.3:
            for _ in range(rng.choice([1, 1, 1, 2, 3])):
                port = rng.randrange(NUM_ECC_PORT)
                events[port] = event(port, rng.randrange(4), uncorr=int(rng.random() < 0.3),
                                     source=rng.randrange(3), syndrome=rng.getrandbits(9))
        await errlog_cycle(dut, model, events, pop=int(rng.random() < 0.15),
                           clear=int(rng.random() < 0.005))
    assert model.counters[0] > 500 and model.counters[1] > 200

    # reset with entries logged and events in flight empties the log and the counters
    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    dut.ram_fabric_ecc_flat.value = 0
    dut.csr_fabric_errlog_pop.value = 0
    dut.csr_fabric_errlog_clear.value = 0
    await RisingEdge(dut.clk)
    await RisingEdge(dut.clk)
    dut.rst_n.value = 1
    model = ErrorLogModel()
    for _ in range(1000):
        events = {}
        if rng.random() < 0.3:
            port = rng.randrange(NUM_ECC_PORT)
            events[port] = event(port, rng.randrange(4), uncorr=int(rng.random() < 0.3))
        await errlog_cycle(dut, model, events, pop=int(rng.random() < 0.15))


@cocotb.test()
async def error_log_pop_select(dut):
    """A pop that names a log removes that log's head, whichever entry is shown, and a pop
    that names no log removes nothing."""
    await reset(dut)
    model = ErrorLogModel()
    for _ in range(3):
        await errlog_cycle(dut, model, {})
    # A corrected entry is shown, then an uncorrectable one arrives and is shown instead
    await errlog_cycle(dut, model, {7: event(7, 0x12)})
    for _ in range(3):
        await errlog_cycle(dut, model, {})
    await errlog_cycle(dut, model, {11: event(11, 0x34, uncorr=1)})
    for _ in range(3):
        await errlog_cycle(dut, model, {})
    assert len(model.queues[0]) == 1 and len(model.queues[1]) == 1
    await errlog_cycle(dut, model, {}, pop=1, sel=POP_CORR)
    await errlog_cycle(dut, model, {})
    assert not model.queues[0] and len(model.queues[1]) == 1
    # No log named: nothing leaves, also with both logs holding entries
    await errlog_cycle(dut, model, {20: event(20, 0x56)})
    for _ in range(3):
        await errlog_cycle(dut, model, {})
    await errlog_cycle(dut, model, {}, pop=1, sel=POP_NONE)
    await errlog_cycle(dut, model, {})
    assert len(model.queues[0]) == 1 and len(model.queues[1]) == 1
    await errlog_cycle(dut, model, {}, pop=1, sel=POP_UNCORR)
    await errlog_cycle(dut, model, {})
    assert len(model.queues[0]) == 1 and not model.queues[1]

    # Pops that name a log while events arrive, a named log always holding an entry
    rng = random.Random(47)
    for _ in range(3000):
        events = {}
        if rng.random() < 0.3:
            for _ in range(rng.choice([1, 1, 2])):
                port = rng.randrange(NUM_ECC_PORT)
                events[port] = event(port, rng.randrange(4), uncorr=int(rng.random() < 0.4),
                                     source=rng.randrange(3), syndrome=rng.getrandbits(9))
        named = [POP_SHOWN, POP_NONE] + [sel for sel, kind in ((POP_UNCORR, 1), (POP_CORR, 0))
                                         if model.queues[kind]]
        await errlog_cycle(dut, model, events, pop=int(rng.random() < 0.15), sel=rng.choice(named))
    assert model.counters[0] > 300 and model.counters[1] > 200


TESTCASES = ["arbiter_ordering", "arbiter_upstream_after_downstream", "arbiter_seq_wrap",
             "arbiter_reset_mid_traffic", "arbiter_counter_read_spacing", "arbiter_inject_hold",
             "arbiter_rules_random", "init_engine_walk", "init_engine_ready_early",
             "init_engine_reset_mid_walk", "error_log_merge_and_overflow", "error_log_random",
             "error_log_pop_select"]


@pytest.mark.parametrize("testcase", TESTCASES)
def test_fabric(testcase):
    sources = (package() + filelist("common") + filelist("fabric") + filelist("sva_common")
               + filelist("sva_fabric") + [REPO / "dv/unit/fabric/tb_fabric.sv"])
    run_unit("fabric", "tb_fabric", sources, "test_fabric", REPO / "dv/unit/fabric",
             seed=8, defines={"UARU_SIZE_SMALL": 1}, testcase=testcase)
