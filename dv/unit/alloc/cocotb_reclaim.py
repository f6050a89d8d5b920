"""Reclaim queue order and release against the retired bubble sequence number."""

import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge, Timer

SEQ_MOD = 1 << 16


def seq_ge(a, b):
    return ((a - b) % SEQ_MOD) < SEQ_MOD // 2


async def start(dut):
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
    dut.rst_n.value = 0
    dut.engine_reclaim_push_valid.value = 0
    dut.engine_reclaim_push_bank.value = 0
    dut.engine_reclaim_push_addr.value = 0
    dut.engine_reclaim_push_order.value = 0
    dut.engine_reclaim_push_seq.value = 0
    dut.alloc_reclaim_free_ready.value = 0
    await ClockCycles(dut.clk, 3)
    dut.rst_n.value = 1
    await FallingEdge(dut.clk)


class Bench:
    """Drives one cycle at a time and checks the outputs against a model queue."""

    def __init__(self, dut):
        self.dut = dut
        self.depth = int(dut.Depth.value)
        self.model = deque()
        self.retired = 0
        self.pushed = 0
        self.released = 0
        self.full_seen = 0

    async def cycle(self, entry, ready):
        """entry: (bank, addr, order, seq) offered this cycle, or None. Returns whether the push
        was taken."""
        dut = self.dut
        dut.engine_reclaim_push_valid.value = int(entry is not None)
        if entry is not None:
            dut.engine_reclaim_push_bank.value = entry[0]
            dut.engine_reclaim_push_addr.value = entry[1]
            dut.engine_reclaim_push_order.value = entry[2]
            dut.engine_reclaim_push_seq.value = entry[3]
        dut.alloc_reclaim_free_ready.value = int(ready)
        dut.fabric_reclaim_retired_seq.value = self.retired
        await Timer(100, unit="ps")

        assert int(dut.reclaim_engine_not_empty.value) == int(bool(self.model))
        push_ready = int(dut.reclaim_engine_push_ready.value)
        assert push_ready == int(len(self.model) < self.depth), "push ready does not follow the fill"
        self.full_seen += int(not push_ready)
        head_due = bool(self.model) and seq_ge(self.retired, self.model[0][3])
        valid = int(dut.reclaim_alloc_free_valid.value)
        assert valid == int(head_due), f"release valid {valid}, head due {head_due}"
        if valid:
            got = (int(dut.reclaim_alloc_free_bank.value), int(dut.reclaim_alloc_free_addr.value),
                   int(dut.reclaim_alloc_free_order.value))
            assert got == self.model[0][:3], f"released {got}, expected {self.model[0]}"
        await RisingEdge(dut.clk)

        if valid and ready:
            self.model.popleft()
            self.released += 1
        taken = entry is not None and push_ready
        if taken:
            self.model.append(entry)
            self.pushed += 1
        await FallingEdge(dut.clk)
        return taken


async def run(dut, seed, cycles, first_seq, push_rate, ready_rate):
    """Pushes follow commits whose bubbles retire a few cycles later. Every release is checked
    against the head of a model queue and against the retired seq. A refused push is offered
    again unchanged."""
    rng = random.Random(seed)
    await start(dut)
    bench = Bench(dut)
    commit_seq = first_seq
    bench.retired = (first_seq - 1) % SEQ_MOD
    entry = None
    for _ in range(cycles):
        if entry is None and rng.random() < push_rate:
            commit_seq = (commit_seq + rng.randint(0, 3)) % SEQ_MOD
            entry = (rng.randrange(11), rng.randrange(1 << 17), rng.randrange(7), commit_seq)
        if await bench.cycle(entry, rng.random() < ready_rate):
            entry = None

        # the commit bubbles retire in order, a little behind the pushes
        if rng.random() < 0.5 and not seq_ge(bench.retired, commit_seq):
            bench.retired = (bench.retired + rng.randint(1, 2)) % SEQ_MOD
            if not seq_ge(commit_seq, bench.retired):
                bench.retired = commit_seq

    bench.retired = commit_seq
    while entry is not None:
        if await bench.cycle(entry, True):
            entry = None
    while bench.model:
        await bench.cycle(None, True)
    await bench.cycle(None, True)
    assert bench.pushed == bench.released and bench.pushed > 100
    return bench.full_seen


@cocotb.test()
async def release_order(dut):
    """Random pushes and allocator backpressure, retire trailing the commits."""
    await run(dut, 11, 3000, 1, 0.4, 0.6)


@cocotb.test()
async def sequence_wrap(dut):
    """The same across the 16-bit wrap of the bubble sequence number."""
    await run(dut, 12, 3000, SEQ_MOD - 300, 0.4, 0.6)


@cocotb.test()
async def full_queue(dut):
    """A slow allocator fills the queue, and push ready drops without losing an entry."""
    full_seen = await run(dut, 13, 3000, 40000, 0.8, 0.15)
    assert full_seen > 0, "the queue never filled"
