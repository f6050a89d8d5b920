"""Host table fill of the full-size route engine: the insert time at 50 % and 90 % load and the
64K-route fill, each insert checked against the specification's model."""

import time
from pathlib import Path

import cocotb
from cocotb.clock import Clock

from uaru_model.route_tables import OP_ROUTE_ADD, ST_EXISTS, ST_OK, ST_TABLE_FULL, SLOTS, WAYS
from cuckoo_tests import (
    BUDGET_DEFAULT, MOVE_LIMIT_DEFAULT, Bench, encode_slot, random_host_key, slot_mem,
)
from route_env import STATUS_NAME

# Sizes of the full-size build
HOST_BUCKETS = 12288
LP_ENTRIES = 128
CAPACITY = WAYS * HOST_BUCKETS * SLOTS
FILL_INSERTS = 65536
WINDOW = 1024  # inserts that end at a load point
SUMMARY = "host_fill.txt"


class FillBench(Bench):
    def __init__(self, *args, **kwargs):
        super().__init__(*args, **kwargs)
        self.planted = 0

    @property
    def routes(self):
        return self.routes_added + self.planted

    def plant_insert(self, family, vrf, addr, result):
        """An insert done by the model alone, its writes stored in the emulated memory."""
        status, writes, _, _ = self.host.command(OP_ROUTE_ADD, family, vrf, addr, result,
                                                 self.move_limit, self.budget)
        for way, bucket, slot, entry, _ in writes:
            self.fabric.memory[slot_mem(way, slot)][bucket] = encode_slot(entry)
        self.planted += status == ST_OK

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
        self.set_csrs(MOVE_LIMIT_DEFAULT, BUDGET_DEFAULT)
        cocotb.start_soon(self.fabric.run())
        await self.engine.reset(ready_limit=200_000)

    async def insert(self, family, vrf, addr, result):
        """One ROUTE_ADD checked for status, writes and the two counters. The whole image is
        compared only at the checkpoints, because one compare reads all 98,304 slots."""
        self.fabric.accesses.clear()
        status, writes, moves, reads = self.host.command(OP_ROUTE_ADD, family, vrf, addr, result,
                                                         self.move_limit, self.budget)
        length = 32 if family == 0 else 128
        got = await self.engine.command(OP_ROUTE_ADD, family, vrf, length, addr, result)
        assert got == status, (
            f"insert {family}/{vrf}/{addr:x}: got {STATUS_NAME[got]}, model "
            f"{STATUS_NAME[status]}")
        performed = [(a[4], a[5], a[7], a[3]) for a in self.engine.command_accesses() if a[2]]
        expected = [(slot_mem(way, slot), bucket, encode_slot(entry), int(commit))
                    for way, bucket, slot, entry, commit in writes]
        assert performed == expected, f"writes {performed} expected {expected}"
        self.moves += moves
        self.routes_added += status == ST_OK
        assert int(self.dut.route_csr_host_routes.value) == self.routes_added, "HOST_ROUTES"
        assert int(self.dut.route_csr_cuckoo_moves.value) == self.moves, "CUCKOO_MOVES"
        return status, moves, reads


def summary(records):
    done = [record[1] for record in records]
    busy = [record[2] for record in records]
    return (f"{len(records)} inserts, OK {sum(r[0] == ST_OK for r in records)}, "
            f"TABLE_FULL {sum(r[0] == ST_TABLE_FULL for r in records)}, "
            f"EXISTS {sum(r[0] == ST_EXISTS for r in records)}, "
            f"moves {sum(r[3] for r in records)}, "
            f"clocks to completion avg {sum(done) / len(done):.1f} worst {max(done)}, "
            f"clocks to next accept avg {sum(busy) / len(busy):.1f} worst {max(busy)}, "
            f"bucket reads avg {sum(r[4] for r in records) / len(records):.2f} "
            f"worst {max(r[4] for r in records)}")


class Run:
    """Inserts with their clocks, and the summary lines, written out as they come so that a run
    stopped early still leaves its figures."""

    def __init__(self, bench, name):
        self.bench = bench
        self.name = name
        self.records = []
        self.lines = [f"{name}: capacity {CAPACITY} slots, move limit {MOVE_LIMIT_DEFAULT}, "
                      f"bucket budget {BUDGET_DEFAULT}"]
        self.started = time.monotonic()

    def report(self, text):
        self.bench.dut._log.info(text)
        self.lines.append(text)
        self.save()

    def save(self, progress=""):
        text = "\n".join(self.lines + ([progress] if progress else [])) + "\n"
        Path(f"{self.name}_{SUMMARY}").write_text(text)

    async def insert(self):
        bench = self.bench
        family, vrf, addr = random_host_key(bench.rng)
        status, moves, reads = await bench.insert(family, vrf, addr, bench.rng.getrandbits(16))
        self.records.append((status, bench.engine.done_cycles[-1], bench.engine.busy_cycles[-1],
                             moves, reads))
        if len(self.records) % 2048 == 0:
            progress = (f"so far: {summary(self.records)}, {bench.routes} routes, cycle "
                        f"{bench.fabric.cycle}, {time.monotonic() - self.started:.0f} s")
            bench.dut._log.info(progress)
            self.save(progress)
        return status

    async def window_to(self, load):
        """Routes placed by the model up to WINDOW short of the load, then inserts to it."""
        bench = self.bench
        target = round(load * CAPACITY)
        while bench.routes < target - WINDOW:
            family, vrf, addr = random_host_key(bench.rng)
            bench.plant_insert(family, vrf, addr, bench.rng.getrandbits(16))
        first = len(self.records)
        while bench.routes < target:
            await self.insert()
        self.report(f"{load:.0%} load ({target} routes, {bench.planted} placed by the model), "
                    f"the last {len(self.records) - first} inserts: "
                    f"{summary(self.records[first:])}")
        bench.check_image()


async def new_bench(dut, seed):
    bench = FillBench(dut, seed, host_buckets=HOST_BUCKETS, lp_entries=LP_ENTRIES)
    await bench.start()
    return bench


@cocotb.test()
async def test_near_full(dut):
    """Insert time at 50 % and 90 % load. The table is brought to 1,024 routes short of each point
    with the model's own placement, and the last 1,024 routes go in through the engine."""
    bench = await new_bench(dut, 41)
    run = Run(bench, "near_full")
    await run.window_to(0.5)
    await run.window_to(0.9)
    assert not bench.fabric.errors, bench.fabric.errors


@cocotb.test()
async def test_fill_64k(dut):
    """65,536 random host routes into the empty table, every one through the engine."""
    bench = await new_bench(dut, 42)
    run = Run(bench, "fill_64k")
    while len(run.records) < FILL_INSERTS:
        await run.insert()
    run.report(f"64K fill: {summary(run.records)}, {bench.routes} routes, load "
               f"{bench.routes / CAPACITY:.4f}")
    bench.check_image()
    assert not bench.fabric.errors, bench.fabric.errors
