"""ACL walker, version switch and ACL command executor against the walk model."""

import os
import random
from collections import Counter, deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge

import acl_layout as A
import secded_ref
from acl_walk_model import AclTables, acl_key, check_command, walk

WALK_STAGE = 32  # StageAclLane
ROOT_STAGE = 5  # StageAclRoot
LEVEL_CYCLES = 3
NUM_PROFILE = 64
IPV4_TABLES = (0, 2, 4)
IPV6_TABLES = (1, 3, 5)
INVALID_TABLES = (6, 7)  # 6 gets an invalid root, 7 is never written

# Added to every test's fixed seed, for extra runs by hand
SEED_OFFSET = int(os.environ.get("UARU_ACL_SEED", "0"))


def address_stage(level):
    """Stage in which a level's bank address is presented, one before its access stage."""
    return ROOT_STAGE + (level - 1) * LEVEL_CYCLES - 1


class TreeBuilder:
    """Random tree of one table and version inside its own share of each node bank."""

    def __init__(self, rng, ipv6, region, internal_prob=0.5):
        self.rng = rng
        self.ipv6 = ipv6
        self.free = {level: region[0] for level in range(2, A.ACL_LEVELS + 1)}
        self.end = region[1]
        self.internal_prob = internal_prob
        self.writes = []  # (level, addr, word), children before parents

    def alloc(self, level, size):
        base = self.free[level]
        if base + size > self.end:
            return None
        self.free[level] = base + size
        return base

    def leaf(self):
        rng = self.rng
        slots = rng.sample(range(8 if self.ipv6 else 16), rng.randint(0, 8))
        return A.LEAF.pack(reserved=rng.getrandbits(35) if rng.random() < 0.2 else 0,
                           slot_mask=sum(1 << s for s in slots), row=rng.randrange(A.ACL_ROWS),
                           kind=A.NODE_LEAF)

    def cut(self, width):
        rng = self.rng
        if width == 0 and rng.random() < 0.3:
            # an unused cut: its field and offset are ignored
            return A.CUT.pack(field=rng.randrange(8), offset=rng.randrange(128), width=0)
        field = rng.randrange(8)
        field_width = A.FIELD_WIDTH[field]
        if field in (A.F_SRC_ADDR, A.F_DST_ADDR) and not self.ipv6 and rng.random() < 0.85:
            field_width = 32
        offset = rng.randint(0, min(127, field_width - width))
        return A.CUT.pack(field=field, offset=offset, width=width)

    def split(self, total):
        rng = self.rng
        a = rng.randint(0, total)
        b = rng.randint(0, total - a)
        widths = [a, b, total - a - b]
        rng.shuffle(widths)
        return widths

    def internal(self, level, widths):
        base = self.alloc(level + 1, 1 << sum(widths))
        if base is None:
            return None
        for index in range(1 << sum(widths)):
            self.writes.append((level + 1, base + index, self.node(level + 1)))
        return A.INTERNAL.pack(
            reserved=self.rng.getrandbits(8) if self.rng.random() < 0.2 else 0, child_base=base,
            cut0=self.cut(widths[0]), cut1=self.cut(widths[1]), cut2=self.cut(widths[2]),
            kind=A.NODE_INTERNAL)

    def node(self, level):
        rng = self.rng
        choice = rng.random()
        if level < A.ACL_LEVELS and choice < self.internal_prob:
            total = rng.choices([0, 1, 2, 3, 4], weights=[1, 8, 5, 2, 1])[0]
            word = self.internal(level, self.split(total))
            if word is not None:
                return word
        if choice < self.internal_prob + (1 - self.internal_prob) * 0.3:
            return rng.getrandbits(62) << 2 if rng.random() < 0.1 else 0  # empty, junk ignored
        return self.leaf()

    def root(self, root_node=None):
        rng = self.rng
        kind = rng.getrandbits(1)
        index = rng.randrange(A.GROUP_DEPTH if kind else A.NEXT_HOP_DEPTH)
        action = A.ACTION.pack(deny=rng.getrandbits(1), redirect=rng.getrandbits(1),
                               count=rng.getrandbits(1), qos=rng.getrandbits(4),
                               kind=kind, index=index)
        node = root_node if root_node is not None else self.node(1)
        return A.ROOT.pack(valid=1, family=int(self.ipv6), default_action=action, node=node)


class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed + SEED_OFFSET)
        self.tables = AclTables()
        self.timeline = deque()  # (key_num, action) in perform order
        self.in_flight = deque()  # (accept cycle, key_num, key)
        self.observed_reads = {}  # (cycle, level) -> addr
        self.pending_write = None
        self.cycle = 0
        self.keys_accepted = 0
        self.keys_checked = 0
        self.key_prob = 1.0
        self.stats = {"leaf_level": set(), "error": 0, "empty": 0, "disabled": 0,
                      "invalid_root": 0, "family_error": 0, "max_reads": 0, "forced": 0}
        self.ecc_uncorr = 0
        self.ecc_corr = 0
        self.expected_uncorr_reads = 0
        self.expected_corr_reads = 0
        self.profiles = [self.random_profile() for _ in range(NUM_PROFILE)]
        self.posts = deque()
        self.last_read = Counter()  # ((level, address), error) of the last word each key read
        self.running = True
        self.paused = False

    # SETUP
    def random_profile(self):
        rng = self.rng
        return {
            "port_class": rng.getrandbits(8),
            "acl6_table": rng.choice(IPV6_TABLES * 3 + INVALID_TABLES + (0,)),
            "acl6_enable": int(rng.random() < 0.9),
            "acl4_table": rng.choice(IPV4_TABLES * 3 + INVALID_TABLES + (1,)),
            "acl4_enable": int(rng.random() < 0.9),
            "route_enable": rng.getrandbits(1), "vrf_override": rng.getrandbits(1),
            "vrf": rng.getrandbits(8),
        }

    async def start(self):
        dut = self.dut
        Clock(dut.clk, 10, unit="ns").start()
        dut.rst_n.value = 0
        dut.s_key_axis_tvalid.value = 0
        dut.s_key_axis_tdata.value = 0
        dut.tb_intake_pending.value = 0
        dut.scrub_intake_request.value = 0
        dut.scrub_intake_force.value = 0
        dut.acl_start.value = 0
        dut.acl_cmd.value = 0
        dut.writer_start.value = 0
        dut.writer_cmd.value = 0
        flat = 0
        for index, profile in enumerate(self.profiles):
            flat |= A.PROFILE.pack(**profile) << (32 * index)
        dut.profile_flat.value = flat
        await ClockCycles(dut.clk, 5)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        for _ in range(5000):
            await FallingEdge(dut.clk)
            if int(dut.init_done.value):
                break
        assert int(dut.init_done.value), "init never finished"
        cocotb.start_soon(self.clock_loop())

    def new_key(self):
        rng = self.rng
        key = {name: rng.getrandbits(width) for name, width in A.KEY.fields}
        key["reserved"] = 0
        return key

    # CYCLE LOOP
    async def clock_loop(self):
        dut = self.dut
        key = None
        while self.running:
            await FallingEdge(dut.clk)
            self.cycle += 1
            if self.paused:
                key = None
                continue
            self.check_perf()
            self.check_posts()
            self.collect_reads()
            self.check_output()
            self.count_ecc()
            self.stats["forced"] += int(dut.intake_csr_bubble_forced.value)
            if key is None and self.rng.random() < self.key_prob:
                key = self.new_key()
            if key is not None:
                dut.s_key_axis_tvalid.value = 1
                dut.s_key_axis_tdata.value = A.KEY.pack(**key)
                if int(dut.s_key_axis_tready.value):
                    self.in_flight.append((self.cycle, self.keys_accepted, key))
                    self.keys_accepted += 1
                    key = None
            else:
                dut.s_key_axis_tvalid.value = 0

    def check_perf(self):
        perf = A.MAINT_PERF.unpack(int(self.dut.perf.value))
        if not perf["valid"] or not perf["write"]:
            return
        assert perf["requester"] in (A.REQ_ACL, A.REQ_HOST), perf
        assert self.pending_write is not None, f"cycle {self.cycle}: unexpected write {perf}"
        if self.timeline:
            assert perf["key_num"] >= self.timeline[-1][0], "commit points out of order"
        self.timeline.append((perf["key_num"], self.pending_write))
        self.pending_write = None

    def check_posts(self):
        dut = self.dut
        if int(dut.acl_req_valid.value) and int(dut.acl_req_ready.value):
            req = A.MAINT_REQ.unpack(int(dut.acl_req.value))
            assert self.posts, f"cycle {self.cycle}: post with no command expecting one"
            mem, addr, data = self.posts.popleft()
            assert (req["requester"], req["write"], req["commit"], req["raw"]) == (
                A.REQ_ACL, 1, 1, 0), req
            assert (req["mem"], req["addr"], req["wdata"]) == (mem, addr, data), (
                f"posted {req['mem']}/{req['addr']:#x}/{req['wdata']:#x}, "
                f"expected {mem}/{addr:#x}/{data:#x}")

    def collect_reads(self):
        dut = self.dut
        enables = int(dut.read_en.value)
        if not enables:
            return
        addrs = int(dut.read_addr.value)
        for level in range(1, A.ACL_LEVELS + 1):
            if enables >> (level - 1) & 1:
                addr = (addrs >> (12 * (level - 1))) & 0xFFF
                self.observed_reads[(self.cycle, level)] = addr

    def count_ecc(self):
        dut = self.dut
        valid = int(dut.ecc_valid.value)
        uncorr = int(dut.ecc_uncorr.value)
        self.ecc_uncorr += bin(valid & uncorr).count("1")
        self.ecc_corr += bin(valid & ~uncorr).count("1")

    def check_output(self):
        out = A.WALK_OUT.unpack(int(self.dut.walk_out.value))
        key_out = A.ACL_KEY.unpack(out["key"])
        slot = A.SLOT.unpack(key_out["slot"])
        if not (slot["valid"] and slot["key"]):
            return
        assert self.in_flight, f"cycle {self.cycle}: walker output with no key in flight"
        accept_cycle, key_num, key = self.in_flight.popleft()
        assert self.cycle - accept_cycle == WALK_STAGE, (
            f"key {key_num} left after {self.cycle - accept_cycle} cycles")
        assert slot["key_num"] == key_num & 0xFFFFFFFF, f"key_num {slot['key_num']} != {key_num}"
        while self.timeline and self.timeline[0][0] <= key_num:
            self.tables.apply(self.timeline.popleft()[1])
        fields = acl_key(key, self.profiles[key["ingress_class"]], self.tables.versions)
        expected, reads = walk(fields, self.tables)
        for name, value in fields.items():
            assert key_out[name] == value, (
                f"key {key_num}: key field {name} {key_out[name]:#x} expected {value:#x}")
        for name, value in expected.items():
            assert out[name] == value, (
                f"key {key_num}: {name} {out[name]:#x} expected {value:#x}, fields {fields}, "
                f"reads {reads}")
        for level in range(1, A.ACL_LEVELS + 1):
            cycle = accept_cycle + address_stage(level)
            observed = self.observed_reads.pop((cycle, level), None)
            wanted = [addr for lvl, addr in reads if lvl == level]
            wanted = wanted[0] if wanted else None
            assert observed == wanted, (
                f"key {key_num}: level {level} read {observed} expected {wanted}")
        for level, addr in reads:
            kind = self.tables.read(A.level_mem(level), addr)[1]
            self.expected_uncorr_reads += kind == "double"
            self.expected_corr_reads += kind == "single"
        self.keys_checked += 1
        self.record_stats(fields, expected, reads)

    def record_stats(self, fields, expected, reads):
        stats = self.stats
        stats["max_reads"] = max(stats["max_reads"], len(reads))
        if reads:
            self.last_read[(reads[-1], expected["error"])] += 1
        if not fields["enable"]:
            stats["disabled"] += 1
        elif expected["error"]:
            stats["error"] += 1
            if expected["apply"] and len(reads) == 1:
                stats["family_error"] += 1
        elif not expected["apply"]:
            stats["invalid_root"] += 1
        elif expected["leaf"]:
            stats["leaf_level"].add(len(reads))
        else:
            stats["empty"] += 1

    # COMMANDS
    async def acl_command(self, cmd_word, expect_bad=None):
        dut = self.dut
        bad, write = check_command(cmd_word)
        if expect_bad is not None:
            assert bad == expect_bad, f"model says bad={bad} for {cmd_word:#x}"
        if not bad:
            if write[0] == "version":
                self.pending_write = write
                self.posts.append((A.MEM_ACL_VERSION, write[1], 0))
            else:
                self.pending_write = ("word",) + write + (None,)
                self.posts.append(write)
        else:
            self.pending_write = None
        await FallingEdge(dut.clk)
        dut.tb_intake_pending.value = 1
        dut.acl_start.value = 1
        dut.acl_cmd.value = cmd_word
        await FallingEdge(dut.clk)
        dut.acl_start.value = 0
        for _ in range(400):
            if int(dut.acl_done.value):
                break
            await FallingEdge(dut.clk)
        assert int(dut.acl_done.value), "ACL command never completed"
        status = int(dut.acl_status.value)
        data = int(dut.acl_data.value)
        dut.tb_intake_pending.value = 0
        assert status == (A.ST_BAD_COMMAND if bad else A.ST_OK), (
            f"status {status} for command {cmd_word:#x}, model bad={bad}")
        assert self.pending_write is None, "command completed before its write was performed"
        assert not self.posts, "command completed without posting"
        return status, data

    async def mem_write_raw(self, mem, addr, width, data, flips):
        """MEM_WRITE with check bits as given, flipping data bits after encoding."""
        dut = self.dut
        check = secded_ref.encode(data, width)
        stored = data
        for bit in flips:
            stored ^= 1 << bit
        kind = {0: None, 1: "single", 2: "double"}[len(flips)]
        payload = A.MEM_CMD.pack(data=stored, encode=0, check=check, addr=addr, mem=mem)
        self.pending_write = ("word", mem, addr, data, kind)
        await FallingEdge(dut.clk)
        dut.tb_intake_pending.value = 1
        dut.writer_start.value = 1
        dut.writer_cmd.value = A.command(A.OP_MEM_WRITE, payload, beats=5)
        await FallingEdge(dut.clk)
        dut.writer_start.value = 0
        for _ in range(400):
            if int(dut.writer_done.value):
                break
            await FallingEdge(dut.clk)
        assert int(dut.writer_done.value), "MEM_WRITE never completed"
        assert int(dut.writer_status.value) == A.ST_OK
        dut.tb_intake_pending.value = 0
        assert self.pending_write is None

    async def write_tree(self, builder, table, version, root_word):
        writes = list(builder.writes)
        for level, addr, word in writes:
            payload = A.NODE_CMD.pack(node=word, addr=addr, level=level)
            await self.acl_command(A.command(A.OP_ACL_NODE, payload, beats=2), expect_bad=False)
        payload = A.ROOT_CMD.pack(root=root_word, version=version, table_id=table)
        await self.acl_command(A.command(A.OP_ACL_ROOT, payload, beats=2), expect_bad=False)

    async def switch(self, table):
        old = self.dut.acl_version.value.to_unsigned() >> table & 1
        payload = A.SWITCH_CMD.pack(table_id=table)
        _, data = await self.acl_command(A.command(A.OP_ACL_SWITCH, payload), expect_bad=False)
        assert data == old ^ 1, f"switch of table {table} returned {data}, was {old}"

    async def reset(self, command=None):
        """Reset with keys in flight and, if given, a command running; then check a clean start."""
        dut = self.dut
        task = cocotb.start_soon(self.acl_command(command)) if command is not None else None
        await ClockCycles(dut.clk, 3)
        assert self.in_flight, "no key in flight at reset"
        self.paused = True
        if task is not None:
            task.cancel()
        await FallingEdge(dut.clk)
        dut.rst_n.value = 0
        dut.acl_start.value = 0
        dut.writer_start.value = 0
        dut.tb_intake_pending.value = 0
        dut.s_key_axis_tvalid.value = 1
        dut.s_key_axis_tdata.value = A.KEY.pack(**self.new_key())
        await ClockCycles(dut.clk, 3)
        await FallingEdge(dut.clk)
        assert int(dut.s_key_axis_tready.value) == 0
        dut.rst_n.value = 1
        await FallingEdge(dut.clk)
        assert int(dut.s_key_axis_tready.value) == 0, "tready in the first cycle after reset"
        assert A.SLOT.unpack(int(dut.intake_fabric_slot_s1.value))["valid"] == 0
        assert int(dut.acl_version.value) == 0, "version bits survived the reset"
        assert not int(dut.acl_done.value), "ACL command done after reset"
        self.tables = AclTables()
        self.timeline.clear()
        self.in_flight.clear()
        self.observed_reads.clear()
        self.posts.clear()
        self.pending_write = None
        self.keys_accepted = 0
        for _ in range(5000):
            await FallingEdge(dut.clk)
            assert int(dut.s_key_axis_tready.value) == 0 or int(dut.init_done.value)
            if int(dut.init_done.value):
                break
        assert int(dut.init_done.value), "init never finished after reset"
        self.paused = False

    async def settle(self, cycles=80):
        await ClockCycles(self.dut.clk, cycles)

    async def drain(self):
        dut = self.dut
        self.key_prob = 0.0
        for _ in range(200):
            await FallingEdge(dut.clk)
            if not self.in_flight:
                break
        await ClockCycles(dut.clk, 10)
        assert not self.in_flight, f"{len(self.in_flight)} keys never left the walker"
        assert not self.observed_reads, (
            f"reads that belong to no key: {sorted(self.observed_reads.items())[:5]}")
        self.running = False
        await ClockCycles(dut.clk, 2)


def region(index, count):
    size = A.NODE_DEPTH // count
    return (index * size, (index + 1) * size)


@cocotb.test()
async def test_random_trees(dut):
    """Random trees of both families written under traffic, a version switch, ECC errors."""
    bench = Bench(dut, 11)
    await bench.start()
    rng = bench.rng
    trees = len(IPV4_TABLES + IPV6_TABLES) * 2
    slot = 0
    roots = {}

    # Version 0 trees, written while keys flow
    for table in IPV4_TABLES + IPV6_TABLES:
        builder = TreeBuilder(rng, table in IPV6_TABLES, region(slot, trees))
        slot += 1
        root = builder.root()
        roots[(table, 0)] = (builder, root)
        await bench.write_tree(builder, table, 0, root)
    invalid_root = A.ROOT.pack(valid=0, family=0, default_action=rng.getrandbits(25),
                               node=rng.getrandbits(64))
    payload = A.ROOT_CMD.pack(root=invalid_root, version=0, table_id=6)
    await bench.acl_command(A.command(A.OP_ACL_ROOT, payload, beats=2), expect_bad=False)
    await bench.settle(400)

    # Version 1 trees in free space, then the switches
    for table in IPV4_TABLES + IPV6_TABLES:
        builder = TreeBuilder(rng, table in IPV6_TABLES, region(slot, trees), internal_prob=0.6)
        slot += 1
        root = builder.root()
        roots[(table, 1)] = (builder, root)
        await bench.write_tree(builder, table, 1, root)
    for table in IPV4_TABLES + IPV6_TABLES:
        await bench.switch(table)
        await bench.settle(rng.randrange(0, 40))
    await bench.settle(300)

    # Errors: a double-bit error in a node of a live tree and in a root, a single-bit error
    # Level 2 and 3 words are met often, so the errors there are read many times
    live = [(level, addr) for table in IPV4_TABLES + IPV6_TABLES
            for level, addr, word in roots[(table, 1)][0].writes
            if word & 3 != A.NODE_EMPTY and level <= 3]
    rng.shuffle(live)
    for (level, addr), flips in zip(live[:4], ([3, 40], [7], [0, 63], [12])):
        value = bench.tables.read(A.level_mem(level), addr)[0]
        await bench.mem_write_raw(A.level_mem(level), addr, A.NODE_WIDTH, value, flips)
    for table, flips in ((IPV4_TABLES[0], [5, 80]), (IPV6_TABLES[1], [33])):
        root_addr = table * 2 + 1
        value = bench.tables.read(A.MEM_ACL_ROOT, root_addr)[0]
        await bench.mem_write_raw(A.MEM_ACL_ROOT, root_addr, A.ROOT_WIDTH, value, flips)
    await bench.settle(1500)
    while bench.keys_checked < 8000:
        await bench.settle(100)
    await bench.drain()

    stats = bench.stats
    dut._log.info("checked %d keys, stats %s, ecc corrected %d uncorrectable %d",
                  bench.keys_checked, stats, bench.ecc_corr, bench.ecc_uncorr)
    assert bench.keys_checked == bench.keys_accepted
    assert bench.ecc_uncorr == bench.expected_uncorr_reads
    assert bench.ecc_corr == bench.expected_corr_reads
    assert bench.expected_uncorr_reads > 0 and bench.expected_corr_reads > 0
    for name in ("error", "empty", "disabled", "invalid_root", "family_error"):
        assert stats[name] > 0, f"no key of kind {name}"
    assert len(stats["leaf_level"]) >= 4, f"leaves met at read counts {stats['leaf_level']}"


@cocotb.test()
async def test_deep_and_wide(dut):
    """Chains to level 9, a leaf at every level, and a node with cuts of 8 bits in total."""
    bench = Bench(dut, 12)
    rng = bench.rng
    # IPv4 keys use tables 0 and 2 and the one-leaf tables 8 to 16, IPv6 keys tables 1 and 3
    ipv4_tables = [0, 2] + list(range(8, 17))
    for index, profile in enumerate(bench.profiles):
        profile.update(acl4_enable=1, acl4_table=ipv4_tables[index % len(ipv4_tables)],
                       acl6_enable=1, acl6_table=1 + 2 * (index % 2))
    await bench.start()

    # IPv4 table 0: a chain down to level 9 whose siblings are leaves or empty. Two levels
    # split on one bit, the others have no cut bits at all.
    builder = TreeBuilder(rng, False, (0, 16))
    chain = builder.leaf()
    for level in range(A.ACL_LEVELS, 2, -1):
        base = builder.alloc(level, 2)
        builder.writes.append((level, base, chain))
        builder.writes.append((level, base + 1, builder.leaf() if level % 2 else 0))
        width = 1 if level in (4, 7) else 0
        chain = A.INTERNAL.pack(child_base=base, cut0=builder.cut(0), cut1=builder.cut(width),
                                cut2=builder.cut(0), kind=A.NODE_INTERNAL)

    # IPv4 table 2: 256 children in level 2 from cuts of 3, 3 and 2 bits. Child 0 is the
    # chain's level 2 node, which table 0 reaches with no cut bits. Child j - 1 starts a
    # path with no cut bits to a leaf in level j, which table 7 + j reaches.
    builder.writes.append((2, 0, chain))
    for leaf_level in range(2, A.ACL_LEVELS + 1):
        word = builder.leaf()
        for level in range(leaf_level, 2, -1):
            addr = builder.alloc(level, 1)
            builder.writes.append((level, addr, word))
            word = A.INTERNAL.pack(child_base=addr, kind=A.NODE_INTERNAL)
        builder.writes.append((2, leaf_level - 1, word))
    for index in range(A.ACL_LEVELS, 256):
        builder.writes.append((2, index, builder.leaf()))
    for level, addr, word in builder.writes:
        payload = A.NODE_CMD.pack(node=word, addr=addr, level=level)
        await bench.acl_command(A.command(A.OP_ACL_NODE, payload, beats=2), expect_bad=False)
    to_chain = A.INTERNAL.pack(child_base=0, kind=A.NODE_INTERNAL)
    wide = A.INTERNAL.pack(child_base=0, cut0=builder.cut(3), cut1=builder.cut(3),
                           cut2=builder.cut(2), kind=A.NODE_INTERNAL)
    roots = [(0, to_chain), (2, wide), (8, builder.leaf())]
    roots += [(7 + level, A.INTERNAL.pack(child_base=level - 1, kind=A.NODE_INTERNAL))
              for level in range(2, A.ACL_LEVELS + 1)]
    for table, node in roots:
        payload = A.ROOT_CMD.pack(root=builder.root(node), table_id=table)
        await bench.acl_command(A.command(A.OP_ACL_ROOT, payload, beats=2), expect_bad=False)

    # IPv6 table 1: a root leaf
    builder6 = TreeBuilder(rng, True, (16, 32))
    await bench.write_tree(builder6, 1, 0, builder6.root(builder6.leaf()))

    # IPv6 table 3 shares nothing: one cut of 8 bits over the destination port
    single = A.INTERNAL.pack(child_base=0, cut0=A.CUT.pack(field=A.F_DST_PORT, offset=8, width=8),
                             kind=A.NODE_INTERNAL)
    payload = A.ROOT_CMD.pack(root=A.ROOT.pack(valid=1, family=1, node=single), table_id=3)
    await bench.acl_command(A.command(A.OP_ACL_ROOT, payload, beats=2), expect_bad=False)
    await bench.settle(2000)
    await bench.drain()
    dut._log.info("checked %d keys, stats %s", bench.keys_checked, bench.stats)
    assert bench.keys_checked > 2000
    assert bench.stats["max_reads"] == A.ACL_LEVELS, "no key reached level 9"
    assert bench.stats["leaf_level"] == set(range(1, A.ACL_LEVELS + 1)), bench.stats["leaf_level"]


def random_cut(rng):
    return A.CUT.pack(field=rng.randrange(8), offset=rng.randrange(128), width=rng.randrange(16))


def random_internal(rng):
    return A.INTERNAL.pack(reserved=rng.getrandbits(8), child_base=rng.randrange(4096),
                           cut2=random_cut(rng), cut1=random_cut(rng), cut0=random_cut(rng),
                           kind=A.NODE_INTERNAL)


def random_leaf(rng, bits=None):
    mask = rng.getrandbits(16) if bits is None else sum(
        1 << s for s in rng.sample(range(16), bits))
    return A.LEAF.pack(reserved=rng.getrandbits(35), slot_mask=mask,
                       row=rng.randrange(2048 if rng.random() < 0.3 else A.ACL_ROWS),
                       kind=A.NODE_LEAF)


def random_action(rng):
    return A.ACTION.pack(deny=rng.getrandbits(1), redirect=rng.getrandbits(1),
                         count=rng.getrandbits(1), qos=rng.getrandbits(4), kind=rng.randrange(4),
                         index=rng.getrandbits(16))


def random_rule(rng, layout, max_len):
    fields = {name: rng.getrandbits(width) for name, width in layout.fields}
    fields["valid"] = int(rng.random() < 0.8)
    fields["action"] = random_action(rng)
    for name in ("src_len", "dst_len"):
        fields[name] = rng.randint(0, max_len + 2) if rng.random() < 0.9 else fields[name]
    if layout is A.RULE6:
        fields["reserved"] = rng.getrandbits(60)
    return layout.pack(**fields)


def random_command(rng):
    kind = rng.randrange(4)
    if kind == 0:
        node = rng.choice([random_internal(rng), random_leaf(rng), random_leaf(rng, 8),
                           rng.getrandbits(64)])
        payload = A.NODE_CMD.pack(node=node, reserved_20=rng.getrandbits(44),
                                  addr=rng.randrange(A.NODE_DEPTH + 8), level=rng.randrange(16),
                                  reserved_4=rng.getrandbits(4), unused=rng.getrandbits(480))
        return A.command(A.OP_ACL_NODE, payload, beats=2)
    if kind == 1:
        node = rng.choice([random_internal(rng), random_leaf(rng), 0, rng.getrandbits(64)])
        root = A.ROOT.pack(valid=int(rng.random() < 0.85), family=rng.getrandbits(1),
                           default_action=random_action(rng), node=node)
        payload = A.ROOT_CMD.pack(root=root, version=rng.getrandbits(1),
                                  table_id=rng.randrange(8, 64), reserved_9=rng.getrandbits(87))
        return A.command(A.OP_ACL_ROOT, payload, beats=2)
    if kind == 2:
        family = rng.getrandbits(1)
        if family:
            word = random_rule(rng, A.RULE6, 128)
        else:
            word = random_rule(rng, A.RULE4, 32) | random_rule(rng, A.RULE4, 32) << 256
        payload = A.RULE_CMD.pack(word=word, family=family, row=rng.randrange(A.ACL_ROWS + 4),
                                  lane=rng.randrange(8), reserved_25=rng.getrandbits(71))
        return A.command(A.OP_ACL_RULE, payload, beats=5)
    payload = A.SWITCH_CMD.pack(table_id=rng.randrange(8, 64), unused=rng.getrandbits(602))
    return A.command(A.OP_ACL_SWITCH, payload)


def directed_bad_commands():
    """One command per format rule, each bad for that rule alone."""
    ok_internal = dict(child_base=16, cut0=A.CUT.pack(field=A.F_PROTO, offset=0, width=2),
                       kind=A.NODE_INTERNAL)

    def node_cmd(node, level=3, addr=5):
        return A.command(A.OP_ACL_NODE, A.NODE_CMD.pack(node=node, addr=addr, level=level),
                         beats=2)

    def root_cmd(root):
        return A.command(A.OP_ACL_ROOT, A.ROOT_CMD.pack(root=root, table_id=40), beats=2)

    def rule_cmd(word, family, row=3):
        return A.command(A.OP_ACL_RULE, A.RULE_CMD.pack(word=word, family=family, row=row,
                                                        lane=2), beats=5)

    good_leaf = A.LEAF.pack(slot_mask=0xFF, row=4, kind=A.NODE_LEAF)
    rule4 = dict(valid=1, src_len=32, dst_len=32)
    rule6 = dict(valid=1, src_len=128, dst_len=128)
    cases = {
        "level 1": node_cmd(good_leaf, level=1),
        "level 10": node_cmd(good_leaf, level=10),
        "level 0": node_cmd(good_leaf, level=0),
        "address": node_cmd(good_leaf, addr=A.NODE_DEPTH),
        "kind 3": node_cmd(3),
        "internal at level 9": node_cmd(A.INTERNAL.pack(**ok_internal), level=9),
        "address cut": node_cmd(A.INTERNAL.pack(**dict(
            ok_internal, cut0=A.CUT.pack(field=A.F_DST_ADDR, offset=121, width=8)))),
        "port cut": node_cmd(A.INTERNAL.pack(**dict(
            ok_internal, cut1=A.CUT.pack(field=A.F_SRC_PORT, offset=9, width=8)))),
        "protocol cut": node_cmd(A.INTERNAL.pack(**dict(
            ok_internal, cut2=A.CUT.pack(field=A.F_PROTO, offset=7, width=2)))),
        "DSCP cut": node_cmd(A.INTERNAL.pack(**dict(
            ok_internal, cut0=A.CUT.pack(field=A.F_DSCP, offset=3, width=4)))),
        "TCP flags cut": node_cmd(A.INTERNAL.pack(**dict(
            ok_internal, cut0=A.CUT.pack(field=A.F_TCP_FLAGS, offset=1, width=8)))),
        "port class cut": node_cmd(A.INTERNAL.pack(**dict(
            ok_internal, cut0=A.CUT.pack(field=A.F_PORT_CLASS, offset=8, width=1)))),
        "total width 9": node_cmd(A.INTERNAL.pack(**dict(
            ok_internal, child_base=0, cut0=A.CUT.pack(field=A.F_SRC_PORT, offset=0, width=5),
            cut1=A.CUT.pack(field=A.F_DST_PORT, offset=0, width=4)))),
        "one cut of 9": node_cmd(A.INTERNAL.pack(**dict(
            ok_internal, child_base=0, cut0=A.CUT.pack(field=A.F_SRC_ADDR, offset=0, width=9)))),
        "child block past the bank": node_cmd(A.INTERNAL.pack(**dict(
            ok_internal, child_base=A.NODE_DEPTH - 3))),
        "leaf row": node_cmd(A.LEAF.pack(slot_mask=1, row=A.ACL_ROWS, kind=A.NODE_LEAF)),
        "leaf of 9 slots": node_cmd(A.LEAF.pack(slot_mask=0x1FF, row=1, kind=A.NODE_LEAF)),
        "IPv6 root leaf slot 8": root_cmd(A.ROOT.pack(valid=1, family=1, node=A.LEAF.pack(
            slot_mask=0x100, row=1, kind=A.NODE_LEAF))),
        "root kind 3": root_cmd(A.ROOT.pack(valid=1, node=3)),
        "root default redirect kind 2": root_cmd(A.ROOT.pack(
            valid=1, default_action=A.ACTION.pack(redirect=1, kind=2))),
        "root default redirect kind 3": root_cmd(A.ROOT.pack(
            valid=1, default_action=A.ACTION.pack(redirect=1, kind=3))),
        "IPv4 source length 33": rule_cmd(A.RULE4.pack(**dict(rule4, src_len=33)), 0),
        "IPv4 destination length 33 high half": rule_cmd(
            A.RULE4.pack(**dict(rule4, dst_len=33)) << 256, 0),
        "IPv6 source length 129": rule_cmd(A.RULE6.pack(**dict(rule6, src_len=129)), 1),
        "IPv6 destination length 255": rule_cmd(A.RULE6.pack(**dict(rule6, dst_len=255)), 1),
        "IPv4 redirect kind 2": rule_cmd(A.RULE4.pack(**dict(
            rule4, action=A.ACTION.pack(redirect=1, kind=2))), 0),
        "IPv6 redirect kind 3": rule_cmd(A.RULE6.pack(**dict(
            rule6, action=A.ACTION.pack(redirect=1, kind=3))), 1),
        "rule row": rule_cmd(A.RULE4.pack(**rule4), 0, row=A.ACL_ROWS),
        "root default redirect past the next hops": root_cmd(A.ROOT.pack(
            valid=1, default_action=A.ACTION.pack(redirect=1, kind=0, index=A.NEXT_HOP_DEPTH))),
        "root default redirect past the groups": root_cmd(A.ROOT.pack(
            valid=1, default_action=A.ACTION.pack(redirect=1, kind=1, index=A.GROUP_DEPTH))),
        "IPv4 redirect past the groups": rule_cmd(A.RULE4.pack(**dict(
            rule4, action=A.ACTION.pack(redirect=1, kind=1, index=0xFFFF))) << 256, 0),
        "IPv6 redirect past the next hops": rule_cmd(A.RULE6.pack(**dict(
            rule6, action=A.ACTION.pack(redirect=1, kind=0, index=A.NEXT_HOP_DEPTH))), 1),
        "IPv4 counted rule past the counters": rule_cmd(A.RULE4.pack(**dict(
            rule4, rule_id=A.RULE_COUNTER_DEPTH, action=A.ACTION.pack(count=1))), 0),
        "IPv6 counted rule past the counters": rule_cmd(A.RULE6.pack(**dict(
            rule6, rule_id=(1 << 14) - 1, action=A.ACTION.pack(count=1))), 1),
    }
    good = {
        "leaf of 8 slots": node_cmd(good_leaf),
        "IPv6 root leaf low slots": root_cmd(A.ROOT.pack(valid=1, family=1, node=good_leaf)),
        "IPv4 root leaf high slots": root_cmd(A.ROOT.pack(valid=1, node=A.LEAF.pack(
            slot_mask=0xFF00, row=1, kind=A.NODE_LEAF))),
        "invalid root with junk": root_cmd(A.ROOT.pack(valid=0, node=3, default_action=A.ACTION.pack(
            redirect=1, kind=3))),
        "cut ending at the field top": node_cmd(A.INTERNAL.pack(**dict(
            ok_internal, child_base=0, cut0=A.CUT.pack(field=A.F_DST_ADDR, offset=120, width=8),
            cut1=A.CUT.pack(field=A.F_DSCP, offset=6, width=0)))),
        "child block ending at the bank top": node_cmd(A.INTERNAL.pack(**dict(
            ok_internal, child_base=A.NODE_DEPTH - 4))),
        "redirect kind 3 without redirect": rule_cmd(A.RULE4.pack(**dict(
            rule4, action=A.ACTION.pack(redirect=0, kind=3))), 0),
        "invalid rule with long prefixes": rule_cmd(A.RULE6.pack(src_len=200, dst_len=255), 1),
        "switch": A.command(A.OP_ACL_SWITCH, A.SWITCH_CMD.pack(table_id=63)),
        "redirect to the last next hop": rule_cmd(A.RULE4.pack(**dict(
            rule4, action=A.ACTION.pack(redirect=1, kind=0, index=A.NEXT_HOP_DEPTH - 1))), 0),
        "root redirect to the last group": root_cmd(A.ROOT.pack(
            valid=1, default_action=A.ACTION.pack(redirect=1, kind=1, index=A.GROUP_DEPTH - 1))),
        "target past the table without redirect": rule_cmd(A.RULE6.pack(**dict(
            rule6, action=A.ACTION.pack(redirect=0, kind=1, index=0xFFFF))), 1),
        "counted rule on the last counter": rule_cmd(A.RULE4.pack(**dict(
            rule4, rule_id=A.RULE_COUNTER_DEPTH - 1, action=A.ACTION.pack(count=1))), 0),
        "uncounted rule past the counters": rule_cmd(A.RULE6.pack(**dict(
            rule6, rule_id=(1 << 14) - 1, action=A.ACTION.pack(count=0))), 1),
    }
    return cases, good


@cocotb.test()
async def test_command_checks(dut):
    """Every format rule alone, then random commands, against the check model."""
    bench = Bench(dut, 13)
    await bench.start()
    bad_cases, good_cases = directed_bad_commands()
    for name, cmd in bad_cases.items():
        dut._log.info("bad case: %s", name)
        await bench.acl_command(cmd, expect_bad=True)
    for name, cmd in good_cases.items():
        dut._log.info("good case: %s", name)
        await bench.acl_command(cmd, expect_bad=False)
    rng = bench.rng
    counts = [0, 0]
    for _ in range(600):
        cmd = random_command(rng)
        status, _ = await bench.acl_command(cmd)
        counts[status == A.ST_BAD_COMMAND] += 1
    await bench.settle(100)
    await bench.drain()
    dut._log.info("random commands: %d OK, %d BAD_COMMAND", counts[0], counts[1])
    assert counts[0] > 100 and counts[1] > 100


@cocotb.test()
async def test_scrub_bubbles(dut):
    """A scrub force takes the next phase-7 slot, a scrub request takes none."""
    bench = Bench(dut, 14)
    await bench.start()
    await bench.settle(50)
    start_keys = bench.keys_accepted
    dut.scrub_intake_request.value = 1
    await bench.settle(800)
    assert bench.keys_accepted - start_keys >= 799, "a scrub request took key slots"
    assert bench.stats["forced"] == 0
    dut.scrub_intake_request.value = 0
    for pulse in range(20):
        await FallingEdge(dut.clk)
        before = bench.stats["forced"]
        dut.scrub_intake_force.value = 1
        await FallingEdge(dut.clk)
        dut.scrub_intake_force.value = 0
        await ClockCycles(dut.clk, 11)
        assert bench.stats["forced"] == before + 1, (
            f"force {pulse}: {bench.stats['forced'] - before} forced bubbles")
        await bench.settle(bench.rng.randrange(0, 30))
    assert bench.stats["forced"] == 20, f"{bench.stats['forced']} forced bubbles for 20 requests"
    await bench.drain()


@cocotb.test()
async def test_reset_in_traffic(dut):
    """Reset with keys in flight and a switch running, then a fresh tree and a key at once."""
    bench = Bench(dut, 15)
    await bench.start()
    rng = bench.rng
    builder = TreeBuilder(rng, False, (0, 64))
    await bench.write_tree(builder, 0, 1, builder.root())
    await bench.switch(0)
    await bench.settle(100)
    switch = A.command(A.OP_ACL_SWITCH, A.SWITCH_CMD.pack(table_id=0))
    await bench.reset(switch)
    # The memories were cleared again, so table 0 starts empty at version 0
    builder = TreeBuilder(rng, False, (64, 128))
    await bench.write_tree(builder, 0, 0, builder.root())
    await bench.switch(2)
    await bench.settle(1000)
    await bench.drain()
    assert bench.keys_checked > 500


@cocotb.test()
async def test_pointer_range(dut):
    """Words planted with MEM_WRITE that point past a bank: a child block that ends past the
    next bank, cuts wider than 8 bits and leaf rows past the lanes end the walk with an
    error and no read, while a block that ends exactly at the bank top is walked."""
    bench = Bench(dut, 16)
    for index, profile in enumerate(bench.profiles):
        profile.update(acl4_enable=1, acl4_table=2 * (index % 2), acl6_enable=1, acl6_table=1)
    await bench.start()
    builder = TreeBuilder(bench.rng, False, (0, 16))
    proto_cut = A.CUT.pack(field=A.F_PROTO, offset=0, width=2)
    top = A.NODE_DEPTH - 4

    # Table 0: a checked root whose block of four ends at the bank top, with planted children
    children = [
        A.LEAF.pack(slot_mask=0x3, row=A.ACL_ROWS - 1, kind=A.NODE_LEAF),
        A.LEAF.pack(slot_mask=0x3, row=A.ACL_ROWS, kind=A.NODE_LEAF),
        A.INTERNAL.pack(child_base=A.NODE_DEPTH - 1, cut0=A.CUT.pack(field=A.F_PROTO, offset=2,
                                                                     width=1),
                        kind=A.NODE_INTERNAL),
        A.INTERNAL.pack(child_base=0, cut0=A.CUT.pack(field=A.F_SRC_PORT, offset=0, width=5),
                        cut1=A.CUT.pack(field=A.F_DST_PORT, offset=0, width=4),
                        kind=A.NODE_INTERNAL),
    ]
    for offset, word in enumerate(children):
        await bench.mem_write_raw(A.level_mem(2), top + offset, A.NODE_WIDTH, word, [])
    root = A.INTERNAL.pack(child_base=top, cut0=proto_cut, kind=A.NODE_INTERNAL)
    payload = A.ROOT_CMD.pack(root=builder.root(root), table_id=0)
    await bench.acl_command(A.command(A.OP_ACL_ROOT, payload, beats=2), expect_bad=False)

    # Table 2: a planted root whose block starts two words below the top and holds four
    root = A.INTERNAL.pack(child_base=A.NODE_DEPTH - 2, cut0=proto_cut, kind=A.NODE_INTERNAL)
    await bench.mem_write_raw(A.MEM_ACL_ROOT, 2 * 2, A.ROOT_WIDTH, builder.root(root), [])

    # Table 1: a planted IPv6 root leaf far past the rows of the small build
    leaf = A.LEAF.pack(slot_mask=0x1, row=2047, kind=A.NODE_LEAF)
    root6 = A.ROOT.pack(valid=1, family=1, node=leaf)
    await bench.mem_write_raw(A.MEM_ACL_ROOT, 1 * 2, A.ROOT_WIDTH, root6, [])

    await bench.settle(3000)
    await bench.drain()
    ends = bench.last_read
    dut._log.info("checked %d keys, last reads %s", bench.keys_checked, dict(ends))
    assert bench.keys_checked == bench.keys_accepted
    assert ends[((2, top), 0)] > 0, "no key reached the leaf at the last row"
    for offset in (1, 2, 3):
        assert ends[((2, top + offset), 1)] > 0, f"no key ended with an error at child {offset}"
    assert ends[((1, 2 * 2), 1)] > 0, "no key met the root whose block passes the bank"
    assert ends[((1, 1 * 2), 1)] > 0, "no key met the root leaf past the rows"
    assert bench.ecc_uncorr == 0 and bench.ecc_corr == 0
