"""uaru_scrub and uaru_mem_inject against an emulated maintenance bus and memory model."""

import random
import sys
from pathlib import Path

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, Timer

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "common"))
sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))

from packing import (MAINT_PERF, MAINT_REQ, MAINT_RSP, REQ_HOST, REQ_INJECT,  # noqa: E402
                     REQ_SCRUB, Layout)
from uaru_model import secded  # noqa: E402
from unit_build import REPO, package, run_unit  # noqa: E402

# Memories of the small build that the testbench walks: ECMP groups, the
# long-prefix golden copy and compare array, and the rule counters.
WALK_MEMS = [13, 23, 24, 42]
MEM_LP_ARRAY = 24
COUNTER_MEMS = (42, 43)
NO_WRITE_BACK = (MEM_LP_ARRAY,) + COUNTER_MEMS

# Depth and data width of every memory id in the small build (interface specification and
# package sizes); ids not listed have no depth.
SMALL_MEMS = {0: (512, 243), 11: (512, 72), 12: (1024, 32), 13: (128, 32), 14: (2048, 16),
              23: (16, 163), 24: (16, 163), 25: (128, 91), 42: (256, 128), 43: (1024, 128)}
SMALL_MEMS.update({level: ([256, 256, 512, 256, 256, 256, 256, 256, 256, 256][level - 1], 224)
                   for level in range(1, 11)})
SMALL_MEMS.update({15 + bank: (64, 156) for bank in range(8)})
SMALL_MEMS.update({26 + level: (256, 64) for level in range(8)})
SMALL_MEMS.update({34 + lane: (128, 512) for lane in range(8)})

OP_MEM_INJECT = 0x42
ST_OK, ST_BAD_COMMAND = 0, 5
CMD = Layout(("opcode", 8), ("tag", 16), ("beats", 4), ("payload", 608))


def depth(mem):
    return SMALL_MEMS.get(mem, (0, 0))[0]


def walk_order():
    return [(mem, addr) for mem in WALK_MEMS for addr in range(depth(mem))]


def inject_payload(mem, addr, bit_a, bit_b=0, two_bits=0):
    return (bit_b << 48) | (two_bits << 47) | (bit_a << 32) | (addr << 8) | mem


# ---------------------------------------------------------------------------
# EMULATED FABRIC
# ---------------------------------------------------------------------------
WATCHDOG_CYCLES = 200_000

class Word:
    """A stored word: its true data, and the stored codeword that may carry errors."""

    def __init__(self, width, data):
        self.width = width
        self.data = data
        self.check = secded.encode(data, width)
        self.stored = data

    def flip(self, bit):
        if bit < self.width:
            self.stored ^= 1 << bit
        else:
            self.check ^= 1 << (bit - self.width)

    def read(self):
        corrected, syndrome, corr, uncorr = secded.decode(self.stored, self.check, self.width)
        return corrected, syndrome, corr, uncorr


class Bench:
    """One cycle loop: drives the bus inputs at the falling edge, answers offers in the same
    cycle, performs each posted access after a delay and returns its response with the
    performed report, as a table memory does."""

    def __init__(self, dut, rng, delay=2):
        self.dut = dut
        self.rng = rng
        self.delay = delay
        self.cycle = 0
        self.words = {}
        self.events = {}  # cycle -> list of (requester, req)
        self.posts = []  # (cycle, requester, req dict)
        self.other_posts = []  # cycles with an emulated post by another requester
        self.performed = []  # (cycle, requester, req)
        self.forces = []
        self.request_cycles = 0
        self.cmd_busy = 0
        self.queue_busy = 0
        self.other_valid = 0
        self.other_post_next = False
        self.starve = False  # perform only after a forced bubble
        self.waiting = []  # posted, not yet scheduled (starve mode)
        self.done = []  # (cycle, status, data)
        self.inject_cmd = None

    def word(self, mem, addr):
        key = (mem, addr)
        if key not in self.words:
            width = SMALL_MEMS[mem][1]
            self.words[key] = Word(width, self.rng.getrandbits(width))
        return self.words[key]

    def schedule(self, requester, req, at):
        self.events.setdefault(at, []).append((requester, req))

    async def step(self):
        dut = self.dut
        # Cycle watchdog: two passes of the small build take about 60,000 cycles
        assert self.cycle < WATCHDOG_CYCLES, f"no progress after {self.cycle} cycles"
        await FallingEdge(dut.clk)
        perf = 0
        rsp = 0
        for requester, req in self.events.pop(self.cycle, []):
            perf = MAINT_PERF.pack(valid=1, requester=requester, write=req["write"],
                                   commit=req["commit"], seq=self.cycle & 0xFFFF)
            self.performed.append((self.cycle, requester, req))
            word = self.word(req["mem"], req["addr"])
            if req["write"]:
                if req["flip"]:
                    word.stored ^= req["wdata"]
                    word.check ^= req["wcheck"]
                elif req["raw"]:
                    word.stored = req["wdata"]
                    word.check = req["wcheck"]
                else:
                    word.data = word.stored = req["wdata"] & ((1 << word.width) - 1)
                    word.check = secded.encode(word.stored, word.width)
            elif req["mem"] not in COUNTER_MEMS:
                corrected, syndrome, corr, uncorr = word.read()
                rsp = MAINT_RSP.pack(valid=1, requester=requester, mem=req["mem"],
                                     addr=req["addr"], err_corr=corr, err_uncorr=uncorr,
                                     syndrome=syndrome, rcheck=word.check,
                                     rdata=word.stored if req["raw"] else corrected)
        dut.fabric_req_perf.value = perf
        dut.fabric_req_rsp.value = rsp
        dut.host_scrub_cmd_busy.value = self.cmd_busy
        dut.fabric_intake_queue_busy.value = self.queue_busy
        dut.req_scrub_other_valid.value = self.other_valid
        dut.host_inject_start.value = int(self.inject_cmd is not None)
        dut.host_inject_cmd.value = self.inject_cmd or 0
        self.inject_cmd = None
        await Timer(1, unit="ns")

        ready = 0
        if self.other_post_next:
            ready |= 1 << REQ_HOST
            self.other_posts.append(self.cycle)
            self.other_post_next = False
        scrub_valid = int(dut.scrub_fabric_req_valid.value)
        inject_valid = int(dut.inject_fabric_req_valid.value)
        if scrub_valid:
            assert not (self.cmd_busy or self.queue_busy or self.other_valid), self.cycle
        if inject_valid and not ready:
            ready |= 1 << REQ_INJECT
            self.post(REQ_INJECT, MAINT_REQ.unpack(int(dut.inject_fabric_req.value)))
        elif scrub_valid and not ready:
            ready |= 1 << REQ_SCRUB
            self.post(REQ_SCRUB, MAINT_REQ.unpack(int(dut.scrub_fabric_req.value)))
        dut.fabric_req_ready.value = ready

        if int(dut.scrub_intake_force.value):
            self.forces.append(self.cycle)
            for requester, req in self.waiting:
                self.schedule(requester, req, self.cycle + self.delay)
            self.waiting = []
        if int(dut.scrub_intake_request.value):
            self.request_cycles += 1
        if int(dut.inject_host_done.value):
            self.done.append((self.cycle, int(dut.inject_host_status.value),
                              int(dut.inject_host_data.value)))
        await RisingEdge(dut.clk)
        self.cycle += 1

    def post(self, requester, req):
        self.posts.append((self.cycle, requester, req))
        if self.starve and requester == REQ_SCRUB:
            self.waiting.append((requester, req))
        else:
            self.schedule(requester, req, self.cycle + self.delay)

    async def run(self, cycles):
        for _ in range(cycles):
            await self.step()

    def scrub_posts(self, write=None):
        return [(cycle, req) for cycle, requester, req in self.posts
                if requester == REQ_SCRUB and (write is None or req["write"] == write)]


async def start(dut, rng, interval=0, timer=0, enable=1, delay=2):
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    dut.rst_n.value = 0
    dut.csr_scrub_enable.value = enable
    dut.csr_scrub_interval.value = interval
    dut.csr_scrub_timer.value = timer
    dut.fabric_init_done.value = 1
    dut.host_scrub_cmd_busy.value = 0
    dut.fabric_intake_queue_busy.value = 0
    dut.req_scrub_other_valid.value = 0
    dut.fabric_req_ready.value = 0
    dut.fabric_req_perf.value = 0
    dut.fabric_req_rsp.value = 0
    dut.host_inject_start.value = 0
    dut.host_inject_cmd.value = 0
    for _ in range(3):
        await RisingEdge(dut.clk)
    dut.rst_n.value = 1
    return Bench(dut, rng, delay=delay)


def position(mem, addr):
    return (mem << 24) | addr


# ---------------------------------------------------------------------------
# SCRUBBER
# ---------------------------------------------------------------------------
@cocotb.test()
async def walk_order_and_wrap(dut):
    """Two passes read every word of every walked memory once, in id and address order."""
    bench = await start(dut, random.Random(1))
    order = walk_order()
    cycles_per_pass = None
    while len(bench.scrub_posts()) < 2 * len(order) + 5:
        await bench.step()
        if cycles_per_pass is None and int(dut.scrub_csr_passes.value) == 1:
            cycles_per_pass = bench.cycle
    reads = [(req["mem"], req["addr"]) for _, req in bench.scrub_posts(write=0)]
    assert reads[:2 * len(order)] == order + order
    assert reads[2 * len(order):] == order[:len(reads) - 2 * len(order)]
    for _, req in bench.scrub_posts():
        assert req["requester"] == REQ_SCRUB and not req["raw"] and not req["flip"]
    assert not bench.scrub_posts(write=1), "clean words are never written"
    assert int(dut.scrub_csr_passes.value) == 2
    dut._log.info("one pass of %d words took %d cycles at interval 0", len(order),
                  cycles_per_pass)

    # SCRUB_POSITION names the word after the last one finished
    dut.csr_scrub_enable.value = 0
    await bench.run(20)
    reads = bench.scrub_posts(write=0)
    assert int(dut.scrub_csr_position.value) == position(*order[len(reads) % len(order)])


@cocotb.test()
async def rate_and_enable(dut):
    """Reads are at least SCRUB_INTERVAL cycles apart, and exactly that with a fast fabric."""
    bench = await start(dut, random.Random(2), interval=37)
    await bench.run(37 * 30)
    starts = [cycle for cycle, _ in bench.scrub_posts(write=0)]
    gaps = [b - a for a, b in zip(starts, starts[1:])]
    assert len(gaps) >= 25 and all(gap == 37 for gap in gaps), gaps

    dut.csr_scrub_interval.value = 5
    await bench.run(200)
    starts = [cycle for cycle, _ in bench.scrub_posts(write=0)]
    gaps = [b - a for a, b in zip(starts, starts[1:])][-20:]
    assert all(gap >= 5 for gap in gaps) and gaps.count(5) >= 15, gaps

    # no read is posted while the scrubber is disabled, and the walk goes on where it stopped
    dut.csr_scrub_enable.value = 0
    await bench.run(20)
    count = len(bench.scrub_posts())
    held = int(dut.scrub_csr_position.value)
    await bench.run(300)
    assert len(bench.scrub_posts()) == count
    assert int(dut.scrub_csr_position.value) == held
    dut.csr_scrub_enable.value = 1
    await bench.run(20)
    _, req = bench.scrub_posts()[count]
    assert position(req["mem"], req["addr"]) == held

    # nothing is posted while a command runs, the queue holds an access or another
    # requester offers
    for attribute in ("cmd_busy", "queue_busy", "other_valid"):
        setattr(bench, attribute, 1)
        await bench.run(10)
        count = len(bench.scrub_posts())
        await bench.run(200)
        assert len(bench.scrub_posts()) == count, attribute
        setattr(bench, attribute, 0)
        await bench.run(20)
        assert len(bench.scrub_posts()) > count, attribute


@cocotb.test()
async def write_back_corrected_only(dut):
    """Corrected words of SECDED memories are written back with their corrected data;
    uncorrectable words, counters and the long-prefix array are only read."""
    rng = random.Random(3)
    bench = await start(dut, rng)
    expected = {}
    for mem, addr in walk_order():
        word = bench.word(mem, addr)
        kind = rng.random()
        if kind < 0.15:
            word.flip(rng.randrange(word.width + secded.check_bits(word.width)))
            if mem not in NO_WRITE_BACK:
                expected[(mem, addr)] = word.data
        elif kind < 0.25:
            bits = rng.sample(range(word.width + secded.check_bits(word.width)), 2)
            for bit in bits:
                word.flip(bit)
    while int(dut.scrub_csr_passes.value) < 1:
        await bench.step()
    await bench.run(10)
    writes = {(req["mem"], req["addr"]): req["wdata"] for _, req in bench.scrub_posts(write=1)}
    assert set(writes) == set(expected)
    for key, data in expected.items():
        assert writes[key] == data, key

    # every write follows its own read, with nothing posted in between
    posts = bench.scrub_posts()
    for index, (_, req) in enumerate(posts):
        if req["write"]:
            previous = posts[index - 1][1]
            assert not previous["write"] and (previous["mem"], previous["addr"]) == \
                (req["mem"], req["addr"])

    # the scrubbed words read clean on the next pass
    count = len(writes)
    while int(dut.scrub_csr_passes.value) < 2:
        await bench.step()
    assert len(bench.scrub_posts(write=1)) == count
    for key in expected:
        word = bench.words[key]
        assert word.read()[2:] == (0, 0)


@cocotb.test()
async def drop_rule(dut):
    """A write-back is dropped when another requester posted after the read, also while it
    waits for a command to end; without such a post it goes out once the command ends."""
    rng = random.Random(4)
    bench = await start(dut, rng, delay=6)
    corrected = set()
    for mem, addr in walk_order():
        if mem in NO_WRITE_BACK:
            continue
        word = bench.word(mem, addr)
        if rng.random() < 0.3:
            word.flip(rng.randrange(word.width))
            corrected.add((mem, addr))
    raced = set()
    waited = set()
    plan = {}  # cycle -> list of actions
    reads_seen = 0
    while int(dut.scrub_csr_passes.value) < 1:
        for action in plan.pop(bench.cycle, []):
            if action == "post":
                bench.other_post_next = True
            else:
                bench.cmd_busy = int(action == "busy")
        await bench.step()
        reads = bench.scrub_posts(write=0)
        if len(reads) > reads_seen:
            reads_seen = len(reads)
            cycle, req = reads[-1]
            key = (req["mem"], req["addr"])
            if key not in corrected:
                continue
            choice = rng.random()
            now = bench.cycle
            if choice < 0.3:
                # another requester posts while the read waits
                raced.add(key)
                plan.setdefault(now, []).append("post")
            elif choice < 0.5:
                # a command runs past the read and posts while the write-back waits
                raced.add(key)
                plan.setdefault(now, []).append("busy")
                plan.setdefault(now + 9, []).append("post")
                plan.setdefault(now + 14, []).append("idle")
            elif choice < 0.7:
                # a command that posts nothing holds the write-back back
                waited.add(key)
                plan.setdefault(now, []).append("busy")
                plan.setdefault(now + 14, []).append("idle")
    await bench.run(30)
    writes = {(req["mem"], req["addr"]) for _, req in bench.scrub_posts(write=1)}
    assert raced and waited and writes == corrected - raced, (sorted(raced), sorted(writes))

    # every write-back had no other post between its read and itself, and none while busy
    posts = bench.posts
    for index, (cycle, requester, req) in enumerate(posts):
        if requester == REQ_SCRUB and req["write"]:
            read_cycle = posts[index - 1][0]
            assert not [other for other in bench.other_posts if read_cycle < other <= cycle]

    # the next pass, undisturbed, writes back the dropped words
    while int(dut.scrub_csr_passes.value) < 2:
        await bench.step()
    writes = [(req["mem"], req["addr"]) for _, req in bench.scrub_posts(write=1)]
    assert set(writes[len(corrected - raced):]) == raced


@cocotb.test()
async def starvation_timer(dut):
    """Without bubbles a waiting access makes no progress; a nonzero SCRUB_TIMER forces one
    bubble per access, T + 1 cycles after the access was posted."""
    bench = await start(dut, random.Random(5), delay=40)
    bench.starve = True
    await bench.run(600)
    assert len(bench.scrub_posts()) == 1 and not bench.forces
    assert bench.request_cycles >= 590
    assert int(dut.scrub_csr_position.value) == position(WALK_MEMS[0], 0)

    # a timer of 25: the access already waiting gets its bubble at once
    dut.csr_scrub_timer.value = 25
    await bench.run(3)
    assert len(bench.forces) == 1
    await bench.run(400)
    reads = bench.scrub_posts(write=0)
    assert len(reads) >= 5
    for cycle, _ in reads[1:]:
        if cycle + 25 + 1 >= bench.cycle:
            continue
        forced = [force for force in bench.forces if force > cycle]
        assert forced and forced[0] == cycle + 25 + 1, (cycle, bench.forces)
    # one forced bubble per access
    assert len(bench.forces) == len(reads) or len(bench.forces) == len(reads) - 1

    # an access performed before the timer runs out forces nothing
    bench.starve = False
    bench.delay = 3
    count = len(bench.forces)
    await bench.run(300)
    assert len(bench.forces) <= count + 1


@cocotb.test()
async def reset_mid_scrub(dut):
    """A reset in the middle of a read and of a write-back returns the walk to its start."""
    rng = random.Random(6)
    bench = await start(dut, rng, delay=20)
    for addr in range(40):
        bench.word(WALK_MEMS[0], addr).flip(3)
    await bench.run(57)
    assert int(dut.scrub_intake_request.value) or bench.scrub_posts(write=1)
    for _ in range(2):
        await FallingEdge(dut.clk)
        dut.rst_n.value = 0
        dut.fabric_init_done.value = 0
        bench.events.clear()
        await RisingEdge(dut.clk)
        assert int(dut.scrub_fabric_req_valid.value) == 0
        assert int(dut.scrub_intake_request.value) == 0
        await RisingEdge(dut.clk)
        assert int(dut.scrub_csr_position.value) == position(WALK_MEMS[0], 0)
        assert int(dut.scrub_csr_passes.value) == 0
        dut.rst_n.value = 1
        dut.fabric_init_done.value = 1
        count = len(bench.scrub_posts())
        # the first cycle after reset and init may already post the first read
        await bench.step()
        _, req = bench.scrub_posts()[count]
        assert (req["mem"], req["addr"]) == (WALK_MEMS[0], 0) and not req["write"]
        await bench.run(rng.randrange(25, 45))


# ---------------------------------------------------------------------------
# MEM_INJECT
# ---------------------------------------------------------------------------
async def inject(bench, payload, tag=0x5A5A):
    count = len(bench.done)
    bench.inject_cmd = CMD.pack(opcode=OP_MEM_INJECT, tag=tag, beats=1, payload=payload)
    for _ in range(200):
        await bench.step()
        if len(bench.done) > count:
            return bench.done[-1]
    raise AssertionError("MEM_INJECT did not complete")


def expected_masks(width, bits):
    data_mask = 0
    check_mask = 0
    for bit in bits:
        if bit < width:
            data_mask |= 1 << bit
        else:
            check_mask |= 1 << (bit - width)
    return data_mask, check_mask


@cocotb.test()
async def inject_bit_positions(dut):
    """Table memories get a raw read and a raw committing write of the flipped codeword;
    counters one flip access. Bit i below the width is data bit i, above it check bit."""
    rng = random.Random(7)
    bench = await start(dut, rng, enable=0)
    mems = sorted(SMALL_MEMS)
    for trial in range(120):
        mem = mems[trial % len(mems)]
        mem_depth, width = SMALL_MEMS[mem]
        code = width + secded.check_bits(width)
        addr = rng.choice([0, mem_depth - 1, rng.randrange(mem_depth)])
        two = rng.random() < 0.5
        bits = rng.sample(range(code), 2) if two else [rng.randrange(code)]
        if trial < 4:
            bits = [[0], [width - 1], [width], [code - 1]][trial]
            two = False
        word = bench.word(mem, addr)
        before = (word.stored, word.check)
        first = len(bench.posts)
        _, status, data = await inject(bench, inject_payload(mem, addr, bits[0],
                                                             bits[1] if two else 0, int(two)))
        assert status == ST_OK
        posts = [req for _, requester, req in bench.posts[first:] if requester == REQ_INJECT]
        data_mask, check_mask = expected_masks(width, bits)
        if mem in COUNTER_MEMS:
            assert len(posts) == 1
            flip = posts[0]
            assert flip["write"] and flip["flip"] and flip["commit"]
            assert (flip["mem"], flip["addr"]) == (mem, addr)
            assert (flip["wdata"], flip["wcheck"]) == (data_mask, check_mask)
            assert data == 0
        else:
            assert len(posts) == 2
            read, write = posts
            assert not read["write"] and read["raw"] and (read["mem"], read["addr"]) == (mem, addr)
            assert write["write"] and write["raw"] and write["commit"] and not write["flip"]
            assert (write["mem"], write["addr"]) == (mem, addr)
            assert write["wdata"] == before[0] ^ data_mask
            assert write["wcheck"] == before[1] ^ check_mask
            assert data == 0
            # the stored word now decodes as one or two errors more
            assert word.stored == before[0] ^ data_mask and word.check == before[1] ^ check_mask


@cocotb.test()
async def inject_checks(dut):
    """BAD_COMMAND for no depth, an address past the depth, a bit past the codeword and a
    repeated bit; nothing is posted for them."""
    bench = await start(dut, random.Random(8), enable=0)
    cases = []
    for mem in (44, 45, 50, 62, 63):
        cases.append(inject_payload(mem, 0, 0))
    for mem in (0, 11, 14, 23, 42):
        mem_depth, width = SMALL_MEMS[mem]
        code = width + secded.check_bits(width)
        cases.append(inject_payload(mem, mem_depth, 0))
        cases.append(inject_payload(mem, (1 << 24) - 1, 0))
        cases.append(inject_payload(mem, 0, code))
        cases.append(inject_payload(mem, 0, 1023))
        cases.append(inject_payload(mem, 0, 1, code, 1))
        cases.append(inject_payload(mem, 0, 5, 5, 1))
    for payload in cases:
        first = len(bench.posts)
        _, status, data = await inject(bench, payload)
        assert status == ST_BAD_COMMAND, hex(payload)
        assert data == 0
        assert len(bench.posts) == first
    # bit_b is ignored without two_bits, and the last check bit is a legal index
    mem_depth, width = SMALL_MEMS[12]
    code = width + secded.check_bits(width)
    _, status, _ = await inject(bench, inject_payload(12, mem_depth - 1, code - 1, 1023, 0))
    assert status == ST_OK


@cocotb.test()
async def inject_with_scrub_and_reset(dut):
    """An inject during a scrub walk makes the scrubber drop a pending write-back, a reset in
    the middle of an inject leaves nothing posted, and an inject right after reset runs."""
    rng = random.Random(9)
    bench = await start(dut, rng, delay=5)
    for addr in range(depth(WALK_MEMS[0])):
        bench.word(WALK_MEMS[0], addr).flip(1)
    await bench.run(30)
    for _ in range(6):
        await inject(bench, inject_payload(12, rng.randrange(1024), rng.randrange(39)))
        await bench.run(rng.randrange(3))
    posts = bench.posts
    for index, (cycle, requester, req) in enumerate(posts):
        if requester == REQ_SCRUB and req["write"]:
            assert posts[index - 1][1] == REQ_SCRUB and not posts[index - 1][2]["write"]

    # reset while the inject waits for its read
    bench.delay = 30
    dut.csr_scrub_enable.value = 0
    await bench.run(40)
    bench.inject_cmd = CMD.pack(opcode=OP_MEM_INJECT, tag=1, beats=1,
                                payload=inject_payload(13, 3, 2))
    await bench.run(8)
    assert [p for p in bench.posts[-2:] if p[1] == REQ_INJECT]
    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    bench.events.clear()
    await RisingEdge(dut.clk)
    await RisingEdge(dut.clk)
    assert int(dut.inject_fabric_req_valid.value) == 0
    assert int(dut.inject_host_done.value) == 0
    dut.rst_n.value = 1
    bench.delay = 2
    count = len(bench.done)
    _, status, _ = await inject(bench, inject_payload(13, 4, 7))
    assert status == ST_OK and len(bench.done) == count + 1


TESTCASES = ["walk_order_and_wrap", "rate_and_enable", "write_back_corrected_only", "drop_rule",
             "starvation_timer", "reset_mid_scrub", "inject_bit_positions", "inject_checks",
             "inject_with_scrub_and_reset"]


@pytest.mark.parametrize("testcase", TESTCASES)
def test_scrub(testcase):
    sources = (package() + [REPO / "rtl/scrub/uaru_scrub.sv", REPO / "rtl/scrub/uaru_mem_inject.sv",
                            REPO / "rtl/sva/uaru_scrub_sva.sv",
                            REPO / "rtl/sva/uaru_mem_inject_sva.sv",
                            REPO / "dv/unit/scrub/tb_scrub.sv"])
    run_unit("scrub", "tb_scrub", sources, "test_scrub", REPO / "dv/unit/scrub", seed=11,
             defines={"UARU_SIZE_SMALL": 1}, testcase=testcase)
