"""Next-hop unit: route and ACL merge, ECMP member select, next-hop read and result format.

Tables are loaded by emulated maintenance accesses, each performed by a bubble
at the memory's own stage, and the model applies a write to the keys behind
the bubble that performed it.
"""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly

import front_structs as S

# Small build sizes from the package (UARU_SIZE_SMALL)
DEPTH = {S.MEM_NEXT_HOP: 1024, S.MEM_ECMP_GROUP: 128, S.MEM_ECMP_MEMBER: 2048}
DATA_W = {S.MEM_NEXT_HOP: 32, S.MEM_ECMP_GROUP: 32, S.MEM_ECMP_MEMBER: 16}
STAGE = {S.MEM_ECMP_GROUP: 43, S.MEM_ECMP_MEMBER: 47, S.MEM_NEXT_HOP: 50}
ECC_PORT = {S.MEM_ECMP_GROUP: "ecc_group", S.MEM_ECMP_MEMBER: "ecc_member", S.MEM_NEXT_HOP: "ecc_next_hop"}
INPUT_STAGE = 42
OUTPUT_STAGE = 53
ACL_FIELDS = [name for name, _ in S.ACL_OUT]


def ecmp_slot(flow_hash, slot_base, slot_count):
    return slot_base + (((flow_hash & 0xFFFF) * slot_count) >> 16)


def target_valid(kind, index):
    """A route result names a next hop or a group inside its table."""
    if kind == S.KIND_NEXT_HOP:
        return index < DEPTH[S.MEM_NEXT_HOP]
    return kind == S.KIND_ECMP and index < DEPTH[S.MEM_ECMP_GROUP]


class Table:
    """Versioned table words. A version is the input cycle of the bubble that wrote it."""

    def __init__(self):
        self.history = {}

    def write(self, mem, addr, order, value, error):
        self.history.setdefault((mem, addr), []).append((order, value, error))

    def read(self, mem, addr, order):
        value, error = 0, None
        for written, word, word_error in self.history.get((mem, addr), []):
            if written < order:
                value, error = word, word_error
        return value, error


class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.table = Table()
        self.cycle = 0
        self.next_seq = 1
        self.key_num = 0
        self.min_seq = 0
        self.ops = []
        self.sent = {}  # input cycle -> slot fields
        self.bubble_cycle = {}  # seq -> input cycle
        self.expected_rsp = {}  # cycle -> (mem, addr, data)
        self.expected_ecc = {}  # (cycle, port) -> (mem, addr, uncorr)
        self.results = 0
        self.status_count = {}
        self.redirects = 0
        self.rule_hits = 0
        self.performed = 0
        self.ecc_seen = 0

    async def start(self):
        dut = self.dut
        Clock(dut.clk, 10, unit="ns").start()
        dut.rst_n.value = 0
        dut.route_nexthop_out_s42.value = 0
        dut.leaf_nexthop_acl_s42.value = 0
        dut.fabric_ram_head.value = 0
        dut.fabric_ram_init.value = 0
        await ClockCycles(dut.clk, 5)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        # clear every word as the init engine would
        for addr in range(max(DEPTH.values())):
            await FallingEdge(dut.clk)
            dut.fabric_ram_init.value = S.pack(S.INIT_BUS, active=1, addr=addr)
        await FallingEdge(dut.clk)
        dut.fabric_ram_init.value = 0

    # maintenance
    def post_write(self, mem, addr, data, flip=0):
        """Ordered write. flip is a mask of data bits to invert after encoding."""
        check = S.secded_check(data, DATA_W[mem])
        error = None
        if flip:
            error = "single" if bin(flip).count("1") == 1 else "double"
        self.ops.append(dict(mem=mem, addr=addr, write=1, raw=1 if flip else 0,
                             wdata=data ^ flip, wcheck=check if flip else 0, value=data, error=error))

    def post_read(self, mem, addr):
        self.ops.append(dict(mem=mem, addr=addr, write=0, raw=0, wdata=0, wcheck=0))

    # traffic
    def random_key(self, ecmp_groups, next_hops):
        rng = self.rng
        roll = rng.random()
        fields = dict(tag=rng.getrandbits(16), family=rng.getrandbits(1),
                      flow_hash=rng.getrandbits(32), pkt_len=rng.getrandbits(16),
                      route_enable=1, lookup_error=0, hit=1, source=rng.choice([1, 2]),
                      kind=S.KIND_NEXT_HOP, index=rng.choice(next_hops), match_len=rng.getrandbits(8))
        if roll < 0.45:
            fields["kind"] = S.KIND_ECMP
            fields["index"] = rng.choice(ecmp_groups) | (rng.getrandbits(4) << 12 if rng.random() < 0.2 else 0)
        elif roll < 0.85:
            pass
        elif roll < 0.89:
            fields["lookup_error"] = 1
            fields["hit"] = rng.getrandbits(1)
        elif roll < 0.93:
            fields["route_enable"] = 0
            fields["lookup_error"] = rng.getrandbits(1)
            fields["hit"] = rng.getrandbits(1)
        elif roll < 0.97:
            fields["hit"] = 0
        else:
            fields["kind"] = rng.choice([2, 3])
        return fields

    def expected(self, fields, order):
        """Result of one key from the Results and ACL sections of the specification."""
        acl = {name: fields.get("acl_" + name, 0) for name in ACL_FIELDS}
        applied = acl["apply"]
        rule = applied and acl["hit"]
        result = dict(tag=fields["tag"], flow_hash=fields["flow_hash"], status=S.RES_FORWARD,
                      source=fields["source"], match_len=fields["match_len"], next_hop=0,
                      egress_port=0, rewrite_idx=0, drop=0, punt=0,
                      qos=acl["qos"] if applied else 0, acl_hit=int(bool(rule)),
                      acl_count=int(bool(rule and acl["count"])),
                      rule_id=acl["rule_id"] if rule else 0, reserved_86=0, reserved_23=0)
        reads = []

        def fail(status, keep_route=False):
            result["status"] = status
            if not keep_route:
                result["source"] = S.SRC_NONE
                result["match_len"] = 0
            if status == S.RES_LOOKUP_ERROR:
                result.update(qos=0, acl_hit=0, acl_count=0, rule_id=0)
            return result, reads

        kind, index = fields["kind"], fields["index"]
        if acl["error"] or (fields["route_enable"] and fields["lookup_error"]):
            return fail(S.RES_LOOKUP_ERROR)
        if applied and acl["deny"]:
            return fail(S.RES_DENY)
        if applied and acl["redirect"]:
            kind, index = acl["target_kind"], acl["target_index"]
            result.update(source=S.SRC_REDIRECT, match_len=0)
        else:
            if not fields["route_enable"]:
                return fail(S.RES_BYPASS)
            if not fields["hit"]:
                return fail(S.RES_NO_ROUTE)
        if not target_valid(kind, index):
            return fail(S.RES_LOOKUP_ERROR)
        if kind == S.KIND_ECMP:
            word, error = self.table.read(S.MEM_ECMP_GROUP, index, order)
            reads.append((S.MEM_ECMP_GROUP, index, error))
            if error == "double":
                return fail(S.RES_LOOKUP_ERROR)
            slot_base, slot_count = word & 0xFFFF, (word >> 16) & 0x1FFF
            if slot_count == 0:
                return fail(S.RES_NO_ROUTE, keep_route=True)
            if slot_base + slot_count > DEPTH[S.MEM_ECMP_MEMBER]:
                return fail(S.RES_LOOKUP_ERROR)
            member_addr = ecmp_slot(fields["flow_hash"], slot_base, slot_count)
            index, error = self.table.read(S.MEM_ECMP_MEMBER, member_addr, order)
            reads.append((S.MEM_ECMP_MEMBER, member_addr, error))
            if error == "double" or index >= DEPTH[S.MEM_NEXT_HOP]:
                return fail(S.RES_LOOKUP_ERROR)
        next_hop_addr = index
        word, error = self.table.read(S.MEM_NEXT_HOP, next_hop_addr, order)
        reads.append((S.MEM_NEXT_HOP, next_hop_addr, error))
        if error == "double":
            return fail(S.RES_LOOKUP_ERROR)
        result.update(next_hop=index, egress_port=word & 0xFF, rewrite_idx=(word >> 8) & 0xFFFF,
                      drop=(word >> 24) & 1, punt=(word >> 25) & 1)
        return result, reads

    def random_acl(self, ecmp_groups, next_hops):
        """A leaf matcher record as the leaf can send it: a hit only with apply and no error,
        no action without apply, rule id zero without a hit."""
        rng = self.rng
        if rng.random() < 0.2:
            return {}
        acl = dict(acl_apply=1)
        if rng.random() < 0.08:
            acl.update(acl_error=1, acl_apply=rng.getrandbits(1))
        elif rng.random() < 0.6:
            acl.update(acl_hit=1, acl_rule_id=rng.getrandbits(14))
        if not acl["acl_apply"]:
            return acl
        acl.update(acl_qos=rng.getrandbits(4), acl_count=rng.getrandbits(1))
        roll = rng.random()
        if roll < 0.25:
            acl.update(acl_deny=1, acl_redirect=rng.getrandbits(1))
        elif roll < 0.6:
            acl["acl_redirect"] = 1
            target = rng.random()
            if target < 0.45:
                acl.update(acl_target_kind=S.KIND_NEXT_HOP, acl_target_index=rng.choice(next_hops))
            elif target < 0.95:
                acl.update(acl_target_kind=S.KIND_ECMP, acl_target_index=rng.choice(ecmp_groups))
            else:
                acl.update(acl_target_kind=rng.choice([2, 3]), acl_target_index=rng.getrandbits(16))
        elif roll < 0.7:
            # a target without the redirect bit is ignored
            acl.update(acl_target_kind=S.KIND_ECMP, acl_target_index=rng.choice(ecmp_groups))
        return acl

    async def run(self, cycles, key_prob, bubble_prob, key_source):
        for _ in range(cycles):
            roll = self.rng.random()
            if roll < key_prob:
                await self.step("key", key_source())
            elif roll < key_prob + bubble_prob:
                await self.step("bubble")
            else:
                await self.step("idle")

    async def idle_until_done(self, limit=20000):
        """Send bubbles until every posted access is performed and every slot is out."""
        for _ in range(limit):
            if not self.ops:
                break
            await self.step("bubble")
        assert not self.ops, f"{len(self.ops)} accesses never performed"
        for _ in range(OUTPUT_STAGE - INPUT_STAGE + 4):
            await self.step("idle")

    async def step(self, kind, fields=None):
        dut = self.dut
        await FallingEdge(dut.clk)
        self.cycle += 1
        cycle = self.cycle

        # drive the slot at stage 42 and the head
        slot = dict(slot_valid=0, slot_key=0, slot_seq=self.next_seq, slot_key_num=self.key_num)
        if kind == "key":
            slot.update(slot_valid=1, slot_key=1)
            self.key_num += 1
        elif kind == "bubble":
            slot.update(slot_valid=1)
            self.bubble_cycle[self.next_seq] = cycle
            self.next_seq = (self.next_seq + 1) & 0xFFFF
        record = dict(slot)
        record.update(fields or {})
        route = {name: value for name, value in record.items() if not name.startswith("acl_")}
        acl = {name[4:]: value for name, value in record.items() if name.startswith("acl_")}
        dut.route_nexthop_out_s42.value = S.pack(S.ROUTE_OUT, **route)
        dut.leaf_nexthop_acl_s42.value = S.pack(S.ACL_OUT, **acl)
        self.sent[cycle] = record
        if self.ops:
            op = self.ops[0]
            dut.fabric_ram_head.value = S.pack(
                S.MAINT_HEAD, valid=1, min_seq=self.min_seq, requester=S.REQ_HOST, mem=op["mem"],
                addr=op["addr"], write=op["write"], raw=op["raw"], commit=0,
                wcheck=op["wcheck"], wdata=op["wdata"])
        else:
            dut.fabric_ram_head.value = 0

        await ReadOnly()
        self.check_done(cycle)
        self.check_rsp(cycle)
        self.check_ecc(cycle)
        self.check_output(cycle)

    def check_done(self, cycle):
        done = S.unpack(S.MAINT_DONE, int(self.dut.nexthop_fabric_done.value))
        if not done["valid"]:
            return
        assert self.ops, f"cycle {cycle}: done with no head"
        op = self.ops.pop(0)
        seq = done["seq"]
        assert seq in self.bubble_cycle, f"cycle {cycle}: done by unknown bubble {seq}"
        order = self.bubble_cycle[seq]
        # Done is registered, so it is seen the cycle after the access.
        assert cycle - 1 - order == STAGE[op["mem"]] - INPUT_STAGE, (
            f"cycle {cycle}: mem {op['mem']} performed by a bubble at stage "
            f"{INPUT_STAGE + cycle - 1 - order}")
        assert done["key_num"] == self.sent[order]["slot_key_num"]
        assert (seq - self.min_seq) & 0x8000 == 0, "performed in an older bubble"
        self.min_seq = seq
        self.performed += 1
        if op["write"]:
            self.table.write(op["mem"], op["addr"], order, op["value"], op["error"])
        else:
            value, _ = self.table.read(op["mem"], op["addr"], order + 1)
            self.expected_rsp[cycle + 1] = (op["mem"], op["addr"], value)

    def check_rsp(self, cycle):
        rsp = S.unpack(S.MAINT_RSP, int(self.dut.nexthop_fabric_rsp.value))
        expected = self.expected_rsp.pop(cycle, None)
        if expected is None:
            assert rsp["valid"] == 0, f"cycle {cycle}: unexpected read response"
            return
        mem, addr, value = expected
        assert rsp["valid"] == 1, f"cycle {cycle}: read response missing"
        assert (rsp["mem"], rsp["addr"], rsp["rdata"]) == (mem, addr, value), (
            f"cycle {cycle}: response {rsp['mem']} {rsp['addr']:#x} {rsp['rdata']:#x}")
        assert rsp["requester"] == S.REQ_HOST

    def check_ecc(self, cycle):
        for mem, port in ECC_PORT.items():
            event = S.unpack(S.ECC_EVENT, int(getattr(self.dut, port).value))
            expected = self.expected_ecc.pop((cycle, mem), None)
            if expected is None:
                assert event["valid"] == 0, f"cycle {cycle}: unexpected ECC event on {port}"
                continue
            self.ecc_seen += 1
            assert event["valid"] == 1, f"cycle {cycle}: ECC event missing on {port}"
            assert (event["mem"], event["addr"], event["uncorr"]) == expected, (
                f"cycle {cycle}: {port} event {event}")
            assert event["source"] == 0, "lookup events carry source LOOKUP"

    def check_output(self, cycle):
        dut = self.dut
        order = cycle - (OUTPUT_STAGE - INPUT_STAGE)
        sent = self.sent.pop(order, None)
        slot = S.unpack(S.SLOT, int(dut.nexthop_fabric_slot_s53.value))
        valid = int(dut.nexthop_output_valid_s53.value)
        if sent is None:
            return
        assert slot["valid"] == sent["slot_valid"], f"cycle {cycle}: slot valid at stage 53"
        if slot["valid"]:
            assert (slot["key"], slot["seq"], slot["key_num"]) == (
                sent["slot_key"], sent["slot_seq"], sent["slot_key_num"]), f"cycle {cycle}: slot"
        assert valid == (sent["slot_valid"] and sent["slot_key"]), f"cycle {cycle}: result valid"
        if not valid:
            return
        expected, _ = self.expected(sent, order)
        result = S.unpack(S.RESULT, int(dut.nexthop_output_result_s53.value))
        for name, value in expected.items():
            assert result[name] == value, (
                f"cycle {cycle}: {name} {result[name]:#x} expected {value:#x} for {sent}")
        pkt_len = int(dut.nexthop_stats_pkt_len_s53.value)
        assert pkt_len == sent["pkt_len"], f"cycle {cycle}: pkt_len {pkt_len:#x} at the counters"
        self.results += 1
        self.status_count[result["status"]] = self.status_count.get(result["status"], 0) + 1
        self.redirects += result["source"] == S.SRC_REDIRECT
        self.rule_hits += result["acl_count"]


def schedule_events(bench, fields, order):
    """Record the ECC events that a key's reads of flipped words raise."""
    _, reads = bench.expected(fields, order)
    for mem, addr, error in reads:
        if error is not None:
            cycle = order + STAGE[mem] - INPUT_STAGE + 2
            bench.expected_ecc[(cycle, mem)] = (mem, addr, int(error == "double"))


async def load_tables(bench, groups=24):
    rng = bench.rng
    next_hops = rng.sample(range(DEPTH[S.MEM_NEXT_HOP]), 160)
    for index in next_hops:
        bench.post_write(S.MEM_NEXT_HOP, index, rng.getrandbits(26))
    ecmp_groups = rng.sample(range(DEPTH[S.MEM_ECMP_GROUP]), groups)
    base = 0
    for number, group in enumerate(ecmp_groups):
        if number == 0:
            count = 0
        elif number == 1:
            count = 1
        elif number == 2:
            count = 700
        else:
            count = rng.randint(2, 40)
        bench.post_write(S.MEM_ECMP_GROUP, group, (count << 16) | base)
        for slot in range(base, base + count):
            bench.post_write(S.MEM_ECMP_MEMBER, slot, rng.choice(next_hops))
        base += count
    assert base <= DEPTH[S.MEM_ECMP_MEMBER]
    await bench.idle_until_done()
    return ecmp_groups, next_hops


@cocotb.test()
async def test_forward_and_ecmp(dut):
    """Results of every status against the model, ECMP slot by multiply-shift."""
    bench = Bench(dut, 11)
    await bench.start()
    groups, next_hops = await load_tables(bench)
    await bench.run(4000, 0.85, 0.1, lambda: bench.random_key(groups, next_hops))
    await bench.idle_until_done()
    dut._log.info("%d results by status %s, %d accesses", bench.results, bench.status_count,
                  bench.performed)
    assert bench.results > 3000
    for status in (S.RES_FORWARD, S.RES_NO_ROUTE, S.RES_LOOKUP_ERROR, S.RES_BYPASS):
        assert bench.status_count.get(status, 0) > 20, f"status {status} barely seen"


@cocotb.test()
async def test_writes_under_traffic(dut):
    """Writes and reads posted while keys flow, each seen from its bubble on."""
    bench = Bench(dut, 12)
    await bench.start()
    groups, next_hops = await load_tables(bench, groups=12)
    rng = bench.rng
    for _ in range(40):
        for _ in range(rng.randint(1, 4)):
            choice = rng.random()
            if choice < 0.4:
                bench.post_write(S.MEM_NEXT_HOP, rng.choice(next_hops), rng.getrandbits(26))
            elif choice < 0.7:
                group = rng.choice(groups)
                word, _ = bench.table.read(S.MEM_ECMP_GROUP, group, 1 << 60)
                count = (word >> 16) & 0x1FFF
                if count:
                    bench.post_write(S.MEM_ECMP_MEMBER, (word & 0xFFFF) + rng.randrange(count),
                                     rng.choice(next_hops))
            elif choice < 0.85:
                bench.post_write(S.MEM_ECMP_GROUP, rng.choice(groups),
                                 (rng.randint(0, 3) << 16) | rng.randrange(40))
            else:
                mem = rng.choice(list(DEPTH))
                bench.post_read(mem, rng.randrange(DEPTH[mem]))
        await bench.run(60, 0.85, 0.15, lambda: bench.random_key(groups, next_hops))
    await bench.idle_until_done()
    assert not bench.expected_rsp, "read responses missing"
    dut._log.info("%d results, %d accesses", bench.results, bench.performed)
    assert bench.performed > 300


@cocotb.test()
async def test_ecc_errors(dut):
    """Uncorrectable words give lookup errors, corrected words forward, each with its event."""
    bench = Bench(dut, 13)
    await bench.start()
    groups, next_hops = await load_tables(bench, groups=8)
    rng = bench.rng
    flipped = await plant_errors(bench, groups, next_hops)

    def key_source():
        fields = bench.random_key(groups, next_hops)
        if rng.random() < 0.5:
            aim_at(fields, rng.choice(flipped), groups)
        schedule_events(bench, fields, bench.cycle + 1)
        return fields

    await bench.run(2000, 0.9, 0.05, key_source)
    await bench.idle_until_done()
    assert not bench.expected_ecc, f"{len(bench.expected_ecc)} ECC events missing"
    dut._log.info("%d results by status %s, %d ECC events", bench.results, bench.status_count,
                  bench.ecc_seen)
    assert bench.status_count.get(S.RES_LOOKUP_ERROR, 0) > 100
    assert bench.ecc_seen > 200


async def plant_errors(bench, groups, next_hops):
    """One single-bit and one double-bit word in each memory, on words that keys use."""
    rng = bench.rng
    flipped = []
    for mem in DEPTH:
        for double in (False, True):
            if mem == S.MEM_NEXT_HOP:
                addr = rng.choice(next_hops)
            elif mem == S.MEM_ECMP_GROUP:
                addr = rng.choice(groups[1:])
            else:
                word, _ = bench.table.read(S.MEM_ECMP_GROUP, groups[2], 1 << 60)
                addr = (word & 0xFFFF) + rng.randrange((word >> 16) & 0x1FFF)
            value, _ = bench.table.read(mem, addr, 1 << 60)
            bits = rng.sample(range(DATA_W[mem]), 2 if double else 1)
            bench.post_write(mem, addr, value, flip=sum(1 << b for b in bits))
            flipped.append((mem, addr, double))
    await bench.idle_until_done()
    return flipped


def aim_at(fields, flipped_word, groups):
    """Point a key's route at a planted word."""
    mem, addr, _ = flipped_word
    fields.update(lookup_error=0, route_enable=1, hit=1)
    if mem == S.MEM_NEXT_HOP:
        fields.update(kind=S.KIND_NEXT_HOP, index=addr)
    elif mem == S.MEM_ECMP_GROUP:
        fields.update(kind=S.KIND_ECMP, index=addr)
    else:
        fields.update(kind=S.KIND_ECMP, index=groups[2])


@cocotb.test()
async def test_acl_merge(dut):
    """Deny, redirect to a next hop and to a group, redirect without route lookup, errors from
    either path, QoS and counts. A key that planted words would flag reads them only when the
    merge lets it, so a denied key that read its next hop raises an unexpected event."""
    bench = Bench(dut, 14)
    await bench.start()
    groups, next_hops = await load_tables(bench, groups=10)
    rng = bench.rng
    flipped = await plant_errors(bench, groups, next_hops)

    def key_source():
        fields = bench.random_key(groups, next_hops)
        if rng.random() < 0.3:
            aim_at(fields, rng.choice(flipped), groups)
        if rng.random() < 0.1:
            fields.update(route_enable=0)
        fields.update(bench.random_acl(groups, next_hops))
        schedule_events(bench, fields, bench.cycle + 1)
        return fields

    await bench.run(5000, 0.9, 0.05, key_source)
    await bench.idle_until_done()
    assert not bench.expected_ecc, f"{len(bench.expected_ecc)} ECC events missing"
    dut._log.info("%d results by status %s, %d redirects, %d counted hits, %d ECC events",
                  bench.results, bench.status_count, bench.redirects, bench.rule_hits,
                  bench.ecc_seen)
    assert bench.status_count.get(S.RES_DENY, 0) > 300
    assert bench.status_count.get(S.RES_LOOKUP_ERROR, 0) > 200
    assert bench.status_count.get(S.RES_BYPASS, 0) > 50
    assert bench.redirects > 500
    assert bench.rule_hits > 300


@cocotb.test()
async def test_acl_directed(dut):
    """One key of each merge case, in a row, each against the model."""
    bench = Bench(dut, 15)
    await bench.start()
    groups, next_hops = await load_tables(bench, groups=4)
    empty_group, one_member_group = groups[0], groups[1]
    route = dict(tag=0x1234, family=0, flow_hash=0xDEADBEEF, pkt_len=1500, route_enable=1,
                 lookup_error=0, hit=1, source=S.SRC_TRIE, kind=S.KIND_NEXT_HOP,
                 index=next_hops[0], match_len=24)
    rule = dict(acl_apply=1, acl_hit=1, acl_rule_id=0x2ABC, acl_qos=9, acl_count=1)
    default = dict(acl_apply=1, acl_qos=5, acl_count=1)
    cases = [
        ("no ACL", {}),
        ("permit rule", dict(rule)),
        ("default action counts nothing", dict(default)),
        ("deny rule", dict(rule, acl_deny=1)),
        ("deny by default", dict(default, acl_deny=1)),
        ("deny beats redirect", dict(rule, acl_deny=1, acl_redirect=1,
                                     acl_target_kind=S.KIND_NEXT_HOP, acl_target_index=next_hops[1])),
        ("redirect to a next hop", dict(rule, acl_redirect=1, acl_target_kind=S.KIND_NEXT_HOP,
                                        acl_target_index=next_hops[1])),
        ("redirect to a group", dict(rule, acl_redirect=1, acl_target_kind=S.KIND_ECMP,
                                     acl_target_index=one_member_group)),
        ("redirect to an empty group", dict(rule, acl_redirect=1, acl_target_kind=S.KIND_ECMP,
                                            acl_target_index=empty_group)),
        ("redirect to an invalid kind", dict(rule, acl_redirect=1, acl_target_kind=2,
                                             acl_target_index=next_hops[1])),
        ("redirect with route_enable clear", dict(rule, acl_redirect=1, route_enable=0,
                                                  acl_target_kind=S.KIND_NEXT_HOP,
                                                  acl_target_index=next_hops[2])),
        ("redirect without a route", dict(default, acl_redirect=1, hit=0,
                                          acl_target_kind=S.KIND_ECMP,
                                          acl_target_index=one_member_group)),
        ("rule with route_enable clear", dict(rule, route_enable=0)),
        ("rule without a route", dict(rule, hit=0)),
        ("ACL error", dict(acl_apply=1, acl_error=1, acl_qos=3)),
        ("ACL error without apply", dict(acl_error=1)),
        ("ACL error with route_enable clear", dict(acl_error=1, route_enable=0)),
        ("route error with a rule", dict(rule, lookup_error=1)),
        ("route error with a redirect", dict(rule, lookup_error=1, acl_redirect=1,
                                             acl_target_kind=S.KIND_NEXT_HOP,
                                             acl_target_index=next_hops[1])),
    ]
    for name, change in cases:
        fields = dict(route)
        fields.update(change)
        expected, _ = bench.expected(fields, bench.cycle + 1)
        dut._log.info("%s: status %d source %d", name, expected["status"], expected["source"])
        before = bench.results
        await bench.step("key", fields)
        for _ in range(OUTPUT_STAGE - INPUT_STAGE + 1):
            await bench.step("idle")
        assert bench.results == before + 1, name
    statuses = [bench.expected(dict(route, **change), 0)[0]["status"] for _, change in cases]
    assert statuses.count(S.RES_DENY) == 3
    assert statuses.count(S.RES_LOOKUP_ERROR) == 6


@cocotb.test()
async def test_pointer_range(dut):
    """Route results, groups and member slots that point past their tables give LOOKUP_ERROR
    with no read past the table and no ECC event, and the last word of each table is used."""
    bench = Bench(dut, 16)
    await bench.start()
    groups, next_hops = await load_tables(bench, groups=4)
    rng = bench.rng
    members = DEPTH[S.MEM_ECMP_MEMBER]
    last_next_hop = DEPTH[S.MEM_NEXT_HOP] - 1
    last_group = DEPTH[S.MEM_ECMP_GROUP] - 1
    free = [index for index in range(1, DEPTH[S.MEM_ECMP_GROUP] - 1) if index not in groups]

    # Planted words. Next hop 0 and group 0 are poisoned, so a read that wrapped to them
    # would raise an event, and check_ecc expects none in this test.
    bench.post_write(S.MEM_NEXT_HOP, last_next_hop, 0x2ABCDEF)
    for slot in range(members - 3, members):
        bench.post_write(S.MEM_ECMP_MEMBER, slot,
                         rng.choice([hop for hop in next_hops if hop] + [last_next_hop]))
    planted = {
        "ends at the top": (last_group, (3 << 16) | (members - 3)),
        "one past the top": (free[0], (3 << 16) | (members - 2)),
        "base past the top": (free[1], (1 << 16) | 0xFFFF),
        "count above 4096": (free[2], (5000 << 16) | 0),
        "members past the next hops": (free[3], (2 << 16) | (members - 200)),
    }
    for index, word in planted.values():
        bench.post_write(S.MEM_ECMP_GROUP, index, word)
    bench.post_write(S.MEM_ECMP_MEMBER, members - 200, DEPTH[S.MEM_NEXT_HOP])
    bench.post_write(S.MEM_ECMP_MEMBER, members - 199, 0xFFFF)
    bench.post_write(S.MEM_NEXT_HOP, 0, 0, flip=0b11)
    if 0 not in groups:
        bench.post_write(S.MEM_ECMP_GROUP, 0, 0, flip=0b11)
    await bench.idle_until_done()

    route = dict(tag=0x55, family=1, pkt_len=64, route_enable=1, lookup_error=0, hit=1,
                 source=S.SRC_TRIE, match_len=40)
    targets = [
        (S.KIND_NEXT_HOP, last_next_hop, S.RES_FORWARD),
        (S.KIND_NEXT_HOP, DEPTH[S.MEM_NEXT_HOP], S.RES_LOOKUP_ERROR),
        (S.KIND_NEXT_HOP, 0xFFFF, S.RES_LOOKUP_ERROR),
        (S.KIND_ECMP, DEPTH[S.MEM_ECMP_GROUP], S.RES_LOOKUP_ERROR),
        (S.KIND_ECMP, 0x1000 | groups[1], S.RES_LOOKUP_ERROR),
    ] + [(S.KIND_ECMP, index, None) for index, _ in planted.values()]
    seen = {}
    for _ in range(12):
        for kind, index, status in targets:
            for redirect in (0, 1):
                fields = dict(route, flow_hash=rng.getrandbits(32), kind=kind, index=index)
                if redirect:
                    fields.update(kind=S.KIND_NEXT_HOP, index=next_hops[0], acl_apply=1,
                                  acl_redirect=1, acl_target_kind=kind, acl_target_index=index)
                expected, _ = bench.expected(fields, bench.cycle + 1)
                if status is not None:
                    assert expected["status"] == status, (kind, index, expected)
                outcome = (kind, index, expected["status"])
                seen[outcome] = seen.get(outcome, 0) + 1
                await bench.step("key", fields)
                await bench.step(rng.choice(["idle", "bubble"]))
    await bench.idle_until_done()

    def outcomes(name):
        index = planted[name][0]
        return {status for kind, where, status in seen if (kind, where) == (S.KIND_ECMP, index)}

    dut._log.info("pointer outcomes %s", seen)
    assert outcomes("ends at the top") == {S.RES_FORWARD}
    for name in ("one past the top", "base past the top", "count above 4096"):
        assert outcomes(name) == {S.RES_LOOKUP_ERROR}, name
    assert outcomes("members past the next hops") == {S.RES_LOOKUP_ERROR}
