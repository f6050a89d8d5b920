"""uaru_stats against a counter model kept as stored codewords: increments every cycle on
random and repeated indexes, counter reads with and without clear, raw reads and writes,
flips, scrub reads, a poisoned word and counters that wrap, checked cycle by cycle."""

import random
import sys
from pathlib import Path

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, Timer

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "common"))

import secded_ref as ref  # noqa: E402
from packing import (ECC_EVENT, ECC_SRC_LOOKUP, ECC_SRC_MAINT, ECC_SRC_SCRUB,  # noqa: E402
                     INIT_BUS, MAINT_DONE, MAINT_HEAD, MAINT_REQ, MAINT_RSP, REQ_HOST,
                     REQ_INJECT, REQ_SCRUB, REQ_STATS, SLOT, Layout, seq_ge)
from unit_build import REPO, filelist, macro_models, package, run_unit  # noqa: E402

RESULT = Layout(("match_len", 8), ("flow_hash", 32), ("reserved_86", 2), ("rule_id", 14),
                ("qos", 4), ("acl_count", 1), ("acl_hit", 1), ("punt", 1), ("drop", 1),
                ("rewrite_idx", 16), ("egress_port", 8), ("next_hop", 16),
                ("reserved_23", 1), ("source", 3), ("status", 4), ("tag", 16))

WORD_W = 128
CHECK_W = ref.hamming_bits(WORD_W) + 1
MASK64 = (1 << 64) - 1
MEM_RULE, MEM_NH, MEM_NEXT_HOP = 42, 43, 12
DEPTH = {MEM_RULE: 256, MEM_NH: 1024}  # small build
POISON = (0, 0x003)  # data, check
FORWARD, NO_ROUTE, DENY = 0, 1, 2
DONE_DELAY, ECC_DELAY, RSP_DELAY = 1, 5, 7
WINDOW = 6  # accesses in flight whose write the array does not show yet


def word(packets, nbytes):
    return ((nbytes & MASK64) << 64) | (packets & MASK64)


def split(value):
    return value & MASK64, value >> 64


class CounterModel:
    """Stored codeword of every counter word, updated in slot order."""

    def __init__(self):
        self.words = {MEM_RULE: {}, MEM_NH: {}}
        self.increments = 0

    def stored(self, mem, index):
        return self.words[mem].get(index, (0, 0))

    def increment(self, mem, index, length):
        """Returns the error event the read of the word gives, or None."""
        data, check = self.stored(mem, index)
        value, syndrome, corr, uncorr = ref.decode(data, check, WORD_W)
        if uncorr:
            self.words[mem][index] = POISON
        else:
            packets, nbytes = split(value)
            value = word(packets + 1, nbytes + length)
            self.words[mem][index] = (value, ref.encode(value, WORD_W))
        self.increments += 1
        if corr or uncorr:
            return dict(valid=1, uncorr=uncorr, source=ECC_SRC_LOOKUP, mem=mem, addr=index,
                        syndrome=syndrome)
        return None

    def access(self, req):
        """One maintenance access. Returns (response or None, event or None)."""
        mem, addr = req["mem"], req["addr"]
        in_range = addr < DEPTH[mem]
        data, check = self.stored(mem, addr) if in_range else (0, 0)
        value, syndrome, corr, uncorr = ref.decode(data, check, WORD_W)
        is_read = not req["write"] and not req["flip"]
        if in_range:
            if req["flip"]:
                self.words[mem][addr] = (data ^ req["wdata"], check ^ req["wcheck"])
            elif req["write"] and req["raw"]:
                self.words[mem][addr] = (req["wdata"], req["wcheck"])
            elif req["write"]:
                self.words[mem][addr] = (req["wdata"], ref.encode(req["wdata"], WORD_W))
            elif req["raw"]:
                pass
            elif req["clear"]:
                self.words[mem][addr] = (0, 0)
            elif req["requester"] == REQ_SCRUB:
                self.words[mem][addr] = POISON if uncorr else (value, ref.encode(value, WORD_W))
        if not is_read:
            return None, None
        rsp = dict(valid=1, requester=req["requester"], mem=mem, addr=addr, err_corr=corr,
                   err_uncorr=uncorr, syndrome=syndrome, rcheck=check,
                   rdata=data if req["raw"] else value)
        event = None
        if corr or uncorr:
            source = ECC_SRC_SCRUB if req["requester"] == REQ_SCRUB else ECC_SRC_MAINT
            event = dict(valid=1, uncorr=uncorr, source=source, mem=mem, addr=addr,
                         syndrome=syndrome)
        return rsp, event


class Bench:
    def __init__(self, dut, rng):
        self.dut = dut
        self.rng = rng
        self.model = CounterModel()
        self.cycle = 0
        self.seq = 1
        self.key_num = 0
        self.min_seq = 0
        self.head = None  # request dict while a head is up
        self.head_hit_cycle = None
        self.last_hit = {MEM_RULE: False, MEM_NH: False}
        self.due = []  # (cycle, port, packed value)
        self.responses = []  # (req, rsp) as returned
        self.performed = 0
        self.events = 0

    def idle(self):
        dut = self.dut
        dut.nexthop_output_valid_s53.value = 0
        dut.nexthop_output_result_s53.value = 0
        dut.nexthop_fabric_slot_s53.value = 0
        dut.nexthop_stats_pkt_len_s53.value = 0
        dut.fabric_ram_head.value = 0
        dut.fabric_ram_init.value = 0

    def post(self, **fields):
        """Put a maintenance request at the head of the queue."""
        req = dict(requester=REQ_STATS, mem=MEM_NH, addr=0, write=0, raw=0, commit=0, clear=0,
                   flip=0, wcheck=0, wdata=0)
        req.update(fields)
        self.head = req

    async def step(self, key=None, bubble=False, init_addr=None):
        """One cycle. key is (result fields, length) for a key slot."""
        dut = self.dut
        await FallingEdge(dut.clk)
        slot = dict(valid=0, key=0, seq=0, key_num=self.key_num)
        if key is not None:
            slot = dict(valid=1, key=1, seq=0, key_num=self.key_num)
            self.key_num += 1
        elif bubble:
            slot = dict(valid=1, key=0, seq=self.seq, key_num=self.key_num)
            self.seq = (self.seq + 1) & 0xFFFF
        result, length = key if key is not None else ({}, 0)
        dut.nexthop_output_valid_s53.value = int(key is not None)
        dut.nexthop_output_result_s53.value = RESULT.pack(**result)
        dut.nexthop_fabric_slot_s53.value = SLOT.pack(**slot)
        dut.nexthop_stats_pkt_len_s53.value = length
        head = self.head
        dut.fabric_ram_head.value = (MAINT_HEAD.pack(valid=1, min_seq=self.min_seq,
                                                     req=MAINT_REQ.pack(**head))
                                     if head else 0)
        dut.fabric_ram_init.value = (INIT_BUS.pack(active=1, addr=init_addr)
                                     if init_addr is not None else 0)

        # model this cycle's slot
        model = self.model
        hits = {MEM_RULE: False, MEM_NH: False}
        if init_addr is not None:
            for mem in (MEM_RULE, MEM_NH):
                model.words[mem].pop(init_addr, None)
        elif key is not None:
            if result.get("acl_hit") and result.get("acl_count"):
                index = result["rule_id"] % DEPTH[MEM_RULE]
                event = model.increment(MEM_RULE, index, length)
                if event:
                    self.due.append((self.cycle + ECC_DELAY, "rule_ecc", ECC_EVENT.pack(**event)))
            if result.get("status", FORWARD) == FORWARD:
                index = result.get("next_hop", 0) % DEPTH[MEM_NH]
                event = model.increment(MEM_NH, index, length)
                if event:
                    self.due.append((self.cycle + ECC_DELAY, "nh_ecc", ECC_EVENT.pack(**event)))
        elif bubble and head and head["mem"] in DEPTH and seq_ge(slot["seq"], self.min_seq):
            mem = head["mem"]
            if not self.last_hit[mem]:
                hits[mem] = True
                self.performed += 1
                rsp, event = model.access(head)
                self.due.append((self.cycle + DONE_DELAY, "done",
                                 MAINT_DONE.pack(valid=1, seq=slot["seq"],
                                                 key_num=slot["key_num"])))
                if rsp:
                    self.due.append((self.cycle + RSP_DELAY, "rsp", MAINT_RSP.pack(**rsp)))
                    self.responses.append((dict(head), rsp))
                if event:
                    port = "rule_ecc" if mem == MEM_RULE else "nh_ecc"
                    self.due.append((self.cycle + ECC_DELAY, port, ECC_EVENT.pack(**event)))
        self.last_hit = hits

        await RisingEdge(dut.clk)
        self.cycle += 1
        await Timer(1, unit="ns")
        self.check()

        # the arbiter takes the head down after the registered done
        if any(hits.values()):
            self.head_hit_cycle = self.cycle
            self.min_seq = slot["seq"]
        elif self.head_hit_cycle is not None and self.cycle == self.head_hit_cycle + 1:
            self.head = None
            self.head_hit_cycle = None

    def check(self):
        dut = self.dut
        expected = dict(done=0, rsp=0, rule_ecc=0, nh_ecc=0)
        for cycle, port, value in self.due:
            if cycle == self.cycle:
                assert expected[port] == 0, (self.cycle, port)
                expected[port] = value
        self.due = [item for item in self.due if item[0] > self.cycle]
        got = dict(done=int(dut.stats_fabric_done.value), rsp=int(dut.stats_fabric_rsp.value),
                   rule_ecc=int(dut.stats_rule_ecc.value), nh_ecc=int(dut.stats_nh_ecc.value))
        layouts = dict(done=MAINT_DONE, rsp=MAINT_RSP, rule_ecc=ECC_EVENT, nh_ecc=ECC_EVENT)
        for port, value in expected.items():
            if port.endswith("ecc") and value:
                self.events += 1
            assert got[port] == value, (self.cycle, port, layouts[port].unpack(got[port]),
                                        layouts[port].unpack(value))

    async def drain(self, cycles=12):
        while self.head is not None:
            await self.step(bubble=True)
        for _ in range(cycles):
            await self.step()

    async def maint(self, **fields):
        """Post one request and give it a bubble."""
        self.post(**fields)
        while self.head is not None:
            await self.step(bubble=True)

    def nh_key(self, index, length, status=FORWARD, rule=None):
        result = dict(status=status, next_hop=index)
        if rule is not None:
            result.update(acl_hit=1, acl_count=1, rule_id=rule)
        return result, length


async def start(dut, rng, clock=True):
    bench = Bench(dut, rng)
    if clock:
        cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
    bench.idle()
    dut.rst_n.value = 0
    for _ in range(3):
        await RisingEdge(dut.clk)
    dut.rst_n.value = 1
    await Timer(1, unit="ns")
    for addr in range(max(DEPTH.values())):
        await bench.step(init_addr=addr)
    await bench.step()
    return bench


def value_of(rsp):
    return split(rsp["rdata"])


@cocotb.test()
async def same_index_every_cycle(dut):
    """One next-hop counter hit by every key, read and cleared between keys."""
    rng = random.Random(11)
    bench = await start(dut, rng)
    total_packets = total_bytes = 0
    read_packets = read_bytes = 0
    for round_index in range(20):
        for _ in range(rng.randrange(1, 40)):
            length = rng.randrange(64, 9001)
            total_packets += 1
            total_bytes += length
            await bench.step(key=bench.nh_key(7, length, rule=5))
        bench.post(mem=MEM_NH, addr=7, clear=round_index % 3 == 0)
        while bench.head is not None:
            length = rng.randrange(64, 9001)
            total_packets += 1
            total_bytes += length
            await bench.step(key=bench.nh_key(7, length, rule=5))
            await bench.step(bubble=True)
    await bench.drain()
    await bench.maint(mem=MEM_NH, addr=7, clear=1)
    await bench.maint(mem=MEM_RULE, addr=5)
    await bench.drain()
    # the reads with clear and the last read add up to every key
    for req, rsp in bench.responses:
        if req["mem"] == MEM_NH and req["clear"]:
            packets, nbytes = value_of(rsp)
            read_packets += packets
            read_bytes += nbytes
    assert (read_packets, read_bytes) == (total_packets, total_bytes)
    assert value_of(bench.responses[-1][1]) == (total_packets, total_bytes)
    assert bench.performed == 22


@cocotb.test()
async def random_traffic(dut):
    """Random keys every cycle on a few hot and many cold indexes, with every access kind."""
    rng = random.Random(23)
    bench = await start(dut, rng)
    hot = [0, 3, 4, 200]
    kinds = ["read", "clear", "raw_read", "scrub", "write", "raw_write", "flip1", "flip2",
             "other_mem", "out_of_range"]
    for _ in range(6000):
        if bench.head is None and rng.random() < 0.08:
            kind = rng.choice(kinds)
            mem = rng.choice([MEM_RULE, MEM_NH])
            addr = rng.choice(hot) if rng.random() < 0.8 else rng.randrange(DEPTH[mem])
            requester = rng.choice([REQ_STATS, REQ_HOST, REQ_SCRUB])
            fields = dict(mem=mem, addr=addr, requester=requester)
            if kind == "clear":
                fields.update(clear=1, requester=REQ_STATS)
            elif kind == "read":
                fields.update(requester=rng.choice([REQ_STATS, REQ_HOST]))
            elif kind == "raw_read":
                fields.update(raw=1, requester=REQ_HOST)
            elif kind == "scrub":
                fields.update(requester=REQ_SCRUB)
            elif kind == "write":
                value = word(rng.choice([MASK64 - rng.randrange(3), (1 << 32) - 1,
                                         rng.getrandbits(64)]),
                             rng.choice([MASK64 - rng.randrange(9000), (1 << 32) - 100,
                                         rng.getrandbits(64)]))
                fields.update(write=1, commit=1, wdata=value, requester=REQ_HOST)
            elif kind == "raw_write":
                value = rng.getrandbits(64)
                check = ref.encode(value, WORD_W) ^ (1 << rng.randrange(CHECK_W))
                fields.update(write=1, raw=1, wdata=value, wcheck=check, requester=REQ_HOST)
            elif kind in ("flip1", "flip2"):
                bits = rng.sample(range(WORD_W + CHECK_W), 1 if kind == "flip1" else 2)
                data = check = 0
                for bit in bits:
                    if bit < WORD_W:
                        data |= 1 << bit
                    else:
                        check |= 1 << (bit - WORD_W)
                fields.update(write=1, flip=1, wdata=data, wcheck=check,
                              requester=REQ_STATS)
            elif kind == "other_mem":
                fields.update(mem=MEM_NEXT_HOP, addr=0)
            else:
                fields.update(addr=DEPTH[mem] + rng.randrange(100))
            bench.post(**fields)
            if kind == "other_mem":
                for _ in range(3):
                    await bench.step(bubble=True)
                bench.head = None
                continue
        roll = rng.random()
        if roll < 0.12:
            await bench.step(bubble=True)
        elif roll < 0.15:
            await bench.step()
        else:
            index = rng.choice(hot) if rng.random() < 0.7 else rng.randrange(1 << 16)
            rule = rng.choice(hot) if rng.random() < 0.7 else rng.randrange(1 << 14)
            status = rng.choice([FORWARD] * 6 + [NO_ROUTE, DENY])
            result = dict(status=status, next_hop=index if status == FORWARD else 0)
            if rng.random() < 0.6:
                result.update(acl_hit=1, acl_count=int(rng.random() < 0.8), rule_id=rule)
            await bench.step(key=(result, rng.randrange(1 << 16)))
    await bench.drain()
    # every counter word agrees with the model at the end
    for mem in (MEM_RULE, MEM_NH):
        for index in hot:
            await bench.maint(mem=mem, addr=index, raw=1, requester=REQ_HOST)
    await bench.drain()
    assert bench.performed > 200
    assert bench.events > 20


@cocotb.test()
async def poisoned_word(dut):
    """A double-bit error becomes the poisoned codeword, stays poisoned under increments and
    reads as uncorrectable until a clear restores zero."""
    rng = random.Random(5)
    bench = await start(dut, rng)
    for _ in range(10):
        await bench.step(key=bench.nh_key(9, 100))
    await bench.maint(mem=MEM_NH, addr=9, write=1, flip=1, wdata=0b101, requester=REQ_STATS)
    for _ in range(6):
        await bench.step(key=bench.nh_key(9, 100))
    await bench.maint(mem=MEM_NH, addr=9, raw=1, requester=REQ_HOST)
    await bench.drain()
    rsp = bench.responses[-1][1]
    assert (rsp["rdata"], rsp["rcheck"]) == POISON and rsp["err_uncorr"]
    await bench.maint(mem=MEM_NH, addr=9)
    await bench.drain()
    assert bench.responses[-1][1]["err_uncorr"]
    await bench.maint(mem=MEM_NH, addr=9, clear=1)
    for _ in range(3):
        await bench.step(key=bench.nh_key(9, 64))
    await bench.maint(mem=MEM_NH, addr=9)
    await bench.drain()
    rsp = bench.responses[-1][1]
    assert not rsp["err_uncorr"] and value_of(rsp) == (3, 192)


@cocotb.test()
async def flip_then_increment(dut):
    """A MEM_INJECT flip of a counter word, then an increment of the same index at every
    distance inside the forwarding window and one past it, with the flip itself meeting an
    increment still in flight. One data bit, one check bit and two bits are flipped."""
    rng = random.Random(40)
    bench = await start(dut, rng)
    index, other = 11, 12
    patterns = {"data": (1 << 70, 0), "check": (0, 1 << 4), "double": ((1 << 3) | (1 << 90), 0)}
    cases = 0
    for before in (None, 1, 4):
        for distance in range(1, WINDOW + 2):
            for name, (data, check) in patterns.items():
                start_value = word(rng.getrandbits(40), rng.getrandbits(50))
                await bench.maint(mem=MEM_NH, addr=index, write=1, wdata=start_value,
                                  requester=REQ_HOST)
                for _ in range(WINDOW + 1):
                    await bench.step()
                bench.post(mem=MEM_NH, addr=index, write=1, flip=1, wdata=data, wcheck=check,
                           requester=REQ_INJECT)
                if before is not None:
                    await bench.step(key=bench.nh_key(index, 100))
                    for _ in range(before - 1):
                        await bench.step(key=bench.nh_key(other, 64))
                performed = bench.performed
                await bench.step(bubble=True)
                assert bench.performed == performed + 1, "flip not performed in its bubble"
                for _ in range(distance - 1):
                    await bench.step(key=bench.nh_key(other, 64))
                await bench.step(key=bench.nh_key(index, 1500))
                await bench.step(key=bench.nh_key(index, 40))
                await bench.drain()
                await bench.maint(mem=MEM_NH, addr=index)
                await bench.maint(mem=MEM_NH, addr=index, raw=1, requester=REQ_HOST)
                await bench.drain()
                # the read returns what the model holds, which the cycle check compared
                (_, read), (_, raw) = bench.responses[-2:]
                packets, nbytes = split(start_value)
                grown = 2 + (before is not None)
                if name == "double":
                    assert read["err_uncorr"] and (raw["rdata"], raw["rcheck"]) == POISON
                else:
                    assert not read["err_uncorr"] and not read["err_corr"]
                    assert value_of(read) == (packets + grown, nbytes + 1540 + 100 * (grown - 2))
                cases += 1
    assert cases == 3 * (WINDOW + 1) * len(patterns)
    assert bench.events >= cases


@cocotb.test()
async def reset_mid_traffic(dut):
    """Reset with increments and a read in flight, then init, then counting from zero."""
    rng = random.Random(8)
    bench = await start(dut, rng)
    bench.post(mem=MEM_RULE, addr=1, clear=1)
    for _ in range(30):
        await bench.step(key=bench.nh_key(2, 64, rule=1))
        await bench.step(bubble=True)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    await RisingEdge(dut.clk)
    fresh = await start(dut, rng, clock=False)
    for _ in range(4):
        await fresh.step(key=fresh.nh_key(2, 64, rule=1))
    await fresh.maint(mem=MEM_NH, addr=2)
    await fresh.maint(mem=MEM_RULE, addr=1)
    await fresh.drain()
    assert [value_of(rsp) for _, rsp in fresh.responses] == [(4, 256), (4, 256)]


@pytest.mark.parametrize("macros", [False, True], ids=["flops", "macros"])
def test_stats(macros):
    sources = (package() + filelist("common") + filelist("stats") + filelist("sva_common")
               + filelist("sva_stats") + [REPO / "dv/unit/stats/tb_stats.sv"])
    defines = {"UARU_SIZE_SMALL": 1}
    if macros:
        sources = macro_models() + sources
        defines["UARU_USE_MACROS"] = 1
    run_unit("stats_macros" if macros else "stats_flops", "tb_stats", sources, "test_stats",
             REPO / "dv/unit/stats", seed=17, defines=defines)
