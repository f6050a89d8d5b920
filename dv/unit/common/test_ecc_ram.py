"""uaru_ecc_ram against a cycle model: lookup address and perform decision one stage ahead of
the access, done one cycle after the access, no decision until the next head can have arrived,
responses two cycles after the access, raw access, lookup reads, ECC events and init."""

import random

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, Timer

import secded_ref as ref
from packing import (ECC_EVENT, ECC_SRC_LOOKUP, ECC_SRC_MAINT, ECC_SRC_SCRUB, INIT_BUS,
                     MAINT_DONE, MAINT_HEAD, MAINT_REQ, MAINT_RSP, REQ_HOST, REQ_ROUTE,
                     REQ_SCRUB, SLOT, seq_ge)
from unit_build import REPO, filelist, macro_models, package, run_unit

DEPTH = 300
WIDTH = 72
MEM_ID = 11  # MEM_ROUTE_RESULT
CHECK_W = ref.hamming_bits(WIDTH) + 1
HEAD_DELAY = 1  # the head copy register in front of the memory


class Model:
    def __init__(self):
        self.words = {}  # addr -> (data, check)
        self.pending = []  # (cycle due, kind, payload)

    def read(self, addr):
        return self.words.get(addr, (0, 0))


class Bench:
    """Each step drives the slot one stage before the access stage, the lookup of the slot
    now at the access stage, the head and the init bus."""

    def __init__(self, dut):
        self.dut = dut
        self.model = Model()
        self.cycle = 0
        self.seq = 1
        self.key_num = 0
        self.performed = 0
        self.lookups = 0
        self.events = 0
        self.responses = 0
        self.masked = 0
        self.access = None  # head decided in the previous cycle
        self.settle = [None] * (HEAD_DELAY + 1)  # done slots, newest first
        self.lookup_s0 = None  # lookup presented with the slot now at the access stage

    def idle_inputs(self):
        dut = self.dut
        dut.slot_sm1.value = 0
        dut.lookup_ram_rd_en_sm1.value = 0
        dut.lookup_ram_addr_sm1.value = 0
        dut.fabric_ram_head.value = 0
        dut.fabric_ram_init.value = 0

    def clear_state(self):
        self.model.pending = []
        self.access = None
        self.settle = [None] * (HEAD_DELAY + 1)
        self.lookup_s0 = None

    async def step(self, slot, lookup_addr=None, head=None, init_addr=None):
        """Drive one cycle and check every output against the model. lookup_addr is the
        lookup of the slot entering stage sm1, which must be a key."""
        dut = self.dut
        assert lookup_addr is None or (slot["valid"] and slot["key"]), "lookup without a key"
        await FallingEdge(dut.clk)
        dut.slot_sm1.value = SLOT.pack(**slot)
        dut.lookup_ram_rd_en_sm1.value = int(lookup_addr is not None)
        dut.lookup_ram_addr_sm1.value = lookup_addr or 0
        dut.fabric_ram_head.value = MAINT_HEAD.pack(**head) if head else 0
        dut.fabric_ram_init.value = (INIT_BUS.pack(active=1, addr=init_addr)
                                     if init_addr is not None else 0)
        await Timer(1, unit="ns")

        # done of the access one cycle ago
        done_slot = self.settle[0]
        expected_done = (MAINT_DONE.pack(valid=1, seq=done_slot["seq"],
                                         key_num=done_slot["key_num"]) if done_slot else 0)
        done = int(dut.ram_fabric_done.value)
        assert done == expected_done, (self.cycle, MAINT_DONE.unpack(done),
                                       MAINT_DONE.unpack(expected_done))

        # decision for the next cycle, held off from the decision until the next head
        # can have arrived
        eligible = (head is not None and head["valid"] and init_addr is None
                    and MAINT_REQ.unpack(head["req"])["mem"] == MEM_ID
                    and slot["valid"] and not slot["key"]
                    and seq_ge(slot["seq"], head["min_seq"]))
        blocked = self.access is not None or any(item is not None for item in self.settle)
        decide = eligible and not blocked
        if eligible and blocked:
            self.masked += 1

        # model the access of this cycle, results due two cycles later
        model = self.model
        due = self.cycle + 2
        accessed = self.access
        if init_addr is not None:
            assert accessed is None
            if init_addr < DEPTH:
                model.words[init_addr] = (0, 0)
        elif accessed is not None:
            access_head, access_slot = accessed
            assert head is not None and head["req"] == access_head["req"], \
                "the head must not move between the decision and the access"
            req = MAINT_REQ.unpack(access_head["req"])
            in_range = req["addr"] < DEPTH
            if req["write"]:
                if in_range:
                    data = req["wdata"] & ((1 << WIDTH) - 1)
                    check = (req["wcheck"] & ((1 << CHECK_W) - 1) if req["raw"]
                             else ref.encode(data, WIDTH))
                    model.words[req["addr"]] = (data, check)
            else:
                data, check = model.read(req["addr"]) if in_range else (0, 0)
                model.pending.append((due, "maint", (req, data, check)))
        elif self.lookup_s0 is not None:
            data, check = model.read(self.lookup_s0)
            model.pending.append((due, "lookup", (self.lookup_s0, data, check)))

        self.settle = [accessed[1] if accessed else None] + self.settle[:-1]
        self.access = (head, slot) if decide else None
        if decide:
            self.performed += 1
        self.lookup_s0 = lookup_addr
        await RisingEdge(dut.clk)
        await Timer(1, unit="ns")
        self.cycle += 1
        self.check_outputs()

    def check_outputs(self):
        dut = self.dut
        due_now = [item for item in self.model.pending if item[0] == self.cycle]
        self.model.pending = [item for item in self.model.pending if item[0] > self.cycle]
        expected_rsp = 0
        expected_event = 0
        expected_err = 0
        for _, kind, payload in due_now:
            if kind == "lookup":
                addr, data, check = payload
                corrected, syndrome, corr, uncorr = ref.decode(data, check, WIDTH)
                if not uncorr:
                    assert int(dut.ram_lookup_data_s2.value) == corrected, (self.cycle, addr)
                expected_err = uncorr
                source = ECC_SRC_LOOKUP
                self.lookups += 1
            else:
                req, data, check = payload
                corrected, syndrome, corr, uncorr = ref.decode(data, check, WIDTH)
                expected_rsp = MAINT_RSP.pack(
                    valid=1, requester=req["requester"], mem=MEM_ID, addr=req["addr"],
                    err_corr=corr, err_uncorr=uncorr, syndrome=syndrome, rcheck=check,
                    rdata=data if req["raw"] else corrected)
                source = ECC_SRC_SCRUB if req["requester"] == REQ_SCRUB else ECC_SRC_MAINT
                addr = req["addr"]
                self.responses += 1
            if corr or uncorr:
                expected_event = ECC_EVENT.pack(valid=1, uncorr=uncorr, source=source,
                                                mem=MEM_ID, addr=addr, syndrome=syndrome)
                self.events += 1
        assert int(dut.ram_lookup_err_s2.value) == expected_err, self.cycle
        assert int(dut.ram_fabric_rsp.value) == expected_rsp, (
            self.cycle, MAINT_RSP.unpack(int(dut.ram_fabric_rsp.value)))
        assert int(dut.ram_fabric_ecc.value) == expected_event, (
            self.cycle, ECC_EVENT.unpack(int(dut.ram_fabric_ecc.value)))

    def key(self):
        slot = dict(valid=1, key=1, seq=0, key_num=self.key_num)
        self.key_num += 1
        return slot

    def bubble(self, seq=None):
        slot = dict(valid=1, key=0, seq=self.seq if seq is None else seq,
                    key_num=self.key_num)
        if seq is None:
            self.seq = (self.seq + 1) & 0xFFFF
        return slot


def head_of(min_seq, valid=1, **req):
    fields = dict(requester=REQ_ROUTE, mem=MEM_ID)
    fields.update(req)
    return dict(valid=valid, min_seq=min_seq, req=MAINT_REQ.pack(**fields))


async def reset_and_init(dut, bench):
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
    bench.idle_inputs()
    dut.rst_n.value = 0
    for _ in range(3):
        await RisingEdge(dut.clk)
    dut.rst_n.value = 1
    await Timer(1, unit="ns")
    for addr in range(DEPTH + 4):
        await bench.step(dict(valid=0, key=0, seq=0, key_num=0), init_addr=addr)


async def perform(bench, head, seq, lookup_addr=None):
    """A bubble that takes the head, the access cycle with the head still up, and two
    cycles without a head as the arbiter and the head copy leave them. lookup_addr is read
    by a key just ahead of the bubble, so its access falls in the decision cycle."""
    performed = bench.performed
    if lookup_addr is not None:
        await bench.step(bench.key(), lookup_addr=lookup_addr)
    await bench.step(bench.bubble(seq=seq), head=head)
    assert bench.performed == performed + 1
    await bench.step(bench.key(), head=head)
    await bench.step(bench.key())
    await bench.step(bench.key())


@cocotb.test()
async def ecc_ram_directed(dut):
    """Perform rule, raw access and error reporting, case by case."""
    bench = Bench(dut)
    await reset_and_init(dut, bench)
    step = bench.step

    # cleared words read as zero with no error
    await step(bench.key())
    for addr in (0, 1, DEPTH - 1):
        await step(bench.key(), lookup_addr=addr)

    # a write waits for a bubble no older than min_seq
    write = head_of(100, addr=7, write=1, wdata=0x123456789ABCDEF01)
    await step(bench.key(), head=write)
    await step(bench.bubble(seq=99), head=write)
    assert bench.performed == 0
    await step(bench.bubble(seq=100), head=write)
    assert bench.performed == 1
    # the head is still up in the access cycle, in the done cycle and in the cycle
    # before the next head reaches the copy, and is not performed again
    await step(bench.bubble(seq=101), head=write)
    await step(bench.bubble(seq=102), head=write)
    await step(bench.bubble(seq=103), head=write)
    assert bench.performed == 1 and bench.masked == 3
    # another memory's head and an invalid head are ignored
    await step(bench.bubble(seq=104), head=head_of(100, mem=12, write=1, addr=7))
    await step(bench.bubble(seq=105), head=head_of(100, valid=0, write=1, addr=7))
    assert bench.performed == 1
    await step(bench.key())
    await step(bench.key(), lookup_addr=7)
    await step(bench.key())
    await step(bench.key())

    # reads through the maintenance port, corrected and raw
    await perform(bench, head_of(100, requester=REQ_HOST, addr=7), 106)
    await perform(bench, head_of(100, requester=REQ_HOST, addr=7, raw=1), 107)
    await step(bench.key())

    # raw writes that plant single and double errors
    data = 0xFEDCBA9876543210AA
    check = ref.encode(data, WIDTH)
    await perform(bench, head_of(105, requester=REQ_HOST, addr=20, write=1, raw=1,
                                 wdata=data ^ (1 << 5), wcheck=check), 110)
    await perform(bench, head_of(105, requester=REQ_HOST, addr=21, write=1, raw=1,
                                 wdata=data ^ 3, wcheck=check), 111)
    await perform(bench, head_of(105, requester=REQ_HOST, addr=22, write=1, raw=1,
                                 wdata=data, wcheck=check ^ 1), 112)
    for addr in (20, 21, 22):
        await step(bench.key(), lookup_addr=addr)
    await perform(bench, head_of(105, requester=REQ_SCRUB, addr=21, raw=1), 113)
    await perform(bench, head_of(105, requester=REQ_SCRUB, addr=20), 114)
    await step(bench.key())

    # out-of-range accesses are performed without touching the array
    await perform(bench, head_of(115, addr=DEPTH + 5, write=1, wdata=5), 120)
    await perform(bench, head_of(115, addr=DEPTH + 5), 121, lookup_addr=DEPTH - 1)
    await step(bench.key())

    # a lookup in the decision cycle of a maintenance access
    await perform(bench, head_of(115, addr=8, write=1, wdata=99), 122, lookup_addr=8)
    await step(bench.key(), lookup_addr=8)

    # the seq compare wraps modulo 2**16
    await perform(bench, head_of(0xFFF0, addr=9, write=1, wdata=77), 3)
    await step(bench.key(), lookup_addr=9)
    await step(bench.key())
    await step(bench.key())
    assert bench.performed == 12, bench.performed
    assert bench.masked == 3, bench.masked
    assert bench.events == 5, bench.events
    assert bench.responses == 5, bench.responses


def random_head(bench, rng):
    """The head of a decided access stays up for its access cycle. Otherwise any head."""
    if bench.access is not None:
        return bench.access[0]
    write = rng.random() < 0.5
    raw = rng.random() < 0.3
    data = rng.getrandbits(WIDTH)
    check = ref.encode(data, WIDTH)
    if raw:
        for _ in range(rng.choice([0, 1, 1, 2])):
            position = rng.randrange(ref.code_length(WIDTH))
            data, check = ref.flip(data, check, WIDTH, position)
    return head_of(
        (bench.seq + rng.randrange(-6, 3)) & 0xFFFF,
        requester=rng.choice([REQ_HOST, REQ_ROUTE, REQ_SCRUB]),
        mem=MEM_ID if rng.random() < 0.8 else 12,
        addr=rng.randrange(DEPTH + 8) if rng.random() < 0.1 else rng.randrange(40),
        write=int(write), raw=int(raw), wdata=data, wcheck=check)


async def random_cycles(bench, rng, count, head_rate=0.7):
    for _ in range(count):
        slot = bench.key() if rng.random() < 0.5 else bench.bubble()
        lookup = rng.randrange(40) if slot["key"] and rng.random() < 0.7 else None
        head = None
        if bench.access is not None or rng.random() < head_rate:
            head = random_head(bench, rng)
        await bench.step(slot, lookup_addr=lookup, head=head)


@cocotb.test()
async def ecc_ram_random(dut):
    """Random keys, bubbles, heads and planted errors against the model."""
    rng = random.Random(5)
    bench = Bench(dut)
    await reset_and_init(dut, bench)
    await random_cycles(bench, rng, 4000)
    dut._log.info("performed %d masked %d lookups %d responses %d events %d", bench.performed,
                  bench.masked, bench.lookups, bench.responses, bench.events)
    assert bench.performed > 400 and bench.lookups > 500 and bench.events > 100
    assert bench.masked > 100


@cocotb.test()
async def ecc_ram_reset_mid_traffic(dut):
    """Reset drops reads in flight and keeps the array. The first cycle after reset
    already decides an access."""
    rng = random.Random(6)
    bench = Bench(dut)
    await reset_and_init(dut, bench)
    await random_cycles(bench, rng, 300)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    await Timer(100, unit="ps")
    assert int(dut.ram_fabric_done.value) == 0
    assert int(dut.ram_fabric_rsp.value) == 0
    assert int(dut.ram_fabric_ecc.value) == 0
    assert int(dut.ram_lookup_err_s2.value) == 0
    bench.clear_state()
    bench.idle_inputs()
    await RisingEdge(dut.clk)
    await RisingEdge(dut.clk)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    bench.cycle += 3
    performed = bench.performed
    slot = bench.bubble()
    head = head_of(slot["seq"], addr=3)
    await bench.step(slot, head=head)
    assert bench.performed == performed + 1
    await bench.step(bench.key(), head=head)
    await random_cycles(bench, rng, 300)
    await bench.step(bench.key())
    for addr in range(40):
        await bench.step(bench.key(), lookup_addr=addr)


@pytest.mark.parametrize("macros", [False, True], ids=["flops", "macros"])
def test_ecc_ram(macros):
    sources = package() + filelist("common") + filelist("sva_common") + [
        REPO / "dv/unit/common/tb_ecc_ram.sv"]
    defines = {}
    if macros:
        sources = macro_models() + sources
        defines["UARU_USE_MACROS"] = 1
    run_unit("ecc_ram_macros" if macros else "ecc_ram_flops", "tb_ecc_ram", sources,
             "test_ecc_ram", REPO / "dv/unit/common", seed=4, defines=defines)
