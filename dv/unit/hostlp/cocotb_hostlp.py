"""Host table and long-prefix compare with the real maintenance arbiter.

Expected match records come from the host and long-prefix model (uaru_model.hostlp, zlib
CRC-32 and an own CRC-32C), never from the design.
"""

import os
import random
from collections import Counter, deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

from trie_model import (
    ECC_EVENT,
    INIT_BUS,
    LOOKUP_KEY,
    MAINT_REQ,
    MAINT_RSP,
    SLOT,
    Struct,
    random_result,
)
from uaru_model import secded
from uaru_model.hostlp import (
    HOST_SLOT_BITS,
    HOST_SLOTS,
    HOST_WAYS,
    LONG_PREFIX_BITS,
    MEM_HOST_SLOT0,
    MEM_LP_ARRAY,
    MEM_LP_GOLDEN,
    SIZES,
    host_buckets,
    host_lookup,
    host_slot,
    host_slot_mem,
    lp_entry,
    lp_lookup,
)

SIZE = os.environ.get("HOSTLP_SIZE", "small")
BUCKETS = SIZES[SIZE]["host_buckets"]
ENTRIES = SIZES[SIZE]["long_prefix"]

STAGE_ROUTE_RESULT = 39  # match records are checked where the route result stage takes them
RESULT_LATENCY = STAGE_ROUTE_RESULT - 1  # the testbench drives keys at stage 1
HOST_EVENT_DELAY = 11  # bank read at stage 10, event at stage 12
LP_DETECT_DELAY = 6  # errors of entries not given up on are picked at stage 7
LP_EVENT_DELAY = 7  # entries sampled at stage 6, event at stage 8
REQ_ROUTE = 1
REQ_REPAIR = 5
SRC_NONE = 0
SRC_LONG_PREFIX = 3
SRC_HOST = 4
TABLE_MATCH = Struct(("error", 1), ("hit", 1), ("length", 8), ("result", 18))
ECC_SRC_LOOKUP = 0
ECC_SRC_MAINT = 1
HOST_PORTS = HOST_WAYS * HOST_SLOTS
GOLDEN_PORT = HOST_PORTS
ARRAY_PORT = HOST_PORTS + 1
MEM_BITS = {MEM_LP_ARRAY: LONG_PREFIX_BITS, MEM_LP_GOLDEN: LONG_PREFIX_BITS}
for _bank in range(HOST_PORTS):
    MEM_BITS[MEM_HOST_SLOT0 + _bank] = HOST_SLOT_BITS


def mem_bits(mem):
    return MEM_BITS[mem]


def port_of(mem):
    if mem == MEM_LP_ARRAY:
        return ARRAY_PORT
    if mem == MEM_LP_GOLDEN:
        return GOLDEN_PORT
    return mem - MEM_HOST_SLOT0


# ---------------------------------------------------------------------------
# MEMORY STATE
# ---------------------------------------------------------------------------
class Memory:
    """Stored codewords by (memory id, address); a missing word is the zero codeword."""

    def __init__(self):
        self.words = {}

    def read(self, mem, addr):
        return self.words.get((mem, addr), (0, 0))

    def apply(self, op):
        mem, addr, data, check = op
        self.words[(mem, addr)] = (data, check)

    def has_error(self, mem, addr):
        data, check = self.read(mem, addr)
        _, syndrome, _, _ = secded.decode(data, check, mem_bits(mem))
        return syndrome != 0


class Bench:
    """Drives one slot per cycle at stage 1, inserts a bubble at phase 7 while maintenance is
    pending (as the key intake does), posts accesses on the route requester port, follows the
    repair requester, and checks both match records at the route result stage and every ECC
    event against the model."""

    def __init__(self, dut, rng):
        self.dut = dut
        self.rng = rng
        self.cycle = 0
        self.seq = 0
        self.key_num = 0
        self.phase = 0
        self.init_addr = None
        self.to_post = deque()
        self.posted = deque()  # every accepted request in post order: (requester, request)
        self.perform_state = Memory()  # as performed so far
        self.key_view = Memory()  # as seen by the key being checked
        self.ops = []  # (bubble key_num, op or None) in perform order
        self.ops_applied = 0
        self.expected_out = {}
        self.reads = deque()  # performed reads waiting for their response
        self.read_results = []
        self.events = {}  # (cycle, port) -> event
        self.blocked_changes = []  # (first cycle visible, entry, blocked)
        self.repair_reads_posted = []
        self.repair_writes_posted = []
        self.repair_writes_dropped = 0
        self.repair_writes_voided = 0  # by a mark or a write since the golden read
        self.marked = set()  # entries between a route golden write and its array write
        self.repair_read = None  # [entry, golden codeword read, written since]
        self.route_writes = []  # (memory, entry, bubble key_num) of performed route writes
        self.lp_seen = []  # (key_num, vrf, dst_addr, long-prefix record) of every IPv6 key
        self.checked_keys = 0
        self.coverage = Counter()
        self.lp_events = 0
        self.host_events = 0

    # STIMULUS
    def post(self, mem, addr, write, data=0, raw=False, check=0):
        self.to_post.append(
            {"requester": REQ_ROUTE, "mem": mem, "addr": addr, "write": int(write), "raw": int(raw),
             "wcheck": check, "wdata": data}
        )

    def maint_pending(self):
        dut = self.dut
        return bool(self.to_post) or int(dut.fabric_intake_queue_busy.value) or int(dut.repair_intake_pending.value)

    async def step(self, key=None, force_bubble=False, rst_n=1):
        """One cycle: a bubble when due, else the key (or an idle slot without a key)."""
        dut = self.dut
        await FallingEdge(dut.clk)
        dut.rst_n.value = rst_n
        bubble = force_bubble or (self.phase == 7 and self.maint_pending())
        self.phase = (self.phase + 1) % 8
        slot = {"valid": 0, "key": 0, "seq": self.rng.getrandbits(16), "key_num": 0}
        record = self.random_fill()
        if bubble:
            self.seq = (self.seq + 1) & 0xFFFF
            slot = {"valid": 1, "key": 0, "seq": self.seq, "key_num": self.key_num}
        elif key is not None:
            slot = {"valid": 1, "key": 1, "seq": self.seq, "key_num": self.key_num}
            record = dict(key)
            self.key_num += 1
        record["slot"] = slot
        dut.intake_route_key_s1.value = LOOKUP_KEY.pack(record)
        init = {"active": 0, "addr": self.rng.getrandbits(24)}
        if self.init_addr is not None:
            init = {"active": 1, "addr": self.init_addr}
        dut.fabric_ram_init.value = INIT_BUS.pack(init)
        offer = self.to_post[0] if self.to_post else None
        dut.tb_fabric_req_valid.value = int(offer is not None)
        dut.tb_fabric_req.value = MAINT_REQ.pack(offer or {})
        if rst_n and slot["valid"]:
            out = {"slot": slot, "cycle": self.cycle}
            if slot["key"]:
                out["key"] = record
            self.expected_out[self.cycle + RESULT_LATENCY] = out

        await ReadOnly()
        if offer is not None and int(dut.fabric_tb_req_ready.value):
            self.posted.append((REQ_ROUTE, self.to_post.popleft()))
        self.collect_events()
        self.watch_repair()
        self.watch_perf()
        self.watch_rsp()
        self.check_out(rst_n)
        self.cycle += 1
        return not bubble

    def random_fill(self):
        return {
            "tag": self.rng.getrandbits(16),
            "family": self.rng.getrandbits(1),
            "vrf": self.rng.getrandbits(8),
            "dst_addr": self.rng.getrandbits(128),
            "flow_hash": self.rng.getrandbits(32),
            "pkt_len": self.rng.getrandbits(16),
            "route_enable": self.rng.getrandbits(1),
        }

    # REPAIR REQUESTER
    def watch_repair(self):
        dut = self.dut
        if not (int(dut.repair_fabric_req_valid.value) and int(dut.fabric_repair_req_ready.value)):
            return
        req = MAINT_REQ.unpack(dut.repair_fabric_req.value)
        assert req["requester"] == REQ_REPAIR, f"cycle {self.cycle}: repair posted as requester {req['requester']}"
        assert not req["raw"] and not req["commit"] and not req["clear"] and not req["flip"]
        if req["write"]:
            assert req["mem"] == MEM_LP_ARRAY, f"cycle {self.cycle}: repair write to memory {req['mem']}"
            # The write carries the golden word as its read found it
            assert self.repair_read is not None and self.repair_read[0] == req["addr"], (
                f"cycle {self.cycle}: repair write of entry {req['addr']} without its golden read"
            )
            golden, _, _, bad = secded.decode(*self.repair_read[1], LONG_PREFIX_BITS)
            assert not bad, f"cycle {self.cycle}: repair write after an uncorrectable golden read"
            assert req["wdata"] == golden, f"cycle {self.cycle}: repair writes {req['wdata']:#x}, golden {golden:#x}"
            self.repair_writes_posted.append((self.cycle, req["addr"]))
        else:
            assert req["mem"] == MEM_LP_GOLDEN, f"cycle {self.cycle}: repair read of memory {req['mem']}"
            self.repair_reads_posted.append((self.cycle, req["addr"]))
        self.posted.append((REQ_REPAIR, req))

    def watch_perf(self):
        fields = PERF.unpack(self.dut.fabric_req_perf.value)
        if not fields["valid"]:
            return
        assert self.posted, f"cycle {self.cycle}: performed access with none posted"
        requester, req = self.posted.popleft()
        assert fields["requester"] == requester, f"cycle {self.cycle}: perf of requester {fields['requester']}"
        assert fields["write"] == req["write"]
        op = None
        width = mem_bits(req["mem"])
        if req["write"]:
            data = req["wdata"] & ((1 << width) - 1)
            check = req["wcheck"] & ((1 << secded.check_bits(width)) - 1) if req["raw"] else secded.encode(data, width)
            op = (req["mem"], req["addr"], data, check)
            if requester == REQ_REPAIR:
                if not self.perform_state.has_error(MEM_LP_ARRAY, req["addr"]):
                    op = None
                    self.repair_writes_dropped += 1
                elif req["addr"] in self.marked or self.repair_read[2]:
                    op = None
                    self.repair_writes_voided += 1
            if op is not None:
                self.perform_state.apply(op)
                self.unblock(req["mem"], req["addr"])
                if req["mem"] in (MEM_LP_ARRAY, MEM_LP_GOLDEN) and self.repair_read is not None \
                        and self.repair_read[0] == req["addr"]:
                    self.repair_read[2] = True
            if requester == REQ_ROUTE and req["mem"] == MEM_LP_GOLDEN:
                self.marked.add(req["addr"])
            if requester == REQ_ROUTE and req["mem"] == MEM_LP_ARRAY:
                self.marked.discard(req["addr"])
            if requester == REQ_ROUTE and req["mem"] in (MEM_LP_ARRAY, MEM_LP_GOLDEN):
                self.route_writes.append((req["mem"], req["addr"], fields["key_num"]))
        else:
            word = self.perform_state.read(req["mem"], req["addr"])
            self.reads.append((requester, req, word))
            if requester == REQ_REPAIR:
                self.repair_read = [req["addr"], word, False]
        self.ops.append((fields["key_num"], op))

    def unblock(self, mem, addr):
        # The array clears its flag one cycle after the access, the golden copy one later.
        # perf is seen two cycles after the access.
        if mem == MEM_LP_ARRAY:
            self.blocked_changes.append((self.cycle - 1, addr, False))
        elif mem == MEM_LP_GOLDEN:
            self.blocked_changes.append((self.cycle, addr, False))

    def blocked_at(self, cycle):
        blocked = set()
        for visible, entry, state in self.blocked_changes:
            if visible <= cycle:
                if state:
                    blocked.add(entry)
                else:
                    blocked.discard(entry)
        return blocked

    def watch_rsp(self):
        rsp = MAINT_RSP.unpack(self.dut.fabric_req_rsp.value)
        if not rsp["valid"]:
            return
        assert self.reads, f"cycle {self.cycle}: response with no read performed"
        requester, req, (data, check) = self.reads.popleft()
        width = mem_bits(req["mem"])
        value, syndrome, corrected, bad = secded.decode(data, check, width)
        assert (rsp["requester"], rsp["mem"], rsp["addr"]) == (requester, req["mem"], req["addr"])
        assert (rsp["err_corr"], rsp["err_uncorr"], rsp["syndrome"]) == (corrected, bad, syndrome), (
            f"cycle {self.cycle}: response flags {rsp['err_corr']} {rsp['err_uncorr']} {rsp['syndrome']:#x}"
        )
        assert rsp["rcheck"] == check
        want = data if req["raw"] else value
        assert rsp["rdata"] == want, f"cycle {self.cycle}: read {rsp['rdata']:#x} want {want:#x}"
        if corrected or bad:
            source = ECC_SRC_MAINT
            self.expect_event(self.cycle, port_of(req["mem"]), (req["mem"], req["addr"], bad, source, syndrome))
        if requester == REQ_REPAIR and bad:
            # The repair gives up on this entry, visible from the next cycle
            self.blocked_changes.append((self.cycle + 1, req["addr"], True))
        self.read_results.append((requester, req["mem"], req["addr"], rsp))

    # ECC EVENTS
    def collect_events(self):
        for port in range(HOST_PORTS + 2):
            event = ECC_EVENT.unpack(self.dut.hostlp_fabric_ecc[port].value)
            if event["valid"]:
                self.events[(self.cycle, port)] = event

    def expect_event(self, cycle, port, want):
        event = self.events.pop((cycle, port), None)
        assert event is not None, f"cycle {cycle}: ECC event missing on port {port}, want {want}"
        got = (event["mem"], event["addr"], event["uncorr"], event["source"], event["syndrome"])
        assert got == want, f"cycle {cycle} port {port}: event {got}, want {want}"

    def check_no_stale_events(self, before):
        stale = [key for key in self.events if key[0] < before]
        assert not stale, f"unexplained ECC events at {stale[:4]}"

    # RESULTS
    def view_for(self, key_num):
        while self.ops_applied < len(self.ops) and self.ops[self.ops_applied][0] <= key_num:
            op = self.ops[self.ops_applied][1]
            if op is not None:
                self.key_view.apply(op)
            self.ops_applied += 1
        return self.key_view

    def expectation(self, key, key_num):
        """(host record, long-prefix record or None, outcome, view, long-prefix model answer);
        a record is (error, hit, length, result), and None where the table gives none."""
        if not key["route_enable"]:
            return None, None, None, None, None
        view = self.view_for(key_num)
        family, vrf, addr = key["family"], key["vrf"], key["dst_addr"]
        host_error, host_hit, host_result = host_lookup(view.read, family, vrf, addr, BUCKETS)
        host = (int(host_error), int(host_hit), (32 if family == 0 else 128) if host_hit else 0,
                host_result if host_hit else 0)
        lp = None
        lp_record = None
        if family == 1:
            lp = lp_lookup(view.read, vrf, addr, ENTRIES)
            lp_error, lp_hit, lp_length, lp_result, _ = lp
            lp_record = (int(lp_error), int(lp_hit), lp_length, lp_result)
        # The outcome that the route result stage makes of the two records
        if host_error or (lp_record is not None and lp_record[0] and not host_hit):
            outcome = (1, SRC_NONE)
        elif host_hit:
            outcome = (0, SRC_HOST)
        elif lp_record is not None and lp_record[1]:
            outcome = (0, SRC_LONG_PREFIX)
        else:
            outcome = (0, SRC_NONE)
        return host, lp_record, outcome, view, lp

    def check_out(self, rst_n):
        dut = self.dut
        slot = SLOT.unpack(dut.tb_result_slot.value)
        host_valid = int(dut.host_result_valid.value)
        lp_valid = int(dut.lp_result_valid.value)
        want = self.expected_out.pop(self.cycle, None)
        if want is None or not rst_n:
            assert slot["valid"] == 0 and not host_valid and not lp_valid, (
                f"cycle {self.cycle}: record with nothing sent"
            )
            return
        assert slot == want["slot"], f"cycle {self.cycle}: slot {slot} {want['slot']}"
        key = want.get("key")
        if key is None:
            assert not host_valid and not lp_valid, f"cycle {self.cycle}: record for a bubble"
            return
        key_num = want["slot"]["key_num"]
        host, lp_record, outcome, view, lp = self.expectation(key, key_num)
        assert host_valid == int(host is not None), f"cycle {self.cycle}: host record valid {host_valid}"
        assert lp_valid == int(lp_record is not None), f"cycle {self.cycle}: long-prefix record valid {lp_valid}"
        if host is None:
            return
        got = TABLE_MATCH.unpack(dut.host_result_match.value)
        got = (got["error"], got["hit"], got["length"], got["result"])
        assert got == host, f"cycle {self.cycle} key {key_num} {key}: host {got} want {host}"
        if lp_record is not None:
            got = TABLE_MATCH.unpack(dut.lp_result_match.value)
            got = (got["error"], got["hit"], got["length"], got["result"])
            self.lp_seen.append((key_num, key["vrf"], key["dst_addr"], got))
            # Under an uncorrectable entry only the error counts, because the route result
            # stage then takes the host hit or gives LOOKUP_ERROR
            if lp_record[0]:
                got, lp_record = got[0], lp_record[0]
            assert got == lp_record, f"cycle {self.cycle} key {key_num} {key}: long prefix {got} want {lp_record}"
        self.checked_keys += 1
        self.coverage[(key["family"],) + outcome] += 1
        self.check_key_events(key, want["cycle"], view, lp)

    def check_key_events(self, key, cycle, view, lp):
        family, vrf, addr = key["family"], key["vrf"], key["dst_addr"]
        for way, bucket in enumerate(host_buckets(family, vrf, addr, BUCKETS)):
            for slot in range(HOST_SLOTS):
                mem = host_slot_mem(way, slot)
                data, check = view.read(mem, bucket)
                _, syndrome, corrected, bad = secded.decode(data, check, HOST_SLOT_BITS)
                if corrected or bad:
                    self.expect_event(cycle + HOST_EVENT_DELAY, mem - MEM_HOST_SLOT0,
                                      (mem, bucket, bad, ECC_SRC_LOOKUP, syndrome))
                    self.host_events += 1
        if family != 1:
            return
        blocked = self.blocked_at(cycle + LP_DETECT_DELAY)
        errors = [error for error in lp[4] if error[0] not in blocked]
        if errors:
            index, bad, syndrome = errors[0]
            self.expect_event(cycle + LP_EVENT_DELAY, ARRAY_PORT, (MEM_LP_ARRAY, index, int(bad), ECC_SRC_LOOKUP, syndrome))
            self.lp_events += 1

    async def drain(self, limit=2000):
        for _ in range(limit):
            if not self.maint_pending() and not self.posted and not self.reads:
                break
            await self.step()
        assert not self.maint_pending() and not self.posted, "maintenance did not drain"
        for _ in range(RESULT_LATENCY + 4):
            await self.step()
        self.check_no_stale_events(self.cycle - 2)


class _Perf:
    """maint_perf_t: valid, requester, write, commit, seq, key_num."""

    fields = (("valid", 1), ("requester", 3), ("write", 1), ("commit", 1), ("seq", 16), ("key_num", 32))

    def unpack(self, value):
        word = int(value)
        out = {}
        shift = sum(width for _, width in self.fields)
        for name, width in self.fields:
            shift -= width
            out[name] = (word >> shift) & ((1 << width) - 1)
        return out


PERF = _Perf()


# ---------------------------------------------------------------------------
# TABLE CONTENTS
# ---------------------------------------------------------------------------
class Tables:
    """Host routes placed in their buckets and long-prefix entries, as the test wrote them."""

    def __init__(self, rng):
        self.rng = rng
        self.host = {}  # (mem, bucket) -> (family, vrf, addr, result)
        self.host_routes = []
        self.lp = {}  # index -> (vrf, length, prefix, result)

    def place_host(self, family, vrf, addr):
        """A free slot of either bucket, or None when all 8 are taken."""
        buckets = host_buckets(family, vrf, addr, BUCKETS)
        places = [(host_slot_mem(way, slot), buckets[way]) for way in range(HOST_WAYS) for slot in range(HOST_SLOTS)]
        self.rng.shuffle(places)
        for place in places:
            if place not in self.host:
                return place
        return None

    def add_host(self, bench, family, vrf, addr):
        if family == 0:
            addr &= 0xFFFFFFFF
        place = self.place_host(family, vrf, addr)
        if place is None:
            return False
        result = random_result(self.rng)
        self.host[place] = (family, vrf, addr, result)
        self.host_routes.append((family, vrf, addr))
        bench.post(place[0], place[1], True, host_slot(family, vrf, addr, result))
        return True

    def add_lp(self, bench, index, vrf, length, prefix):
        result = random_result(self.rng)
        word = lp_entry(vrf, length, prefix, result)
        self.lp[index] = (vrf, length, prefix, result)
        bench.post(MEM_LP_GOLDEN, index, True, word)
        bench.post(MEM_LP_ARRAY, index, True, word)


# VRFs of the host routes; the long-prefix entries sit in VRFs 5 and 6
HOST_VRFS = [(0, 3), (1, 5), (0, 9), (1, 9)]


def random_key(rng, tables):
    """Keys aimed at host routes, long-prefix entries (inside and just outside), near misses of
    host routes, and nothing."""
    draw = rng.random()
    key = {
        "tag": rng.getrandbits(16),
        "flow_hash": rng.getrandbits(32),
        "pkt_len": rng.getrandbits(16),
        "route_enable": int(rng.random() < 0.95),
    }
    if draw < 0.3 and tables.host_routes:
        family, vrf, addr = rng.choice(tables.host_routes)
        if family == 0:
            addr |= rng.getrandbits(96) << 32  # ignored above bit 31
        if rng.random() < 0.1:
            vrf ^= 1
    elif draw < 0.65 and tables.lp:
        vrf, length, prefix, _ = rng.choice(list(tables.lp.values()))
        family = 1
        addr = prefix | rng.getrandbits(128 - length)
        if rng.random() < 0.3:
            addr ^= 1 << rng.randrange(128 - length - 1, 128)
        if rng.random() < 0.05:
            vrf = rng.getrandbits(8)
    elif draw < 0.9 and tables.host_routes:
        family, vrf, addr = rng.choice(tables.host_routes)
        width = 32 if family == 0 else 128
        addr ^= 1 << rng.randrange(width)
    else:
        family = rng.getrandbits(1)
        vrf = rng.getrandbits(8)
        addr = rng.getrandbits(128 if family else 32)
    key.update(family=family, vrf=vrf, dst_addr=addr)
    return key


def lp_family_of_prefixes(rng, count):
    """Nested IPv6 prefixes of lengths 65 to 127 under a few /64s in two VRFs, every length
    drawn once per chain so the longest match is unique."""
    entries = []
    bases = [(rng.choice((5, 6)), rng.getrandbits(64) << 64) for _ in range(3)]
    seen = set()
    while len(entries) < count:
        vrf, base = rng.choice(bases)
        length = rng.randint(65, 127)
        prefix = base | (rng.getrandbits(64) & (((1 << 64) - 1) ^ ((1 << (128 - length)) - 1)))
        if rng.random() < 0.5 and entries:
            # Nest under an earlier entry of the same VRF
            other = rng.choice(entries)
            if other[0] == vrf and other[1] < 127:
                length = rng.randint(other[1] + 1, 127)
                prefix = other[2] | (rng.getrandbits(128 - other[1]) & (((1 << 128) - 1) ^ ((1 << (128 - length)) - 1)))
        if (vrf, length, prefix) in seen:
            continue
        seen.add((vrf, length, prefix))
        entries.append((vrf, length, prefix))
    return entries


# ---------------------------------------------------------------------------
# SETUP
# ---------------------------------------------------------------------------
async def start(dut, rng):
    Clock(dut.clk, 10, unit="ns").start()
    bench = Bench(dut, rng)
    dut.rst_n.value = 0
    dut.intake_route_key_s1.value = 0
    dut.fabric_ram_init.value = 0
    dut.tb_fabric_req_valid.value = 0
    dut.tb_fabric_req.value = 0
    for _ in range(3):
        await FallingEdge(dut.clk)
    # Zero every host bucket and long-prefix entry, as the init engine does
    for addr in range(max(BUCKETS, ENTRIES)):
        bench.init_addr = addr
        await bench.step()
    bench.init_addr = None
    return bench


async def load_tables(bench, tables, hosts, lp_count):
    rng = bench.rng
    added = 0
    # Host routes, some close to each other, with full buckets
    while added < hosts:
        family, vrf = rng.choice(HOST_VRFS)
        width = 32 if family == 0 else 128
        if tables.host_routes and rng.random() < 0.3:
            near = rng.choice(tables.host_routes)
            family, vrf, addr = near[0], near[1], near[2] ^ rng.getrandbits(width // 2)
        else:
            addr = rng.getrandbits(width)
        added += tables.add_host(bench, family, vrf, addr)
    for index, (vrf, length, prefix) in enumerate(lp_family_of_prefixes(rng, lp_count)):
        tables.add_lp(bench, index, vrf, length, prefix)
    await bench.drain(limit=40 * (hosts + 2 * lp_count) + 200)


async def run_keys(bench, tables, count, idle_share=0.0):
    rng = bench.rng
    sent = 0
    while sent < count:
        if rng.random() < idle_share:
            await bench.step()
            continue
        key = random_key(rng, tables)
        if await bench.step(key):
            sent += 1


# ---------------------------------------------------------------------------
# TESTS
# ---------------------------------------------------------------------------
@cocotb.test()
async def lookups_match_model(dut):
    """Random host routes (full buckets included) and nested long-prefix entries written
    through the maintenance port, then a key every cycle, both records checked at the route
    result stage against the model: exact host match, longest long-prefix match in the VRF."""
    rng = random.Random(5150)
    bench = await start(dut, rng)
    tables = Tables(rng)
    hosts = 320 if SIZE == "small" else 400
    await load_tables(bench, tables, hosts, ENTRIES)
    await run_keys(bench, tables, 4000 if SIZE == "small" else 2500)
    await bench.drain()
    coverage = bench.coverage
    dut._log.info("%d keys checked: %s", bench.checked_keys, dict(coverage))
    for family in (0, 1):
        assert coverage[(family, 0, SRC_HOST)] > 50, f"too few host hits of family {family}"
        assert coverage[(family, 0, SRC_NONE)] > 20, f"too few misses of family {family}"
    assert coverage[(1, 0, SRC_LONG_PREFIX)] > 300, "too few long-prefix hits"
    full = sum(1 for way in range(2) for bucket in range(BUCKETS)
               if all((host_slot_mem(way, slot), bucket) in tables.host for slot in range(HOST_SLOTS)))
    dut._log.info("%d full buckets", full)
    if SIZE == "small":
        assert full > 0, "no full bucket"


@cocotb.test()
async def maintenance_reads_and_updates(dut):
    """Reads of slot banks, the golden copy and the array return the written words, and
    entries rewritten under traffic are seen exactly by the keys behind their bubble."""
    rng = random.Random(606)
    bench = await start(dut, rng)
    tables = Tables(rng)
    await load_tables(bench, tables, 60, ENTRIES // 2)
    for place in rng.sample(sorted(tables.host), 6):
        bench.post(place[0], place[1], False)
    for index in range(3):
        bench.post(MEM_LP_GOLDEN, index, False)
        bench.post(MEM_LP_ARRAY, index, False)
    bench.post(MEM_LP_ARRAY, ENTRIES + 3, False)  # out of range reads zero

    # Rewrite long-prefix entries and host slots while keys flow
    for cycle in range(3000):
        if cycle % 40 == 0:
            if rng.random() < 0.5:
                index = rng.randrange(ENTRIES)
                vrf, length, prefix = lp_family_of_prefixes(rng, 1)[0]
                if rng.random() < 0.3:
                    bench.post(MEM_LP_ARRAY, index, True, 0)
                    bench.post(MEM_LP_GOLDEN, index, True, 0)
                    tables.lp.pop(index, None)
                else:
                    tables.add_lp(bench, index, vrf, length, prefix)
            else:
                place = rng.choice(sorted(tables.host))
                family, vrf, addr, _ = tables.host[place]
                result = random_result(rng)
                tables.host[place] = (family, vrf, addr, result)
                bench.post(place[0], place[1], True, host_slot(family, vrf, addr, result, valid=int(rng.random() < 0.8)))
        await bench.step(random_key(rng, tables))
    await bench.drain()
    reads = [entry for entry in bench.read_results if entry[0] == REQ_ROUTE]
    assert len(reads) == 13, f"{len(reads)} read responses"
    assert bench.checked_keys > 2000


def plant(bench, mem, addr, word, bits):
    """Write word with the given data bits flipped under its own check bits."""
    width = mem_bits(mem)
    check = secded.encode(word, width)
    bad = word
    for bit in bits:
        bad ^= 1 << bit
    bench.post(mem, addr, True, bad, raw=True, check=check)


@cocotb.test()
async def long_prefix_errors_repaired(dut):
    """A single-bit error in an entry leaves every result unchanged, a double-bit error gives
    LOOKUP_ERROR to IPv6 keys without a host hit; each is logged by the keys and reloaded
    from the golden copy at once. A golden word that is itself uncorrectable is logged and
    left alone until the entry is written."""
    rng = random.Random(8086)
    bench = await start(dut, rng)
    tables = Tables(rng)
    await load_tables(bench, tables, 80, ENTRIES)
    # Host /128 routes under long-prefix entries, so some keys keep their host hit
    for vrf, length, prefix, _ in list(tables.lp.values())[:4]:
        tables.add_host(bench, 1, vrf, prefix | rng.getrandbits(128 - length))
    await bench.drain()
    await run_keys(bench, tables, 300)

    rounds = [("single", [3]), ("double", [7, 150]), ("single check", [LONG_PREFIX_BITS + 2]),
              ("double", [0, 162])]
    for name, bits in rounds:
        index = rng.randrange(ENTRIES)
        vrf, length, prefix, result = tables.lp[index]
        word = lp_entry(vrf, length, prefix, result)
        reads_before = len(bench.repair_reads_posted)
        writes_before = len(bench.repair_writes_posted)
        events_before = bench.lp_events
        if bits[0] >= LONG_PREFIX_BITS:
            # A flipped check bit
            check = secded.encode(word, LONG_PREFIX_BITS) ^ (1 << (bits[0] - LONG_PREFIX_BITS))
            bench.post(MEM_LP_ARRAY, index, True, word, raw=True, check=check)
        else:
            plant(bench, MEM_LP_ARRAY, index, word, bits)
        await run_keys(bench, tables, 600)
        await bench.drain()
        assert not bench.perform_state.has_error(MEM_LP_ARRAY, index), f"{name}: entry {index} not repaired"
        assert (index in [addr for _, addr in bench.repair_reads_posted[reads_before:]]), f"{name}: no golden read"
        assert (index in [addr for _, addr in bench.repair_writes_posted[writes_before:]]), f"{name}: no reload"
        assert bench.lp_events > events_before, f"{name}: no event from the keys"
        dut._log.info("%s error in entry %d: %d events, %d reload writes", name, index,
                      bench.lp_events - events_before, len(bench.repair_writes_posted) - writes_before)
    assert bench.coverage[(1, 1, SRC_NONE)] > 0, "no LOOKUP_ERROR seen"

    # Golden word uncorrectable: the entry stays broken, reported once, until rewritten
    index = 1
    vrf, length, prefix, result = tables.lp[index]
    word = lp_entry(vrf, length, prefix, result)
    plant(bench, MEM_LP_GOLDEN, index, word, [2, 9])
    plant(bench, MEM_LP_ARRAY, index, word, [4, 11])
    reads_before = len(bench.repair_reads_posted)
    writes_before = len(bench.repair_writes_posted)
    await run_keys(bench, tables, 800)
    await bench.drain()
    assert bench.perform_state.has_error(MEM_LP_ARRAY, index), "entry repaired from a broken golden word"
    assert len(bench.repair_reads_posted) - reads_before == 1, "golden read repeated for a blocked entry"
    assert len(bench.repair_writes_posted) == writes_before, "reload written from a broken golden word"
    errors_before = bench.coverage[(1, 1, SRC_NONE)]
    await run_keys(bench, tables, 300)
    assert bench.coverage[(1, 1, SRC_NONE)] > errors_before, "blocked entry stopped giving LOOKUP_ERROR"
    tables.add_lp(bench, index, vrf, length, prefix)
    await run_keys(bench, tables, 300)
    await bench.drain()
    assert not bench.perform_state.has_error(MEM_LP_ARRAY, index)


@cocotb.test()
async def long_prefix_repair_waits_for_commit(dut):
    """An uncorrectable entry that a route command rewrites stays broken for every key below the
    command's commit point, whichever way the repair meets the command's golden and array writes,
    and no key from the commit point on sees the old entry."""
    rng = random.Random(2718)
    bench = await start(dut, rng)
    tables = Tables(rng)
    await load_tables(bench, tables, 40, ENTRIES)
    await run_keys(bench, tables, 200)

    orders = ["golden write before the repair", "repair read before the golden write",
              "both writes and a new error before the repair write"]
    for order, index in zip(orders, rng.sample(range(ENTRIES), len(orders))):
        vrf, length, prefix, old_result = tables.lp[index]
        old_word = lp_entry(vrf, length, prefix, old_result)
        new_result = old_result ^ (1 + rng.getrandbits(15))
        new_word = lp_entry(vrf, length, prefix, new_result)
        plant(bench, MEM_LP_ARRAY, index, old_word, [7, 150])
        await bench.drain()
        voided_before = bench.repair_writes_voided
        writes_before = len(bench.route_writes)
        aimed = set()

        async def send_aimed(cycles):
            for _ in range(cycles):
                key = {"tag": rng.getrandbits(16), "family": 1, "vrf": vrf, "flow_hash": rng.getrandbits(32),
                       "pkt_len": rng.getrandbits(16), "route_enable": 1,
                       "dst_addr": prefix | rng.getrandbits(128 - length)}
                if await bench.step(key):
                    aimed.add(bench.key_num - 1)

        if order == orders[0]:
            # No key meets the error until the golden write is performed
            bench.post(MEM_LP_GOLDEN, index, True, new_word)
            await bench.drain()
            await send_aimed(150)
            bench.post(MEM_LP_ARRAY, index, True, new_word)
        else:
            reads_before = len(bench.repair_reads_posted)
            for _ in range(200):
                if len(bench.repair_reads_posted) > reads_before:
                    break
                await send_aimed(1)
            assert len(bench.repair_reads_posted) > reads_before, f"{order}: no repair started"
            bench.post(MEM_LP_GOLDEN, index, True, new_word)
            if order == orders[2]:
                bench.post(MEM_LP_ARRAY, index, True, new_word)
                plant(bench, MEM_LP_ARRAY, index, new_word, [3, 90])
            else:
                await send_aimed(150)
                bench.post(MEM_LP_ARRAY, index, True, new_word)
        await send_aimed(300)
        await bench.drain()
        tables.lp[index] = (vrf, length, prefix, new_result)

        writes = [write for write in bench.route_writes[writes_before:] if write[1] == index]
        golden_point = next(key_num for mem, _, key_num in writes if mem == MEM_LP_GOLDEN)
        commit_point = next(key_num for mem, _, key_num in writes if mem == MEM_LP_ARRAY)
        seen = [(key_num, record) for key_num, _, _, record in bench.lp_seen if key_num in aimed]
        window = [record for key_num, record in seen if golden_point <= key_num < commit_point]
        after = [record for key_num, record in seen if key_num >= commit_point]
        dut._log.info("%s: entry %d, %d repair writes voided, %d keys in the window, %d after", order, index,
                      bench.repair_writes_voided - voided_before, len(window), len(after))
        assert bench.repair_writes_voided > voided_before, f"{order}: no repair write met the command"
        assert window or order == orders[2], f"{order}: no key between the golden write and the commit"
        assert all(record[0] for record in window), f"{order}: a key below the commit point saw an entry"
        assert not any(not record[0] and record[1] and record[2] == length and record[3] == old_result
                       for record in after), f"{order}: the old entry came back after the commit"
        assert any(not record[0] and record[1] and record[2] == length and record[3] == new_result
                   for record in after), f"{order}: the new entry never seen"
        assert not bench.perform_state.has_error(MEM_LP_ARRAY, index), f"{order}: entry left broken"


@cocotb.test()
async def host_errors(dut):
    """A single-bit error in a host slot is corrected with its event, a double-bit error
    gives LOOKUP_ERROR to every key that reads the bucket, host hit or not."""
    rng = random.Random(4004)
    bench = await start(dut, rng)
    tables = Tables(rng)
    await load_tables(bench, tables, 120, ENTRIES // 2)
    places = rng.sample(sorted(tables.host), 4)
    for number, place in enumerate(places):
        family, vrf, addr, result = tables.host[place]
        bits = [5] if number % 2 == 0 else [1, 140]
        plant(bench, place[0], place[1], host_slot(family, vrf, addr, result), bits)
    await bench.drain()
    # Aim most keys at the planted buckets
    planted = [tables.host[place][:3] for place in places]
    for _ in range(1500):
        if rng.random() < 0.5:
            family, vrf, addr = rng.choice(planted)
            key = random_key(rng, tables)
            key.update(family=family, vrf=vrf, dst_addr=addr, route_enable=1)
        else:
            key = random_key(rng, tables)
        await bench.step(key)
    await bench.drain()
    dut._log.info("%d host events, coverage %s", bench.host_events, dict(bench.coverage))
    assert bench.host_events > 300
    assert bench.coverage[(0, 1, SRC_NONE)] + bench.coverage[(1, 1, SRC_NONE)] > 100


@cocotb.test()
async def reset_in_traffic(dut):
    """A reset drops the records and a repair in flight, the tables survive it, and a key in
    the first cycle after the reset is looked up correctly."""
    rng = random.Random(1234)
    bench = await start(dut, rng)
    tables = Tables(rng)
    await load_tables(bench, tables, 50, ENTRIES)
    index = 2
    vrf, length, prefix, result = tables.lp[index]
    plant(bench, MEM_LP_ARRAY, index, lp_entry(vrf, length, prefix, result), [12, 13])
    await bench.drain()
    # Keys until a repair is under way, then reset
    for _ in range(400):
        if int(dut.repair_intake_pending.value):
            break
        key = random_key(rng, tables)
        key.update(family=1, vrf=vrf, dst_addr=prefix, route_enable=1)
        await bench.step(key)
    assert int(dut.repair_intake_pending.value), "no repair started"
    for _ in range(2):
        await bench.step(rst_n=0)
    bench.expected_out.clear()
    bench.posted.clear()
    bench.reads.clear()
    bench.to_post.clear()
    bench.events.clear()
    bench.key_num = 0
    bench.seq = 0
    bench.ops = []
    bench.ops_applied = 0
    bench.key_view = Memory()
    bench.key_view.words = dict(bench.perform_state.words)
    bench.blocked_changes = []
    bench.marked = set()
    bench.repair_read = None
    assert not int(dut.repair_intake_pending.value), "repair pending through reset"
    key = {"tag": 1, "family": 1, "vrf": vrf, "dst_addr": prefix, "flow_hash": 2, "pkt_len": 3, "route_enable": 1}
    checked = bench.checked_keys
    await bench.step(key)
    await run_keys(bench, tables, 600)
    await bench.drain()
    assert bench.checked_keys - checked > 500
    assert not bench.perform_state.has_error(MEM_LP_ARRAY, index), "entry not repaired after the reset"
