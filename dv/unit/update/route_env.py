"""Fabric emulator, table walker, route model and command driver for the route engine."""

import random
from collections import deque

from cocotb.triggers import FallingEdge, RisingEdge

# CONSTANTS
OP_ROUTE_ADD, OP_ROUTE_DEL, OP_ROUTE_MOD = 0x01, 0x02, 0x03
ST_OK, ST_EXISTS, ST_NOT_FOUND, ST_OUT_OF_MEMORY = 0, 1, 2, 3
ST_BAD_COMMAND, ST_ECC_ERROR, ST_UNSUPPORTED = 5, 6, 7
STATUS_NAME = {0: "OK", 1: "EXISTS", 2: "NOT_FOUND", 3: "OUT_OF_MEMORY", 4: "TABLE_FULL",
               5: "BAD_COMMAND", 6: "ECC_ERROR", 7: "UNSUPPORTED"}
REQ_ROUTE = 1
FAMILY_IPV4, FAMILY_IPV6 = 0, 1
MEM_TRIE_L1, MEM_ROUTE_RESULT = 0, 11
NUM_LEVEL = 11
STRIDE = 6

# Sizes of the UARU_SIZE_SMALL build
BANK_DEPTH = [256, 256, 512, 256, 256, 256, 256, 256, 256, 256]
RESULT_DEPTH = 512
MEM_HOST_SLOT0, MEM_LP_GOLDEN, MEM_LP_ARRAY = 15, 23, 24

# Access stages of the package's stage map, counted from the key's acceptance
STAGE_TRIE_L1 = 5
TRIE_LEVEL_CYCLES = 3
STAGE_TRIE_OUT = STAGE_TRIE_L1 + NUM_LEVEL * TRIE_LEVEL_CYCLES  # 38, the result word's address
STAGE_HOST_BUCKET = 10
STAGE_LONG_PREFIX = 6
STAGE_RETIRE = 53
MEM_STAGE = {k: STAGE_TRIE_L1 + TRIE_LEVEL_CYCLES * k for k in range(NUM_LEVEL)}
MEM_STAGE[MEM_ROUTE_RESULT] = STAGE_TRIE_OUT
MEM_STAGE.update({MEM_HOST_SLOT0 + bank: STAGE_HOST_BUCKET for bank in range(8)})
MEM_STAGE.update({MEM_LP_GOLDEN: STAGE_LONG_PREFIX, MEM_LP_ARRAY: STAGE_LONG_PREFIX})


def mask(width):
    return (1 << width) - 1


def seq_ge(a, b):
    return ((a - b) & 0xFFFF) < 0x8000


def popcount(value):
    return bin(value).count("1")


def block_order(words):
    order = 0
    while (1 << order) < words:
        order += 1
    return order


# PACKED FIELDS
def decode_req(value):
    return {
        "wdata": value & mask(512),
        "flip": (value >> 528) & 1,
        "clear": (value >> 529) & 1,
        "commit": (value >> 530) & 1,
        "raw": (value >> 531) & 1,
        "write": (value >> 532) & 1,
        "addr": (value >> 533) & mask(24),
        "mem": (value >> 557) & mask(6),
        "requester": (value >> 563) & mask(3),
    }


def encode_rsp(mem, addr, data, uncorr):
    return ((1 << 579) | (REQ_ROUTE << 576) | (mem << 570) | (addr << 546) | (uncorr << 544)
            | (data & mask(512)))


def encode_perf(write, commit, seq, key_num):
    return ((1 << 53) | (REQ_ROUTE << 50) | (write << 49) | (commit << 48) | (seq << 32)
            | (key_num & mask(32)))


def encode_cmd(opcode, tag, family, vrf, length, prefix, result):
    payload = ((prefix & mask(128)) << 96) | ((result & mask(18)) << 24) | (vrf << 16) \
        | (family << 8) | (length & 0xFF)
    return (opcode << 628) | (tag << 612) | (2 << 608) | payload


def decode_node(word):
    return {
        "int": (word >> 1) & mask(126),
        "ext": (word >> 127) & mask(64),
        "child": (word >> 191) & mask(16),
        "result": (word >> 207) & mask(17),
        "default_result": (word >> 224) & mask(18),
        "default_valid": (word >> 242) & 1,
    }


def int_index(relative, top_bits):
    return (1 << relative) - 2 + top_bits


def trie_address(family, prefix):
    return ((prefix & mask(32)) << 96) if family == FAMILY_IPV4 else prefix & mask(128)


def chunk(addr, level):
    return (addr >> (128 - STRIDE * level)) & mask(STRIDE)


# ROUTE MODEL
class RouteModel:
    """Route set keyed by (family, vrf), each a dict of (length, top bits) to result."""

    def __init__(self):
        self.tables = {}

    def table(self, family, vrf):
        return self.tables.setdefault((family, vrf), {})

    @staticmethod
    def key(family, length, prefix):
        addr = trie_address(family, prefix)
        return (length, addr >> (128 - length) if length else 0)

    def lookup(self, family, vrf, addr128):
        best = None
        for (length, bits), result in self.table(family, vrf).items():
            if (length == 0 or addr128 >> (128 - length) == bits) and \
                    (best is None or length > best[0]):
                best = (length, result)
        return best


# TABLE WALK
def lookup_table(memory, family, vrf, addr128):
    """Longest match as the lookup pipeline finds it."""
    root = decode_node(memory[MEM_TRIE_L1].get((family << 8) | vrf, 0))
    best = (0, root["default_result"]) if root["default_valid"] else None
    node = root
    levels = 6 if family == FAMILY_IPV4 else NUM_LEVEL
    for level in range(1, levels + 1):
        part = chunk(addr128, level)
        for relative in range(1, STRIDE + 1):
            index = int_index(relative, part >> (STRIDE - relative))
            if (node["int"] >> index) & 1:
                rank = popcount(node["int"] & mask(index))
                word = memory[MEM_ROUTE_RESULT].get(node["result"] + rank // 4, 0)
                best = (STRIDE * (level - 1) + relative, (word >> (18 * (rank % 4))) & mask(18))
        if level == levels or not (node["ext"] >> part) & 1:
            break
        rank = popcount(node["ext"] & mask(part))
        node = decode_node(memory[level].get(node["child"] + rank, 0))
    return best


def enumerate_table(memory, family, vrf):
    """Every route reachable from one root, and every block in use."""
    routes = {}
    blocks = []
    problems = []
    root = decode_node(memory[MEM_TRIE_L1].get((family << 8) | vrf, 0))
    if root["default_valid"]:
        routes[(0, 0)] = root["default_result"]

    def visit(level, node, path):
        count = popcount(node["int"])
        if count:
            blocks.append((MEM_ROUTE_RESULT, node["result"], 1 << block_order((count + 3) // 4)))
        rank = 0
        for index in range(126):
            if (node["int"] >> index) & 1:
                relative = 1
                while index >= (1 << (relative + 1)) - 2:
                    relative += 1
                top = index - ((1 << relative) - 2)
                word = memory[MEM_ROUTE_RESULT].get(node["result"] + rank // 4, 0)
                routes[(STRIDE * (level - 1) + relative, (path << relative) | top)] = \
                    (word >> (18 * (rank % 4))) & mask(18)
                rank += 1
        if count % 4:
            word = memory[MEM_ROUTE_RESULT].get(node["result"] + count // 4, 0)
            if word >> (18 * (count % 4)):
                problems.append(f"nonzero lane past the last result at level {level}")
        children = popcount(node["ext"])
        if children:
            if level == NUM_LEVEL:
                problems.append("child bitmap at the last level")
                return
            blocks.append((level, node["child"], 1 << block_order(children)))
        rank = 0
        for part in range(64):
            if (node["ext"] >> part) & 1:
                child = decode_node(memory[level].get(node["child"] + rank, 0))
                if child["int"] == 0 and child["ext"] == 0:
                    problems.append(f"empty node at level {level + 1}")
                visit(level + 1, child, (path << STRIDE) | part)
                rank += 1

    visit(1, root, 0)
    return routes, blocks, problems


def check_blocks(blocks):
    """Blocks in use are aligned, inside their bank and never overlap."""
    problems = []
    by_bank = {}
    for bank, base, size in blocks:
        depth = RESULT_DEPTH if bank == MEM_ROUTE_RESULT else BANK_DEPTH[bank - 1]
        if base % size or base + size > depth:
            problems.append(f"block {base}+{size} misplaced in memory {bank}")
        by_bank.setdefault(bank, []).append((base, size))
    for bank, spans in by_bank.items():
        spans.sort()
        for (base_a, size_a), (base_b, _) in zip(spans, spans[1:]):
            if base_a + size_a > base_b:
                problems.append(f"blocks {base_a} and {base_b} overlap in memory {bank}")
    return problems


# FABRIC EMULATOR
class Fabric:
    """Ordered maintenance accesses performed by bubbles that walk the stages."""

    def __init__(self, dut, rng, extra_bubble=0.0, ready_prob=1.0, queue_depth=8):
        self.dut = dut
        self.rng = rng
        self.extra_bubble = extra_bubble
        self.ready_prob = ready_prob
        self.queue_depth = queue_depth
        self.memory = {m: {} for m in MEM_STAGE}
        self.uncorr = set()
        self.bubbles = deque()
        self.next_seq = 1
        self.keys = 0
        self.queue = deque()
        self.min_seq = 0
        self.retired = 0
        self.responses = deque()
        self.cycle = 0
        self.accesses = []
        self.errors = []
        self.command_index = 0
        self.perform_hook = None
        self.driven = {}

    async def run(self):
        dut = self.dut
        for name in ("fabric_route_req_ready", "fabric_req_perf", "fabric_req_rsp",
                     "fabric_req_retired_seq"):
            getattr(dut, name).value = 0
            self.driven[name] = 0
        while True:
            await FallingEdge(dut.clk)
            self.step()

    def step(self):
        dut = self.dut
        self.cycle += 1
        pending = int(dut.update_intake_pending.value) or bool(self.queue)

        # bubble or key at stage 0
        if self.cycle % 8 == 7 and pending or self.rng.random() < self.extra_bubble:
            self.bubbles.append((self.next_seq, self.cycle, self.keys))
            self.next_seq = (self.next_seq + 1) & 0xFFFF
        else:
            self.keys += 1

        # perform the head
        perf = 0
        if self.queue:
            req = self.queue[0]
            stage = MEM_STAGE[req["mem"]]
            for seq, birth, key_num in self.bubbles:
                if self.cycle - birth == stage and seq_ge(seq, self.min_seq):
                    self.queue.popleft()
                    self.min_seq = seq
                    self.perform(req, seq)
                    perf = encode_perf(req["write"], req["commit"], seq, key_num)
                    break

        # retire
        while self.bubbles and self.cycle - self.bubbles[0][1] >= STAGE_RETIRE:
            self.retired = self.bubbles.popleft()[0]
        if not self.queue and seq_ge(self.retired, self.min_seq):
            self.min_seq = self.retired

        rsp = 0
        if self.responses and self.responses[0][0] <= self.cycle:
            rsp = self.responses.popleft()[1]

        # request port
        ready = len(self.queue) < self.queue_depth and self.rng.random() < self.ready_prob
        if ready and int(dut.route_fabric_req_valid.value):
            req = decode_req(dut.route_fabric_req.value.to_unsigned())
            if req["requester"] != REQ_ROUTE or req["raw"] or req["clear"] or req["flip"] or \
                    req["mem"] not in MEM_STAGE:
                self.errors.append(f"bad request {req}")
            req["command"] = self.command_index
            self.queue.append(req)
        self.drive("fabric_route_req_ready", int(ready))
        self.drive("fabric_req_perf", perf)
        self.drive("fabric_req_rsp", rsp)
        self.drive("fabric_req_retired_seq", self.retired)

    def drive(self, name, value):
        # A driven input holds its value, so only changes are written
        if self.driven.get(name) != value:
            getattr(self.dut, name).value = value
            self.driven[name] = value

    def perform(self, req, seq):
        mem, addr = req["mem"], req["addr"]
        if self.perform_hook:
            self.perform_hook(req)
        self.accesses.append((self.cycle, seq, req["write"], req["commit"], mem, addr,
                              req["command"], req["wdata"]))
        if req["write"]:
            self.memory[mem][addr] = req["wdata"]
            self.uncorr.discard((mem, addr))
        else:
            data = self.memory[mem].get(addr, 0)
            uncorr = int((mem, addr) in self.uncorr)
            if uncorr:
                data ^= 0x5
            self.responses.append((self.cycle + 2, encode_rsp(mem, addr, data, uncorr)))

    def clear(self):
        """Reset of the whole block: the init engine clears every table."""
        self.memory = {m: {} for m in MEM_STAGE}
        self.uncorr.clear()
        self.queue.clear()
        self.responses.clear()
        self.bubbles.clear()
        self.next_seq = 1
        self.min_seq = 0
        self.retired = 0


# COMMAND DRIVER
class Engine:
    def __init__(self, dut, fabric):
        self.dut = dut
        self.fabric = fabric
        self.tag = 0
        self.busy_cycles = []
        self.done_cycles = []

    async def reset(self, ready_limit=2000):
        dut = self.dut
        dut.rst_n.value = 0
        dut.host_route_cmd_valid.value = 0
        dut.host_route_cmd.value = 0
        dut.fabric_init_done.value = 0
        for _ in range(5):
            await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        for _ in range(ready_limit):
            await FallingEdge(dut.clk)
            if int(dut.update_fabric_ready.value):
                break
        assert int(dut.update_fabric_ready.value), "allocators never became ready"
        dut.fabric_init_done.value = 1
        await FallingEdge(dut.clk)

    def free_words(self):
        flat = self.dut.alloc_free_flat.value.to_unsigned()
        return [(flat >> (32 * i)) & mask(32) for i in range(11)]

    async def command(self, opcode, family, vrf, length, prefix, result=0):
        """Run one command and return its status. Records the clocks from acceptance to the
        done pulse and to the engine's next ready."""
        dut = self.dut
        self.tag = (self.tag + 1) & 0xFFFF
        dut.host_route_cmd.value = encode_cmd(opcode, self.tag, family, vrf, length, prefix,
                                              result)
        dut.host_route_cmd_valid.value = 1
        for _ in range(20000):
            if int(dut.route_host_cmd_ready.value):
                break
            await FallingEdge(dut.clk)
        assert int(dut.route_host_cmd_ready.value), "engine never took the command"
        accepted = self.fabric.cycle
        self.fabric.command_index += 1
        await FallingEdge(dut.clk)
        dut.host_route_cmd_valid.value = 0
        status = None
        for _ in range(40000):
            if int(dut.route_host_done_valid.value):
                assert status is None, "second done pulse"
                status = int(dut.route_host_done_status.value)
                self.done_cycles.append(self.fabric.cycle - accepted)
            if status is not None and int(dut.route_host_cmd_ready.value):
                self.busy_cycles.append(self.fabric.cycle - accepted)
                await self.drain()
                return status
            await FallingEdge(dut.clk)
        raise AssertionError("command never completed")

    def command_accesses(self):
        return [a for a in self.fabric.accesses if a[6] == self.fabric.command_index]

    async def drain(self):
        """Wait until every accepted request was performed and answered."""
        for _ in range(5000):
            if not self.fabric.queue and not self.fabric.responses:
                return
            await FallingEdge(self.dut.clk)
        raise AssertionError("fabric queue never drained")

    async def settle(self, limit=5000):
        """Wait until the engine is idle and the reclaim queue is empty, plus the few clocks
        an allocator takes to book a freed block."""
        quiet = 0
        for _ in range(limit):
            await FallingEdge(self.dut.clk)
            if not int(self.dut.update_intake_pending.value) and not self.fabric.queue:
                quiet += 1
                if quiet == 16:
                    return
            else:
                quiet = 0
        raise AssertionError("engine never settled")


def random_route(rng, family, length):
    if family == FAMILY_IPV4:
        base = rng.choice([0x0A000000, 0xC0A80000, 0xAC100000])
        prefix = base | rng.getrandbits(16) if rng.random() < 0.8 else rng.getrandbits(32)
    else:
        base = rng.choice([0x20010DB8, 0x2A001450]) << 96
        prefix = base | (rng.getrandbits(32) << 64) | rng.getrandbits(64)
    return prefix


def new_rng(seed):
    return random.Random(seed)
