"""cocotb tests of the host interface against emulated fabric and route engine."""

import logging
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge, SimTimeoutError, with_timeout
from cocotbext.axi import (AxiLiteBus, AxiLiteMaster, AxiStreamBus, AxiStreamFrame,
                           AxiStreamSink, AxiStreamSource)
from cocotbext.axi.constants import AxiResp

from host_env import (CMD_BEATS, LATENCY, MEM_BARRIER, MEM_DEPTH, MEM_ECMP_GROUP,
                      MEM_ECMP_MEMBER, MEM_UNUSED_ID, MEM_NEXT_HOP, MEM_ACL_VERSION,
                      MEM_ROUTE_RESULT, MEM_TRIE_L1, MEM_WIDTH, OP_ACL_NODE, OP_ACL_RULE,
                      OP_COUNTER_READ, OP_ECMP_GROUP, OP_ECMP_MEMBER, OP_MEM_INJECT, OP_MEM_READ,
                      OP_MEM_WRITE, OP_NH_WRITE, OP_ROUTE_ADD, OP_ROUTE_DEL, OP_ROUTE_MOD,
                      OP_SYNC, REQ_HOST, RESULT_FIFO_DEPTH, ROUTE_OPS, ST_BAD_COMMAND,
                      ST_NOT_FOUND, ST_OK, ST_UNSUPPORTED, UNSUPPORTED, Clocked, CplMonitor,
                      SMALL_BUILD, FabricEmulator, RouteEmulator, command_beats, mask,
                      mem_payload,
                      route_payload, table_payload)

# CSR MAP
CSR_ID, CSR_VERSION, CSR_CONTROL, CSR_STATUS = 0x000, 0x004, 0x008, 0x00C
CSR_INIT_PROGRESS, CSR_CONFIG, CSR_MOVE_LIMIT, CSR_BUCKET_BUDGET = 0x010, 0x014, 0x018, 0x01C
CSR_IRQ_STATUS, CSR_IRQ_ENABLE = 0x020, 0x024
CSR_KEYS_LO, CSR_KEYS_HI, CSR_RESULTS_LO, CSR_RESULTS_HI = 0x030, 0x034, 0x038, 0x03C
CSR_BUBBLES, CSR_COMMANDS, CSR_COMPLETIONS = 0x040, 0x044, 0x048
CSR_ECC_CORRECTED, CSR_ECC_UNCORRECTABLE = 0x050, 0x054
CSR_ERRLOG_STATUS, CSR_ERRLOG_ENTRY0, CSR_ERRLOG_ENTRY1, CSR_ERRLOG_POP = 0x060, 0x064, 0x068, 0x06C
CSR_ALLOC_FREE, CSR_PROFILE = 0x080, 0x100
NUM_ALLOCATOR, NUM_PROFILE = 11, 64

MAPPED = {CSR_ID, CSR_VERSION, CSR_CONTROL, CSR_STATUS, CSR_INIT_PROGRESS, CSR_CONFIG,
          CSR_MOVE_LIMIT, CSR_IRQ_STATUS, CSR_IRQ_ENABLE, CSR_KEYS_LO, CSR_KEYS_HI,
          CSR_RESULTS_LO, CSR_RESULTS_HI, CSR_BUBBLES, CSR_COMMANDS, CSR_COMPLETIONS,
          CSR_ECC_CORRECTED, CSR_ECC_UNCORRECTABLE, CSR_ERRLOG_STATUS, CSR_ERRLOG_ENTRY0,
          CSR_ERRLOG_ENTRY1, CSR_ERRLOG_POP}
MAPPED |= {CSR_BUCKET_BUDGET, 0x070, 0x074, 0x078, 0x07C, 0x0B0, 0x0B4, 0x0B8, 0x0BC, 0x0C0, 0x0C4}
MAPPED |= {CSR_ALLOC_FREE + 4 * i for i in range(NUM_ALLOCATOR)}
MAPPED |= {CSR_PROFILE + 4 * i for i in range(NUM_PROFILE)}


class Env:
    def __init__(self, dut, seed, **fabric_args):
        self.dut = dut
        self.rng = random.Random(seed)
        self.clock = Clocked(dut)
        self.fabric = FabricEmulator(dut, self.clock, self.rng, **fabric_args)
        self.route = RouteEmulator(dut, self.clock, self.fabric, self.rng)
        self.monitor = CplMonitor(dut, self.clock)
        self.cmd = AxiStreamSource(AxiStreamBus.from_prefix(dut, "s_cmd_axis"), dut.clk,
                                   dut.rst_n, reset_active_level=False)
        self.cpl = AxiStreamSink(AxiStreamBus.from_prefix(dut, "m_cpl_axis"), dut.clk,
                                 dut.rst_n, reset_active_level=False)
        self.axil = AxiLiteMaster(AxiLiteBus.from_prefix(dut, "s_csr_axil"), dut.clk,
                                  dut.rst_n, reset_active_level=False)
        self.sent = []      # commands as sent: dict(opcode, tag, payload, beats_field, nbeats)
        for driver in (self.cmd, self.cpl, self.axil.write_if, self.axil.read_if):
            driver.log.setLevel(logging.WARNING)

    async def start(self, init_done=True):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
        dut.rst_n.value = 0
        dut.fabric_init_done.value = 0
        dut.fabric_csr_init_progress.value = 0
        dut.route_csr_alloc_free_flat.value = 0
        for name in ("intake_csr_key_accepted", "intake_csr_bubble_forced",
                     "output_csr_result_sent", "fabric_csr_irq_corrected",
                     "fabric_csr_irq_uncorrectable", "fabric_csr_irq_overflow"):
            getattr(dut, name).value = 0
        for name in ("fabric_csr_errlog_entry", "fabric_csr_errlog_status",
                     "fabric_csr_ecc_corrected", "fabric_csr_ecc_uncorrectable"):
            getattr(dut, name).value = 0
        cocotb.start_soon(self.clock.run())
        cocotb.start_soon(self.fabric.run())
        cocotb.start_soon(self.route.run())
        cocotb.start_soon(self.monitor.run())
        await ClockCycles(dut.clk, 5)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        if init_done:
            await ClockCycles(dut.clk, 3)
            await FallingEdge(dut.clk)
            dut.fabric_init_done.value = 1
            await ClockCycles(dut.clk, 2)

    async def send(self, opcode, tag, payload=0, beats_field=None, nbeats=None):
        words = command_beats(opcode, tag, payload, beats_field, nbeats)
        payload &= mask(96 + 128 * (len(words) - 1))
        self.sent.append(dict(opcode=opcode, tag=tag, payload=payload,
                              beats_field=CMD_BEATS.get(opcode, 1) if beats_field is None
                              else beats_field, nbeats=len(words)))
        data = b"".join(w.to_bytes(16, "little") for w in words)
        await self.cmd.send(AxiStreamFrame(data))

    async def wait_completions(self, count, timeout_us=200):
        async def waiter():
            while len(self.monitor.completions) < count:
                await RisingEdge(self.dut.clk)
        try:
            await with_timeout(waiter(), timeout_us, "us")
        except SimTimeoutError:
            got = [(c["tag"], c["status"]) for c in self.monitor.completions]
            raise AssertionError(
                f"{len(got)} of {count} completions after {timeout_us} us: {got}; "
                f"host requests {len(self.fabric.host_requests)}, "
                f"queued {len(self.fabric.queue)}, retired {self.fabric.retired_seq}")

    async def read(self, addr):
        result = await self.axil.read(addr, 4)
        return int.from_bytes(result.data, "little"), result.resp

    async def write(self, addr, value, strb=0xF):
        """Write the strobed bytes, one transfer per run of adjacent lanes."""
        data = value.to_bytes(4, "little")
        resp = None
        lane = 0
        while lane < 4:
            if not (strb >> lane) & 1:
                lane += 1
                continue
            end = lane
            while end < 4 and (strb >> end) & 1:
                end += 1
            result = await self.axil.write(addr + lane, data[lane:end])
            resp = result.resp
            lane = end
        return resp

    def expected(self):
        """Expected completions and host requests from the specification."""
        host_performed = [p for p in self.fabric.performed if p["owner"] == "host"]
        host_index = 0
        route_index = 0
        cpls, requests = [], []
        for cmd in self.sent:
            opcode, tag, payload = cmd["opcode"], cmd["tag"], cmd["payload"]
            exp = dict(opcode=opcode, tag=tag, status=ST_OK, beats=1, data=0, commit_point=0,
                       wait_seq=None, data_beats=[])
            known = opcode in CMD_BEATS
            if (not known or cmd["beats_field"] != CMD_BEATS[opcode]
                    or cmd["nbeats"] != CMD_BEATS[opcode]):
                exp["status"] = ST_BAD_COMMAND
                cpls.append(exp)
                continue
            if opcode in UNSUPPORTED:
                exp["status"] = ST_UNSUPPORTED
                cpls.append(exp)
                continue
            if opcode in ROUTE_OPS:
                status = self.route.plan[route_index][0] if route_index < len(self.route.plan) \
                    else ST_OK
                accesses = [p for p in self.fabric.performed
                            if p["owner"] == ("route", route_index)]
                route_index += 1
                exp["status"] = status
                exp["route_payload"] = payload
                self._commit_point(exp, accesses)
                cpls.append(exp)
                continue
            request = self._host_request(opcode, payload)
            if request is None:
                exp["status"] = ST_BAD_COMMAND
                cpls.append(exp)
                continue
            requests.append(request)
            access = host_performed[host_index] if host_index < len(host_performed) else None
            host_index += 1
            self._commit_point(exp, [access] if access else [])
            if opcode == OP_MEM_READ and access is not None and access["mem"] in MEM_WIDTH:
                check, data, syndrome, corr, uncorr = access["rsp"]
                width = MEM_WIDTH[access["mem"]]
                check_width = _check_bits(width)
                exp["beats"] = 5
                exp["data"] = ((check & mask(check_width)) | ((syndrome & 0xFFF) << 16)
                               | (corr << 28) | (uncorr << 29))
                data &= mask(width)
                exp["data_beats"] = [(data >> (128 * i)) & mask(128) for i in range(4)]
            cpls.append(exp)
        return cpls, requests

    @staticmethod
    def _commit_point(exp, accesses):
        if not accesses:
            return
        commits = [a for a in accesses if a["commit"]]
        exp["commit_point"] = commits[-1]["key_num"] if commits else accesses[-1]["key_num"]
        exp["wait_seq"] = accesses[-1]["seq"]

    @staticmethod
    def _host_request(opcode, payload):
        index, word = payload & 0xFFFF, (payload >> 16) & mask(32)
        base = dict(requester=REQ_HOST, addr=index, write=1, raw=0, commit=1, wcheck=0,
                    wdata=word)
        if opcode == OP_NH_WRITE:
            return dict(base, mem=MEM_NEXT_HOP) if index < MEM_DEPTH[MEM_NEXT_HOP] else None
        if opcode == OP_ECMP_GROUP:
            slot_count = (word >> 16) & mask(13)
            if index >= MEM_DEPTH[MEM_ECMP_GROUP] or slot_count > 4096:
                return None
            if (word & 0xFFFF) + slot_count > MEM_DEPTH[MEM_ECMP_MEMBER]:
                return None
            return dict(base, mem=MEM_ECMP_GROUP)
        if opcode == OP_ECMP_MEMBER:
            if index >= MEM_DEPTH[MEM_ECMP_MEMBER] or (word & 0xFFFF) >= MEM_DEPTH[MEM_NEXT_HOP]:
                return None
            return dict(base, mem=MEM_ECMP_MEMBER, wdata=word & 0xFFFF)
        if opcode == OP_SYNC:
            return dict(requester=REQ_HOST, mem=MEM_BARRIER, addr=0, write=0, raw=0, commit=1,
                        wcheck=0, wdata=0)
        mem, addr = payload & 0x3F, (payload >> 8) & mask(24)
        check, encode, data = (payload >> 32) & 0xFFFF, (payload >> 48) & 1, payload >> 96
        if mem not in MEM_DEPTH or addr >= MEM_DEPTH[mem]:
            return None
        if opcode == OP_MEM_READ:
            return dict(requester=REQ_HOST, mem=mem, addr=addr, write=0, raw=1, commit=0,
                        wcheck=0, wdata=0)
        return dict(requester=REQ_HOST, mem=mem, addr=addr, write=1, raw=0 if encode else 1,
                    commit=1, wcheck=check, wdata=data)

    def check(self):
        """Compare every completion and host request with the expected ones."""
        cpls, requests = self.expected()
        assert len(self.fabric.host_requests) == len(requests), "host request count"
        got = self.monitor.completions
        assert len(got) == len(cpls), f"{len(got)} completions for {len(cpls)} commands"
        for number, (exp, cpl) in enumerate(zip(cpls, got)):
            for field in ("opcode", "tag", "status", "beats", "data", "commit_point"):
                assert cpl[field] == exp[field], \
                    f"completion {number} {field}: got {cpl[field]:#x} expected {exp[field]:#x}"
            assert cpl["data_beats"] == exp["data_beats"], f"completion {number} read data"
            if exp["wait_seq"] is not None:
                covered = self.fabric.retire_cover.get(exp["wait_seq"])
                assert covered is not None and cpl["cycle"] > covered, \
                    f"completion {number} left before its bubble retired"
        assert len(self.fabric.host_requests) == len(requests), "host request count"
        for number, (exp, req) in enumerate(zip(requests, self.fabric.host_requests)):
            for field, value in exp.items():
                assert req[field] == value, \
                    f"host request {number} {field}: got {req[field]:#x} expected {value:#x}"
        route_sent = [c for c in self.sent if c["opcode"] in ROUTE_OPS
                      and c["beats_field"] == 2 and c["nbeats"] == 2]
        assert len(self.route.commands) == len(route_sent)
        for cmd, got_cmd in zip(route_sent, self.route.commands):
            assert got_cmd["opcode"] == cmd["opcode"] and got_cmd["tag"] == cmd["tag"]
            assert got_cmd["payload"] == cmd["payload"] and got_cmd["beats"] == 2


def _check_bits(width):
    r = 1
    while (1 << r) < width + r + 1:
        r += 1
    return r + 1


def _record_rsp(fabric):
    """Keep the response of every read in its performed record."""
    original = fabric.perform

    def perform(requester, fields, owner):
        perf = original(requester, fields, owner)
        record = fabric.performed[-1]
        mem, addr = record["mem"], record["addr"]
        check, data = fabric.memory.get((mem, addr), (0, 0))
        syndrome, corr, uncorr = fabric.inject.get((mem, addr), (0, 0, 0))
        record["rsp"] = (check, data, syndrome, corr, uncorr)
        return perf
    fabric.perform = perform


# ---------------------------------------------------------------------------
# CSR TESTS
# ---------------------------------------------------------------------------
@cocotb.test()
async def test_csr_first_cycle_and_reset_values(dut):
    env = Env(dut, 1)
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    dut.rst_n.value = 0
    dut.fabric_init_done.value = 0
    env.dut.fabric_csr_init_progress.value = 0x1234
    dut.route_csr_alloc_free_flat.value = 0
    for name in ("intake_csr_key_accepted", "intake_csr_bubble_forced", "output_csr_result_sent",
                 "fabric_csr_irq_corrected", "fabric_csr_irq_uncorrectable",
                 "fabric_csr_irq_overflow", "fabric_csr_errlog_entry", "fabric_csr_errlog_status",
                 "fabric_csr_ecc_corrected", "fabric_csr_ecc_uncorrectable"):
        getattr(dut, name).value = 0
    cocotb.start_soon(env.clock.run())
    cocotb.start_soon(env.fabric.run())
    cocotb.start_soon(env.route.run())
    await ClockCycles(dut.clk, 4)
    # No transfer is accepted in reset
    await FallingEdge(dut.clk)
    assert not dut.s_csr_axil_arready.value and not dut.s_csr_axil_awready.value
    assert not dut.s_csr_axil_wready.value and not dut.s_cmd_axis_tready.value
    assert not dut.m_cpl_axis_tvalid.value and not dut.irq.value
    dut.rst_n.value = 1
    # A read presented in the first cycle after reset is answered
    value, resp = await env.read(CSR_ID)
    assert resp == AxiResp.OKAY and value == 0x55415255
    expected = {CSR_VERSION: 0x00010000, CSR_CONTROL: 0, CSR_STATUS: 0,
                CSR_INIT_PROGRESS: 0x1234,
                CSR_CONFIG: LATENCY | (RESULT_FIFO_DEPTH << 8) | (SMALL_BUILD << 16),
                CSR_MOVE_LIMIT: 8, CSR_IRQ_STATUS: 0, CSR_IRQ_ENABLE: 0, CSR_KEYS_LO: 0,
                CSR_KEYS_HI: 0, CSR_RESULTS_LO: 0, CSR_RESULTS_HI: 0, CSR_BUBBLES: 0,
                CSR_COMMANDS: 0, CSR_COMPLETIONS: 0}
    for i in range(NUM_PROFILE):
        expected[CSR_PROFILE + 4 * i] = 0x200
    for addr, exp in expected.items():
        value, resp = await env.read(addr)
        assert resp == AxiResp.OKAY, hex(addr)
        assert value == exp, f"{addr:#x}: {value:#x} != {exp:#x}"
    # The command port stays closed until init is done
    for _ in range(5):
        await FallingEdge(dut.clk)
        assert not dut.s_cmd_axis_tready.value
    dut.fabric_init_done.value = 1
    await ClockCycles(dut.clk, 2)
    value, _ = await env.read(CSR_STATUS)
    assert value == 1
    await FallingEdge(dut.clk)
    assert dut.s_cmd_axis_tready.value


@cocotb.test()
async def test_csr_write_read_and_errors(dut):
    env = Env(dut, 2)
    await env.start()
    rng = random.Random(5)
    # Writable registers and byte strobes
    assert await env.write(CSR_MOVE_LIMIT, 0x3) == AxiResp.OKAY
    assert (await env.read(CSR_MOVE_LIMIT))[0] == 3
    assert int(dut.csr_route_move_limit.value) == 3
    assert await env.write(CSR_MOVE_LIMIT, 0xC, strb=0x2) == AxiResp.OKAY
    assert (await env.read(CSR_MOVE_LIMIT))[0] == 3
    profiles = [0x200] * NUM_PROFILE
    for i in rng.sample(range(NUM_PROFILE), 12):
        value = rng.getrandbits(32)
        profiles[i] = value
        assert await env.write(CSR_PROFILE + 4 * i, value) == AxiResp.OKAY
    i = 7
    assert await env.write(CSR_PROFILE + 4 * i, 0xAABBCCDD, strb=0b0101) == AxiResp.OKAY
    profiles[i] = (profiles[i] & 0xFF00FF00) | 0x00BB00DD
    for i in range(NUM_PROFILE):
        assert (await env.read(CSR_PROFILE + 4 * i))[0] == profiles[i], i
    flat = int(dut.csr_intake_profile_flat.value)
    for i in range(NUM_PROFILE):
        assert (flat >> (32 * i)) & mask(32) == profiles[i]
    # Read-only registers ignore writes with OKAY
    for addr in (CSR_ID, CSR_VERSION, CSR_CONFIG, CSR_STATUS, CSR_KEYS_LO, CSR_ALLOC_FREE):
        before = (await env.read(addr))[0]
        assert await env.write(addr, 0xFFFFFFFF) == AxiResp.OKAY
        assert (await env.read(addr))[0] == before
    # Unmapped addresses answer SLVERR on read and write
    unmapped = [0x028, 0x02C, 0x04C, 0x058, 0x05C, 0x0AC, 0x0C8, 0x0FC, 0x200,
                0x7FC, 0xFFC]
    for addr in unmapped:
        assert addr not in MAPPED
        _, resp = await env.read(addr)
        assert resp == AxiResp.SLVERR, hex(addr)
        assert await env.write(addr, 0x1234) == AxiResp.SLVERR, hex(addr)
    for addr in sorted(MAPPED):
        _, resp = await env.read(addr)
        assert resp == AxiResp.OKAY, hex(addr)
    # Status inputs
    alloc = [rng.getrandbits(32) for _ in range(NUM_ALLOCATOR)]
    dut.route_csr_alloc_free_flat.value = sum(v << (32 * i) for i, v in enumerate(alloc))
    dut.fabric_csr_errlog_entry.value = 0x0123456789ABCDEF
    dut.fabric_csr_errlog_status.value = 0x80000005
    dut.fabric_csr_ecc_corrected.value = 17
    dut.fabric_csr_ecc_uncorrectable.value = 3
    await ClockCycles(dut.clk, 2)
    for i, v in enumerate(alloc):
        assert (await env.read(CSR_ALLOC_FREE + 4 * i))[0] == v
    assert (await env.read(CSR_ERRLOG_ENTRY0))[0] == 0x89ABCDEF
    assert (await env.read(CSR_ERRLOG_ENTRY1))[0] == 0x01234567
    assert (await env.read(CSR_ERRLOG_STATUS))[0] == 0x80000005
    assert (await env.read(CSR_ECC_CORRECTED))[0] == 17
    assert (await env.read(CSR_ECC_UNCORRECTABLE))[0] == 3


async def _count_pulses(dut, signal, events):
    while True:
        await FallingEdge(dut.clk)
        if int(signal.value):
            events.append(len(events) + 1)


@cocotb.test()
async def test_csr_pulses_counters_and_irq(dut):
    env = Env(dut, 3)
    await env.start()
    pops, clears = [], []
    cocotb.start_soon(_count_pulses(dut, dut.csr_fabric_errlog_pop, pops))
    cocotb.start_soon(_count_pulses(dut, dut.csr_fabric_errlog_clear, clears))
    # CONTROL[0] clears the logs, reads 0
    assert await env.write(CSR_CONTROL, 0x0) == AxiResp.OKAY
    await ClockCycles(dut.clk, 3)
    assert not clears
    assert await env.write(CSR_CONTROL, 0x1) == AxiResp.OKAY
    await ClockCycles(dut.clk, 3)
    assert len(clears) == 1
    assert (await env.read(CSR_CONTROL))[0] == 0
    assert await env.write(CSR_ERRLOG_POP, 0x1) == AxiResp.OKAY
    await ClockCycles(dut.clk, 3)
    assert len(pops) == 1 and len(clears) == 1
    # Event counters
    pattern = [(1, 0, 1), (1, 1, 0), (0, 1, 1), (1, 1, 1), (0, 0, 0)] * 7
    await FallingEdge(dut.clk)
    for keys, results, bubbles in pattern:
        dut.intake_csr_key_accepted.value = keys
        dut.output_csr_result_sent.value = results
        dut.intake_csr_bubble_forced.value = bubbles
        await FallingEdge(dut.clk)
    dut.intake_csr_key_accepted.value = 0
    dut.output_csr_result_sent.value = 0
    dut.intake_csr_bubble_forced.value = 0
    await ClockCycles(dut.clk, 2)
    assert (await env.read(CSR_KEYS_LO))[0] == 21
    assert (await env.read(CSR_KEYS_HI))[0] == 0
    assert (await env.read(CSR_RESULTS_LO))[0] == 21
    assert (await env.read(CSR_BUBBLES))[0] == 21
    # A low half read freezes the high half across a carry
    csr = dut.u_host_if.u_csr_block
    csr.keys_q.value = 0x00000004_FFFFFFFE
    await FallingEdge(dut.clk)
    dut.intake_csr_key_accepted.value = 1
    await ClockCycles(dut.clk, 3)
    await FallingEdge(dut.clk)
    dut.intake_csr_key_accepted.value = 0
    await ClockCycles(dut.clk, 2)
    assert (await env.read(CSR_KEYS_LO))[0] == 1
    assert (await env.read(CSR_KEYS_HI))[0] == 5
    csr.keys_q.value = 0x00000007_00000010
    await ClockCycles(dut.clk, 2)
    assert (await env.read(CSR_KEYS_HI))[0] == 5
    assert (await env.read(CSR_KEYS_LO))[0] == 0x10
    assert (await env.read(CSR_KEYS_HI))[0] == 7
    # Interrupt status, enable and write-one-to-clear
    for bit, name in ((0, "fabric_csr_irq_corrected"), (1, "fabric_csr_irq_uncorrectable"),
                      (2, "fabric_csr_irq_overflow")):
        await FallingEdge(dut.clk)
        getattr(dut, name).value = 1
        await FallingEdge(dut.clk)
        getattr(dut, name).value = 0
        await ClockCycles(dut.clk, 2)
        assert (await env.read(CSR_IRQ_STATUS))[0] == (1 << (bit + 1)) - 1
        assert not dut.irq.value
    assert await env.write(CSR_IRQ_ENABLE, 0x4) == AxiResp.OKAY
    await ClockCycles(dut.clk, 2)
    assert dut.irq.value
    assert await env.write(CSR_IRQ_STATUS, 0x4) == AxiResp.OKAY
    await ClockCycles(dut.clk, 2)
    assert not dut.irq.value
    assert (await env.read(CSR_IRQ_STATUS))[0] == 0x3
    assert await env.write(CSR_IRQ_STATUS, 0x3) == AxiResp.OKAY
    assert (await env.read(CSR_IRQ_STATUS))[0] == 0
    # A BAD_COMMAND completion raises bit 3
    assert await env.write(CSR_IRQ_ENABLE, 0x8) == AxiResp.OKAY
    await env.send(0x7E, 0x42)
    await env.wait_completions(1)
    await ClockCycles(dut.clk, 3)
    assert (await env.read(CSR_IRQ_STATUS))[0] == 0x8
    assert dut.irq.value
    assert (await env.read(CSR_COMMANDS))[0] == 1
    assert (await env.read(CSR_COMPLETIONS))[0] == 1
    assert await env.write(CSR_IRQ_STATUS, 0x8) == AxiResp.OKAY
    await ClockCycles(dut.clk, 2)
    assert not dut.irq.value
    env.check()


# Log that a pop removes from, as csr_fabric_errlog_pop_sel names it
POP_SHOWN, POP_UNCORR, POP_CORR, POP_NONE = 0, 1, 2, 3


def errlog_word(mem, addr, uncorr, repeat=1, syndrome=0x21, source=0):
    """An error log entry laid out as the Error log table of the specification gives it."""
    return mem | addr << 6 | syndrome << 30 | uncorr << 46 | source << 47 | repeat << 49


async def _record_pops(dut, pops):
    while True:
        await FallingEdge(dut.clk)
        if int(dut.csr_fabric_errlog_pop.value):
            pops.append(int(dut.csr_fabric_errlog_pop_sel.value))


@cocotb.test()
async def test_csr_errlog_snapshot(dut):
    """A read of ERRLOG_ENTRY0 keeps the entry's upper half and its log until a pop or a
    clear. The bench stands in for the two logs and shows their head as the fabric does."""
    env = Env(dut, 13)
    await env.start()
    pops, clears = [], []
    cocotb.start_soon(_record_pops(dut, pops))
    cocotb.start_soon(_count_pulses(dut, dut.csr_fabric_errlog_clear, clears))

    async def show(entry, status):
        await FallingEdge(dut.clk)
        dut.fabric_csr_errlog_entry.value = entry
        dut.fabric_csr_errlog_status.value = status

    async def entry(offset):
        value, resp = await env.read(offset)
        assert resp == AxiResp.OKAY
        return value

    corrected = errlog_word(3, 0x55, 0)
    uncorrectable = errlog_word(9, 0x7, 1, syndrome=0x103, source=2)
    # An uncorrectable error logged between the two reads neither tears the entry read
    await show(corrected, 0x100)
    assert await entry(CSR_ERRLOG_ENTRY0) == corrected & mask(32)
    await show(uncorrectable, 0x101)
    assert await entry(CSR_ERRLOG_ENTRY1) == corrected >> 32, "ERRLOG_ENTRY1 torn"
    assert await entry(CSR_ERRLOG_ENTRY1) == corrected >> 32
    # nor is it popped unread
    assert await env.write(CSR_ERRLOG_POP, 1) == AxiResp.OKAY
    assert pops == [POP_CORR], pops
    await show(uncorrectable, 0x001)
    # Without a snapshot ERRLOG_ENTRY1 shows the head
    assert await entry(CSR_ERRLOG_ENTRY1) == uncorrectable >> 32
    # A repeat merged after the read is not shown
    assert await entry(CSR_ERRLOG_ENTRY0) == uncorrectable & mask(32)
    await show(errlog_word(9, 0x7, 1, repeat=4, syndrome=0x103, source=2), 0x001)
    assert await entry(CSR_ERRLOG_ENTRY1) == uncorrectable >> 32
    # A pop needs the strobe of byte 0 and keeps the snapshot without it
    assert await env.write(CSR_ERRLOG_POP, 0x0100, strb=0x2) == AxiResp.OKAY
    await ClockCycles(dut.clk, 3)
    assert pops == [POP_CORR], "ERRLOG_POP acted without wstrb[0]"
    assert await entry(CSR_ERRLOG_ENTRY1) == uncorrectable >> 32
    assert await env.write(CSR_ERRLOG_POP, 0) == AxiResp.OKAY
    assert pops == [POP_CORR, POP_UNCORR], pops
    await show(0, 0)
    # A snapshot of empty logs reads 0 and pops nothing
    assert await entry(CSR_ERRLOG_ENTRY0) == 0
    later = errlog_word(12, 0x300, 0, syndrome=0x44, source=1)
    await show(later, 0x100)
    assert await entry(CSR_ERRLOG_ENTRY1) == 0
    assert await env.write(CSR_ERRLOG_POP, 1) == AxiResp.OKAY
    assert pops[-1] == POP_NONE, pops
    # ERRLOG_CLEAR ends the snapshot
    assert await entry(CSR_ERRLOG_ENTRY0) == later & mask(32)
    assert await env.write(CSR_CONTROL, 1) == AxiResp.OKAY
    assert len(clears) == 1
    after_clear = errlog_word(20, 0x1, 1, syndrome=0x3)
    await show(after_clear, 0x001)
    assert await entry(CSR_ERRLOG_ENTRY1) == after_clear >> 32
    assert await env.write(CSR_ERRLOG_POP, 1) == AxiResp.OKAY
    assert pops == [POP_CORR, POP_UNCORR, POP_NONE, POP_SHOWN], pops


@cocotb.test()
async def test_csr_limits_held_during_command(dut):
    """The route engine gets MOVE_LIMIT and BUCKET_BUDGET as they stood when the command
    started. A write during a command reads back at once and applies from the next command,
    also when that command was accepted before the write."""
    env = Env(dut, 14)
    env.route.plan = [(ST_OK, 40, True), (ST_OK, 1, True)]
    await env.start()
    samples = []

    async def watch():
        while True:
            await FallingEdge(dut.clk)
            samples.append((int(dut.host_intake_pending.value),
                            int(dut.csr_route_move_limit.value),
                            int(dut.csr_route_bucket_budget.value)))

    assert await env.write(CSR_MOVE_LIMIT, 5) == AxiResp.OKAY
    await ClockCycles(dut.clk, 2)
    assert int(dut.csr_route_move_limit.value) == 5
    cocotb.start_soon(watch())
    await env.send(OP_ROUTE_ADD, 0x200, route_payload(32, 0, 1, 0, 3, 0x0A000001))
    await env.send(OP_ROUTE_ADD, 0x201, route_payload(32, 0, 1, 0, 4, 0x0A000002))
    while not int(dut.host_intake_pending.value):
        await RisingEdge(dut.clk)
    assert await env.write(CSR_MOVE_LIMIT, 2) == AxiResp.OKAY
    assert await env.write(CSR_BUCKET_BUDGET, 9) == AxiResp.OKAY
    assert (await env.read(CSR_MOVE_LIMIT))[0] == 2
    assert (await env.read(CSR_BUCKET_BUDGET))[0] == 9
    assert int(dut.host_intake_pending.value) and not env.monitor.completions, \
        "the first command ended before the writes"
    await env.wait_completions(2)
    await ClockCycles(dut.clk, 2)
    runs, current = [], None
    for busy, move_limit, budget in samples:
        if busy:
            if current is None:
                current = set()
                runs.append(current)
            current.add((move_limit, budget))
        else:
            current = None
    assert runs == [{(5, 64)}, {(2, 9)}], runs
    env.check()


COUNTER_OF = {CSR_KEYS_LO: "keys", CSR_RESULTS_LO: "results", CSR_BUBBLES: "bubbles",
              CSR_COMMANDS: "commands", CSR_COMPLETIONS: "completions"}


class CounterTiming:
    """Drives the event inputs, the command port and a bare AXI4-Lite read port one cycle at a
    time, and logs the cycle of every transfer. The intake reports a key or bubble one clock
    after its slot, so those events are logged one cycle before their pulse."""

    def __init__(self, dut, r_sink):
        self.dut = dut
        self.r_sink = r_sink
        self.cycle = 0
        self.events = {name: [] for name in COUNTER_OF.values()}
        self.reads = []
        self.data = []
        self.key = self.bubble = self.result = 0
        self.cmd_word = None
        self.ar_addr = None

    async def step(self):
        dut = self.dut
        dut.intake_csr_key_accepted.value = self.key
        dut.intake_csr_bubble_forced.value = self.bubble
        dut.output_csr_result_sent.value = self.result
        dut.s_cmd_axis_tvalid.value = int(self.cmd_word is not None)
        if self.cmd_word is not None:
            dut.s_cmd_axis_tdata.value = self.cmd_word
            dut.s_cmd_axis_tlast.value = 1
        dut.s_csr_axil_arvalid.value = int(self.ar_addr is not None)
        if self.ar_addr is not None:
            dut.s_csr_axil_araddr.value = self.ar_addr
        # Transfers taken at the coming rising edge
        if self.key:
            self.events["keys"].append(self.cycle - 1)
        if self.bubble:
            self.events["bubbles"].append(self.cycle - 1)
        if self.result:
            self.events["results"].append(self.cycle)
        if self.cmd_word is not None and int(dut.s_cmd_axis_tready.value):
            self.events["commands"].append(self.cycle)
            self.cmd_word = None
        if self.ar_addr is not None and int(dut.s_csr_axil_arready.value):
            self.reads.append((self.cycle, self.ar_addr))
            self.ar_addr = None
        if (int(dut.m_cpl_axis_tvalid.value) and int(dut.m_cpl_axis_tready.value)
                and int(dut.m_cpl_axis_tlast.value)):
            self.events["completions"].append(self.cycle)
        if int(dut.s_csr_axil_rvalid.value) and int(dut.s_csr_axil_rready.value):
            self.data.append((self.cycle, int(dut.s_csr_axil_rdata.value)))
        # The master's R sink takes these beats too, and would close rready once full
        self.r_sink.clear()
        await FallingEdge(dut.clk)
        self.cycle += 1
        self.key = self.bubble = self.result = 0

    def completion_leaves(self):
        dut = self.dut
        return bool(int(dut.m_cpl_axis_tvalid.value) and int(dut.m_cpl_axis_tready.value)
                    and int(dut.m_cpl_axis_tlast.value))

    async def read_now(self, addr):
        """Presents a read that must be taken in the current cycle."""
        assert int(self.dut.s_csr_axil_arready.value), f"arready low in cycle {self.cycle}"
        self.ar_addr = addr
        await self.step()
        assert self.reads[-1] == (self.cycle - 1, addr)

    async def drain(self):
        for _ in range(10):
            await self.step()
        assert len(self.data) == len(self.reads), (self.reads, self.data)

    async def send_bad_command(self, tag):
        while not int(self.dut.s_cmd_axis_tready.value):
            await self.step()
        self.cmd_word = command_beats(0x7E, tag, 0)[0]

    def check(self):
        """Every read counts exactly the events of the cycles before its AR handshake and
        returns its data two cycles after that handshake."""
        offsets = {name: set() for name in self.events}
        for (ar_cycle, addr), (r_cycle, value) in zip(self.reads, self.data):
            assert r_cycle == ar_cycle + 2, (ar_cycle, r_cycle)
            name = COUNTER_OF[addr]
            expected = sum(1 for cycle in self.events[name] if cycle < ar_cycle)
            assert value == expected & mask(32), (name, ar_cycle, value, expected)
            offsets[name] |= {ar_cycle - cycle for cycle in self.events[name]}
        for name, seen in offsets.items():
            assert {0, 1} <= seen, f"{name}: no event at the boundary of a read ({sorted(seen)})"


@cocotb.test()
async def test_csr_counter_read_boundary(dut):
    """A counter read includes an event one cycle before its AR handshake and leaves out an
    event in the same cycle, for each of the five counters."""
    env = Env(dut, 12)
    await env.start()
    await FallingEdge(dut.clk)
    timing = CounterTiming(dut, env.axil.read_if.r_channel)
    await timing.step()
    for addr, name in ((CSR_KEYS_LO, "key"), (CSR_BUBBLES, "bubble"),
                       (CSR_RESULTS_LO, "result")):
        # slot or transfer one cycle before the handshake
        if name == "result":
            timing.result = 1
            await timing.step()
        else:
            setattr(timing, name, 1)
        await timing.read_now(addr)
        await timing.drain()
        # slot or transfer in the handshake cycle
        if name == "result":
            timing.result = 1
            await timing.read_now(addr)
        else:
            await timing.read_now(addr)
            setattr(timing, name, 1)
            await timing.step()
        await timing.drain()
        await timing.read_now(addr)
        await timing.drain()
    # Commands on the port, before and in the handshake cycle
    await timing.send_bad_command(1)
    await timing.step()
    await timing.read_now(CSR_COMMANDS)
    await timing.drain()
    await timing.send_bad_command(2)
    await timing.read_now(CSR_COMMANDS)
    await timing.drain()
    await timing.read_now(CSR_COMMANDS)
    await timing.drain()
    # Completions on the port, in and after the handshake cycle
    for tag, same_cycle in ((3, True), (4, False)):
        for _ in range(200):
            await timing.step()
        await timing.send_bad_command(tag)
        for _ in range(2000):
            if timing.completion_leaves():
                break
            await timing.step()
        assert timing.completion_leaves(), "no completion left the port"
        if not same_cycle:
            await timing.step()
        await timing.read_now(CSR_COMPLETIONS)
        await timing.drain()
    await timing.read_now(CSR_COMPLETIONS)
    await timing.drain()
    assert len(timing.events["commands"]) == 4 and len(timing.events["completions"]) == 4
    timing.check()


# ---------------------------------------------------------------------------
# COMMAND TESTS
# ---------------------------------------------------------------------------
@cocotb.test()
async def test_malformed_commands_resync(dut):
    env = Env(dut, 4)
    _record_rsp(env.fabric)
    await env.start()
    nh = table_payload(5, 0x0102_0304)
    await env.send(OP_NH_WRITE, 0x10, nh, beats_field=2, nbeats=2)       # wrong beats field
    await env.send(OP_NH_WRITE, 0x11, nh)
    await env.send(OP_MEM_WRITE, 0x12, mem_payload(MEM_NEXT_HOP, 1), nbeats=3)   # early tlast
    await env.send(OP_NH_WRITE, 0x13, nh)
    await env.send(OP_ROUTE_ADD, 0x14, 0, nbeats=4)                        # late tlast
    await env.send(OP_ECMP_MEMBER, 0x15, table_payload(9, 0x77))
    await env.send(0x7F, 0x16, 0)                                          # unknown opcode
    await env.send(OP_SYNC, 0x17)
    await env.send(0x00, 0x18, 0, beats_field=0)                           # zero opcode
    await env.send(OP_NH_WRITE, 0x19, nh, nbeats=20)                       # runaway command
    await env.send(OP_NH_WRITE, 0x1A, nh, beats_field=0xF)
    await env.send(OP_MEM_READ, 0x1B, mem_payload(MEM_NEXT_HOP, 5), nbeats=2)
    await env.send(OP_MEM_READ, 0x1C, mem_payload(MEM_NEXT_HOP, 5))
    await env.wait_completions(len(env.sent))
    env.check()
    assert [c["status"] for c in env.monitor.completions] == \
        [5, 0, 5, 0, 5, 0, 5, 0, 5, 5, 5, 5, 0]
    assert (await env.read(CSR_COMMANDS))[0] == len(env.sent)
    assert (await env.read(CSR_COMPLETIONS))[0] == len(env.sent)


@cocotb.test()
async def test_table_and_memory_commands(dut):
    env = Env(dut, 5)
    _record_rsp(env.fabric)
    await env.start()
    rng = random.Random(11)
    await env.send(OP_NH_WRITE, 1, table_payload(0xFFFF, 0x0300_1234))
    await env.send(OP_ECMP_GROUP, 2, table_payload(4095, (4096 << 16) | 0x100))
    await env.send(OP_ECMP_GROUP, 3, table_payload(7, (4097 << 16) | 0x100))    # slot count
    await env.send(OP_ECMP_GROUP, 4, table_payload(4096, 0x10001))             # index
    await env.send(OP_ECMP_MEMBER, 5, table_payload(65535, 0xABCD_0042))
    nh_data = rng.getrandbits(512)
    await env.send(OP_MEM_WRITE, 6, mem_payload(MEM_NEXT_HOP, 100, check=0, encode=1,
                                                 data=nh_data))
    await env.send(OP_MEM_READ, 7, mem_payload(MEM_NEXT_HOP, 100))
    root = rng.getrandbits(512)
    await env.send(OP_MEM_WRITE, 8, mem_payload(MEM_TRIE_L1, 511, check=0xBEEF, encode=0,
                                                 data=root))
    env.fabric.inject[(MEM_TRIE_L1, 511)] = (0xABC5, 1, 0)
    await env.send(OP_MEM_READ, 9, mem_payload(MEM_TRIE_L1, 511))
    env.fabric.inject[(MEM_ROUTE_RESULT, 9)] = (0x0F0F, 0, 1)
    await env.send(OP_MEM_WRITE, 10, mem_payload(MEM_ROUTE_RESULT, 9, check=0x1FF, data=root))
    await env.send(OP_MEM_READ, 11, mem_payload(MEM_ROUTE_RESULT, 9))
    await env.send(OP_MEM_READ, 12, mem_payload(MEM_TRIE_L1, 512))             # address
    await env.send(OP_MEM_READ, 13, mem_payload(MEM_UNUSED_ID, 0))             # not built
    await env.send(OP_MEM_WRITE, 14, mem_payload(MEM_ACL_VERSION, 0, data=1))  # not a memory
    await env.send(OP_MEM_WRITE, 15, mem_payload(MEM_BARRIER, 0, data=1))      # not built
    await env.send(OP_MEM_READ, 16, mem_payload(MEM_ECMP_MEMBER, 65535))
    await env.send(OP_SYNC, 17)
    await env.send(OP_ACL_NODE, 18, rng.getrandbits(224))
    await env.send(OP_ACL_RULE, 19, rng.getrandbits(600))
    await env.send(OP_COUNTER_READ, 20, 5)
    await env.send(OP_MEM_INJECT, 21, 5)
    await env.send(OP_MEM_READ, 22, mem_payload(MEM_ECMP_GROUP, 4095))
    await env.wait_completions(len(env.sent))
    env.check()
    statuses = [c["status"] for c in env.monitor.completions]
    assert statuses == [0, 0, 5, 5, 0, 0, 0, 0, 0, 0, 0, 5, 5, 5, 5, 0, 0, 7, 7, 7, 7, 0]
    # Spot checks written out from the command format
    reads = [c for c in env.monitor.completions if c["beats"] == 5]
    assert len(reads) == 5
    assert reads[1]["data"] & 0xFFFF == 0xBEEF & mask(9)
    assert (reads[1]["data"] >> 16) & 0xFFF == 0xBC5 and (reads[1]["data"] >> 28) == 1
    assert (reads[2]["data"] >> 28) == 2
    assert reads[3]["data_beats"] == [0x42, 0, 0, 0]
    sync = env.fabric.host_requests[-2]
    assert sync["mem"] == MEM_BARRIER and sync["commit"] == 1


@cocotb.test()
async def test_route_commands_and_commit_point(dut):
    env = Env(dut, 6)
    _record_rsp(env.fabric)
    env.route.plan = [(ST_OK, 3, True, 2), (ST_NOT_FOUND, 2, False), (ST_OK, 0, True),
                      (ST_BAD_COMMAND, 0, False), (ST_OK, 5, True, 1)]
    await env.start()
    rng = random.Random(3)
    await env.send(OP_ROUTE_ADD, 0x100, route_payload(24, 0, 3, 0, 77, 0x0A010200))
    await env.send(OP_ROUTE_DEL, 0x101, route_payload(16, 1, 255, 1, 5, rng.getrandbits(128)))
    await env.send(OP_NH_WRITE, 0x102, table_payload(77, 0x55))
    await env.send(OP_ROUTE_MOD, 0x103, route_payload(0, 0, 0, 0, 1, 0))
    await env.send(OP_ROUTE_ADD, 0x104, route_payload(200, 0, 0, 0, 1, 0))
    await env.send(OP_ROUTE_ADD, 0x105, route_payload(8, 0, 9, 0, 2, 0x0A000000))
    await env.wait_completions(len(env.sent))
    env.check()
    cpls = env.monitor.completions
    assert [c["status"] for c in cpls] == [0, 2, 0, 0, 5, 0]
    route0 = [p for p in env.fabric.performed if p["owner"] == ("route", 0)]
    route1 = [p for p in env.fabric.performed if p["owner"] == ("route", 1)]
    assert cpls[0]["commit_point"] == route0[3]["key_num"] != route0[-1]["key_num"]
    assert cpls[0]["cycle"] > env.fabric.retire_cover[route0[-1]["seq"]]
    assert cpls[1]["commit_point"] == route1[-1]["key_num"]
    assert cpls[4]["commit_point"] == 0


@cocotb.test()
async def test_completion_backpressure_holds_commands(dut):
    env = Env(dut, 7)
    _record_rsp(env.fabric)
    await env.start()
    env.cpl.pause = True
    count = 14
    senders = []
    for tag in range(count):
        senders.append(cocotb.start_soon(env.send(OP_NH_WRITE, 0x200 + tag,
                                                  table_payload(tag, tag * 3))))
    await ClockCycles(dut.clk, 400)
    assert not env.monitor.completions
    # The command port closes once every completion slot is taken
    closed = 0
    for _ in range(20):
        await FallingEdge(dut.clk)
        closed += 0 if dut.s_cmd_axis_tready.value else 1
    assert closed == 20
    assert len(env.fabric.host_requests) < count
    value, _ = await env.read(CSR_STATUS)
    assert value & 0x4
    env.cpl.pause = False
    await env.wait_completions(count)
    env.check()
    assert [c["tag"] for c in env.monitor.completions] == [0x200 + t for t in range(count)]
    value, _ = await env.read(CSR_STATUS)
    assert value == 1


@cocotb.test()
async def test_completion_waits_for_retire(dut):
    env = Env(dut, 8)
    _record_rsp(env.fabric)
    await env.start()
    env.fabric.hold_retire = True
    await env.send(OP_NH_WRITE, 0x300, table_payload(1, 2))
    await env.send(OP_SYNC, 0x301)
    await env.send(0x99, 0x302)
    for _ in range(300):
        await FallingEdge(dut.clk)
        assert not dut.m_cpl_axis_tvalid.value
    assert len(env.fabric.host_requests) == 2
    env.fabric.hold_retire = False
    await env.wait_completions(3)
    env.check()
    # A command that made no access still waits for the ones ahead of it
    assert env.monitor.completions[2]["cycle"] >= env.monitor.completions[1]["cycle"]


@cocotb.test()
async def test_random_mix(dut):
    # The response comes with the access report here, one cycle later elsewhere
    env = Env(dut, 9, retire_delay=30, bubble_chance=0.3, ready_chance=0.5, rsp_gap=0)
    _record_rsp(env.fabric)
    rng = random.Random(99)
    env.route.plan = [(rng.choice([ST_OK, ST_OK, ST_NOT_FOUND, 1, 3, 6]), rng.randint(0, 4),
                       rng.random() < 0.7, rng.choice([0, 0, 1, 2])) for _ in range(200)]
    await env.start()
    env.cpl.set_pause_generator(iter(lambda: rng.random() < 0.4, None))
    ops = [OP_NH_WRITE, OP_ECMP_GROUP, OP_ECMP_MEMBER, OP_MEM_READ, OP_MEM_WRITE, OP_SYNC,
           OP_ROUTE_ADD, OP_ROUTE_DEL, OP_ROUTE_MOD, OP_ACL_NODE, OP_COUNTER_READ]
    mems = [MEM_NEXT_HOP, MEM_ECMP_GROUP, MEM_ECMP_MEMBER, MEM_ROUTE_RESULT, MEM_TRIE_L1, 5,
            MEM_UNUSED_ID]
    for tag in range(150):
        opcode = rng.choice(ops)
        if opcode in (OP_MEM_READ, OP_MEM_WRITE):
            mem = rng.choice(mems)
            addr = rng.randrange(MEM_DEPTH.get(mem, 64) + 2)
            payload = mem_payload(mem, addr, rng.getrandbits(16), rng.getrandbits(1),
                                  rng.getrandbits(512))
        else:
            payload = rng.getrandbits(600)
        nbeats = None
        if rng.random() < 0.08:
            nbeats = rng.randint(1, 6)
        await env.send(opcode, tag, payload, nbeats=nbeats)
        if rng.random() < 0.1:
            await ClockCycles(dut.clk, rng.randint(1, 60))
    await env.wait_completions(len(env.sent), timeout_us=2000)
    env.check()


@cocotb.test()
async def test_reset_mid_traffic(dut):
    env = Env(dut, 10, retire_delay=20)
    _record_rsp(env.fabric)
    rng = random.Random(17)
    env.route.plan = [(ST_OK, 2, True, 1)] * 20
    await env.start()
    env.cpl.set_pause_generator(iter(lambda: rng.random() < 0.7, None))

    async def traffic():
        for tag in range(40):
            opcode = rng.choice([OP_NH_WRITE, OP_MEM_WRITE, OP_ROUTE_ADD, OP_SYNC, OP_MEM_READ])
            payload = rng.getrandbits(600)
            if opcode in (OP_MEM_WRITE, OP_MEM_READ):
                payload = mem_payload(MEM_NEXT_HOP, rng.randrange(64), data=rng.getrandbits(32))
            await env.send(opcode, tag, payload)
    sender = cocotb.start_soon(traffic())
    for _ in range(150):
        await RisingEdge(dut.clk)
    assert env.monitor.completions and len(env.monitor.completions) < 40
    # Reset with commands queued, executing and waiting for completion
    await FallingEdge(dut.clk)
    assert dut.host_intake_pending.value or dut.m_cpl_axis_tvalid.value
    sender.cancel()
    dut.rst_n.value = 0
    dut.fabric_init_done.value = 0
    for _ in range(4):
        await FallingEdge(dut.clk)
        assert not dut.s_cmd_axis_tready.value and not dut.m_cpl_axis_tvalid.value
        assert not dut.s_csr_axil_arready.value and not dut.host_fabric_req_valid.value
        assert not dut.host_route_cmd_valid.value and not dut.host_intake_pending.value
    env.cmd.clear()
    env.sent.clear()
    env.monitor.completions.clear()
    env.fabric.performed.clear()
    env.fabric.host_requests.clear()
    env.route.commands.clear()
    env.cpl.set_pause_generator(None)
    env.cpl.pause = False
    dut.rst_n.value = 1
    # A CSR read in the first cycle after reset sees reset values
    assert (await env.read(CSR_COMMANDS))[0] == 0
    assert (await env.read(CSR_COMPLETIONS))[0] == 0
    assert (await env.read(CSR_STATUS))[0] == 0
    for _ in range(20):
        await FallingEdge(dut.clk)
        assert not dut.s_cmd_axis_tready.value and not dut.m_cpl_axis_tvalid.value
    dut.fabric_init_done.value = 1
    await env.send(OP_NH_WRITE, 0x500, table_payload(3, 4))
    await env.send(OP_ROUTE_ADD, 0x501, route_payload(24, 0, 1, 0, 3, 0x0A000000))
    await env.send(OP_MEM_READ, 0x502, mem_payload(MEM_NEXT_HOP, 3))
    await env.send(OP_SYNC, 0x503)
    await env.wait_completions(4)
    await ClockCycles(dut.clk, 20)
    env.check()
    assert (await env.read(CSR_COMMANDS))[0] == 4
    assert (await env.read(CSR_COMPLETIONS))[0] == 4


@cocotb.test()
async def test_index_limits(dut):
    env = Env(dut, 11)
    _record_rsp(env.fabric)
    await env.start()
    tag = 0x600
    for opcode, mem in ((OP_NH_WRITE, MEM_NEXT_HOP), (OP_ECMP_GROUP, MEM_ECMP_GROUP),
                        (OP_ECMP_MEMBER, MEM_ECMP_MEMBER)):
        depth = MEM_DEPTH[mem]
        for index in (0, depth - 1, depth, 0xFFFF):
            if index <= 0xFFFF:
                await env.send(opcode, tag, table_payload(index, 0x1000 + index))
                tag += 1
    for mem in sorted(MEM_DEPTH):
        depth = MEM_DEPTH[mem]
        await env.send(OP_MEM_READ, tag, mem_payload(mem, depth - 1))
        await env.send(OP_MEM_READ, tag + 1, mem_payload(mem, depth))
        await env.send(OP_MEM_WRITE, tag + 2, mem_payload(mem, depth, data=1))
        tag += 3

    # Member slots of a group, and the next hop of a member slot, inside their tables
    members, next_hops = MEM_DEPTH[MEM_ECMP_MEMBER], MEM_DEPTH[MEM_NEXT_HOP]
    pointers = [
        (OP_ECMP_GROUP, (2 << 16) | (members - 2), ST_OK),
        (OP_ECMP_GROUP, (3 << 16) | (members - 2), ST_BAD_COMMAND),
        (OP_ECMP_GROUP, (1 << 16) | (members - 1), ST_OK),
        (OP_ECMP_GROUP, (2 << 16) | 0xFFFF, ST_BAD_COMMAND),
        (OP_ECMP_MEMBER, next_hops - 1, ST_OK),
    ]
    if next_hops <= 0xFFFF:
        pointers += [(OP_ECMP_MEMBER, next_hops, ST_BAD_COMMAND),
                     (OP_ECMP_MEMBER, 0xFFFF, ST_BAD_COMMAND)]
    first_pointer = tag
    for opcode, word, _ in pointers:
        await env.send(opcode, tag, table_payload(1, word))
        tag += 1
    await env.wait_completions(len(env.sent))
    env.check()
    bad = sum(1 for c in env.monitor.completions if c["status"] == ST_BAD_COMMAND)
    assert bad >= 2 * len(MEM_DEPTH) + 1
    status = {c["tag"]: c["status"] for c in env.monitor.completions}
    for number, (opcode, word, want) in enumerate(pointers):
        assert status[first_pointer + number] == want, f"opcode {opcode:#x} word {word:#x}"
