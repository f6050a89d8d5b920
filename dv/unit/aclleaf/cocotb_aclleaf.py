"""ACL leaf matcher against the reference match of acl_model.

Lane words are written by emulated maintenance accesses, each performed by a bubble at stage 33,
and a key sees the words written by bubbles ahead of it."""

import itertools
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly

import acl_model as M
import secded_ref
from packing import ECC_EVENT, INIT_BUS, MAINT_DONE, MAINT_HEAD, MAINT_REQ, MAINT_RSP, REQ_ACL

ROWS = 128  # AclRows of the small build
MEM_ACL_LANE0 = 34
ACCESS_DELAY = 1  # the record arrives at stage 32, one before the lane access stage
LATENCY = 10  # stage 32 to the stage 42 register
EVENT_DELAY = 2 + ACCESS_DELAY
FULL = (1 << 16) - 1


class Lanes:
    """Versioned lane words. A version is the input cycle of the bubble that wrote it."""

    def __init__(self):
        self.history = {}

    def write(self, lane, row, order, value, error):
        self.history.setdefault((lane, row), []).append((order, value, error))

    def read(self, lane, row, order):
        value, error = 0, None
        for written, word, word_error in self.history.get((lane, row), []):
            if written < order:
                value, error = word, word_error
        return value, error


class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.lanes = Lanes()
        self.cycle = 0
        self.seq = 1
        self.key_num = 0
        self.min_seq = 0
        self.ops = []
        self.sent = {}
        self.bubble_cycle = {}
        self.expected_rsp = {}
        self.expected_ecc = {}
        self.results = 0
        self.hits = 0
        self.errors = 0
        self.ecc_seen = 0

    async def start(self):
        dut = self.dut
        assert len(dut.walk_leaf_req_s32) == M.WALK_OUT.width
        assert len(dut.leaf_nexthop_acl_s42) == M.ACL_OUT.width
        Clock(dut.clk, 10, unit="ns").start()
        dut.rst_n.value = 0
        dut.walk_leaf_req_s32.value = 0
        dut.fabric_ram_head.value = 0
        dut.fabric_ram_init.value = 0
        await ClockCycles(dut.clk, 5)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        for addr in range(ROWS):
            await FallingEdge(dut.clk)
            dut.fabric_ram_init.value = INIT_BUS.pack(active=1, addr=addr)
        await FallingEdge(dut.clk)
        dut.fabric_ram_init.value = 0

    # MAINTENANCE
    def post_write(self, lane, row, word, flip=0):
        """Ordered write of one lane word. flip holds data bits inverted after encoding."""
        check = secded_ref.encode(word, M.LANE_WORD_W)
        error = None
        if flip:
            error = "single" if bin(flip).count("1") == 1 else "double"
        self.ops.append(dict(lane=lane, row=row, write=1, raw=1 if flip else 0,
                             wdata=word ^ flip, wcheck=check if flip else 0, value=word,
                             error=error))

    def post_read(self, lane, row):
        self.ops.append(dict(lane=lane, row=row, write=0, raw=0, wdata=0, wcheck=0))

    def write_row(self, row, words, family=None):
        for lane, word in enumerate(words):
            self.post_write(lane, row, word)

    async def send_walks(self, walks):
        """Perform every queued access, then send the walks back to back and wait for their
        results."""
        await self.drain()
        for walk in walks:
            await self.key(walk)
        await self.drain()
        self.dut._log.info("%d results, %d hits", self.results, self.hits)

    async def drain(self, limit=20000):
        for _ in range(limit):
            if not self.ops:
                break
            await self.step(None)
        assert not self.ops, f"{len(self.ops)} accesses never performed"
        for _ in range(LATENCY + 3):
            await self.step("idle")

    # TRAFFIC
    async def key(self, walk):
        await self.step(walk)

    async def step(self, walk):
        """walk None sends a bubble, "idle" an empty slot, a dict a key."""
        dut = self.dut
        await FallingEdge(dut.clk)
        self.cycle += 1
        cycle = self.cycle
        slot = dict(valid=0, key=0, seq=self.seq, key_num=self.key_num)
        record = dict(apply=0, error=0, leaf=0, row=0, slot_mask=0, default_action=0)
        if walk is None:
            slot["valid"] = 1
            self.bubble_cycle[self.seq] = cycle
            self.seq = (self.seq + 1) & 0xFFFF
        elif walk != "idle":
            slot.update(valid=1, key=1)
            self.key_num += 1
            record.update(walk)
            self.schedule_events(record, cycle)
        self.sent[cycle] = (slot, record)
        fields = {name: value for name, value in record.items()}
        dut.walk_leaf_req_s32.value = M.WALK_OUT.pack(slot=M.SLOT.pack(**slot), **fields)
        if self.ops:
            op = self.ops[0]
            request = MAINT_REQ.pack(requester=REQ_ACL, mem=MEM_ACL_LANE0 + op["lane"],
                                     addr=op["row"], write=op["write"], raw=op["raw"],
                                     wcheck=op["wcheck"], wdata=op["wdata"])
            dut.fabric_ram_head.value = MAINT_HEAD.pack(valid=1, min_seq=self.min_seq,
                                                        req=request)
        else:
            dut.fabric_ram_head.value = 0

        await ReadOnly()
        self.check_done(cycle)
        self.check_rsp(cycle)
        self.check_ecc(cycle)
        self.check_output(cycle)

    def words_for(self, walk, order):
        words, bad = {}, set()
        for lane in range(M.LANES):
            word, error = self.lanes.read(lane, walk["row"] % ROWS, order)
            words[lane] = word
            if error == "double":
                bad.add(lane)
        return words, bad

    def schedule_events(self, walk, order):
        for lane in M.lanes_read(walk):
            _, error = self.lanes.read(lane, walk["row"] % ROWS, order)
            if error is not None:
                self.expected_ecc[(order + EVENT_DELAY, lane)] = (
                    MEM_ACL_LANE0 + lane, walk["row"] % ROWS, int(error == "double"))

    # CHECKS
    def check_done(self, cycle):
        done = MAINT_DONE.unpack(int(self.dut.leaf_fabric_done.value))
        if not done["valid"]:
            return
        assert self.ops, f"cycle {cycle}: done with no head"
        op = self.ops.pop(0)
        seq = done["seq"]
        assert seq in self.bubble_cycle, f"cycle {cycle}: done by unknown bubble {seq}"
        order = self.bubble_cycle[seq]
        assert cycle - 1 - ACCESS_DELAY == order, f"cycle {cycle}: performed by the bubble of cycle {order}"
        assert done["key_num"] == self.sent[order][0]["key_num"]
        self.min_seq = seq
        if op["write"]:
            self.lanes.write(op["lane"], op["row"], order, op["value"], op["error"])
        else:
            value, _ = self.lanes.read(op["lane"], op["row"], order + 1)
            self.expected_rsp[cycle + 1] = (MEM_ACL_LANE0 + op["lane"], op["row"], value)

    def check_rsp(self, cycle):
        rsp = MAINT_RSP.unpack(int(self.dut.leaf_fabric_rsp.value))
        expected = self.expected_rsp.pop(cycle, None)
        if expected is None:
            assert rsp["valid"] == 0, f"cycle {cycle}: unexpected read response"
            return
        assert rsp["valid"] == 1, f"cycle {cycle}: read response missing"
        assert (rsp["mem"], rsp["addr"], rsp["rdata"]) == expected, f"cycle {cycle}: response"
        assert rsp["requester"] == REQ_ACL

    def check_ecc(self, cycle):
        flat = int(self.dut.leaf_fabric_ecc_flat.value)
        for lane in range(M.LANES):
            event = ECC_EVENT.unpack((flat >> (lane * ECC_EVENT.width)) & ((1 << ECC_EVENT.width) - 1))
            expected = self.expected_ecc.pop((cycle, lane), None)
            if expected is None:
                assert event["valid"] == 0, f"cycle {cycle}: unexpected ECC event on lane {lane}"
                continue
            self.ecc_seen += 1
            assert event["valid"] == 1, f"cycle {cycle}: ECC event missing on lane {lane}"
            assert (event["mem"], event["addr"], event["uncorr"]) == expected, (
                f"cycle {cycle}: lane {lane} event {event}")
            assert event["source"] == 0, "lookup events carry source LOOKUP"

    def check_output(self, cycle):
        order = cycle - LATENCY
        sent = self.sent.pop(order, None)
        if sent is None:
            return
        slot, walk = sent
        if not (slot["valid"] and slot["key"]):
            return
        words, bad = self.words_for(walk, order)
        expected = M.leaf_match(walk, words, bad)
        result = M.ACL_OUT.unpack(int(self.dut.leaf_nexthop_acl_s42.value))
        assert result == expected, (
            f"cycle {cycle}: leaf result {result} expected {expected} for {walk}")
        self.results += 1
        self.hits += result["hit"]
        self.errors += result["error"]


# ---------------------------------------------------------------------------
# RULE AND KEY GENERATION
# ---------------------------------------------------------------------------
def random_action(rng):
    return dict(deny=rng.getrandbits(1), redirect=rng.getrandbits(1), count=rng.getrandbits(1),
                qos=rng.getrandbits(4), target_kind=rng.getrandbits(2),
                target_index=rng.getrandbits(16))


def random_key(rng, family):
    width = 128 if family == M.IPV6 else 32
    return dict(family=family, src_addr=rng.getrandbits(width), dst_addr=rng.getrandbits(width),
                src_port=rng.getrandbits(16), dst_port=rng.getrandbits(16),
                proto=rng.getrandbits(8), dscp=rng.getrandbits(6), tcp_flags=rng.getrandbits(8),
                port_class=rng.getrandbits(8))


def counted_in_range(rule):
    """A counted rule keeps an id with a counter word of the small build, as ACL_RULE
    requires. Uncounted rules keep any 14-bit id."""
    if rule["count"]:
        rule["rule_id"] %= M.RULE_COUNTER_DEPTH
    return rule


def wildcard_rule(rng, family):
    """A valid rule that matches every key."""
    rule = dict(valid=1, rule_id=rng.getrandbits(14), rank=rng.getrandbits(16),
                src_port_lo=0, src_port_hi=FULL, dst_port_lo=0, dst_port_hi=FULL)
    rule.update(random_action(rng))
    for field, width in (("proto", 8), ("dscp", 6), ("tcp_flags", 8), ("port_class", 8)):
        rule[field] = rng.getrandbits(width)
    return counted_in_range(rule)


def open_rule(rng, family):
    """A wildcard rule with zero prefix lengths and field masks, so that only the fields a
    test sets afterwards can fail to match."""
    rule = wildcard_rule(rng, family)
    rule.update(src_len=0, dst_len=0, proto_mask=0, dscp_mask=0, tcp_flags_mask=0, port_class_mask=0)
    return rule


def rule_near(rng, key, bias=0.85):
    """A rule built around a key, each field matching it with probability bias."""
    family = key["family"]
    width = 128 if family == M.IPV6 else 32
    rule = wildcard_rule(rng, family)
    rule["rank"] = rng.choice([rng.getrandbits(16), rng.randrange(4)])
    rule["rule_id"] = rng.choice([rng.getrandbits(14), rng.randrange(4)])
    for side in ("src", "dst"):
        length = rng.randint(0, width)
        prefix = rng.getrandbits(width)
        if length:
            keep = ((1 << length) - 1) << (width - length)
            prefix = (key[side + "_addr"] & keep) | (prefix & ~keep)
            if rng.random() > bias:
                prefix ^= 1 << (width - rng.randint(1, length))
        rule[side + "_len"] = length
        rule[side + "_prefix"] = prefix
    for side in ("src", "dst"):
        port = key[side + "_port"]
        low, high = rng.randint(0, port), rng.randint(port, FULL)
        if rng.random() > bias:
            if port < FULL and rng.random() < 0.5:
                low = rng.randint(port + 1, FULL)
                high = rng.randint(low, FULL)
            elif port > 0:
                high = rng.randint(0, port - 1)
                low = rng.randint(0, high)
        rule[side + "_port_lo"], rule[side + "_port_hi"] = low, high
    for field, width in (("proto", 8), ("dscp", 6), ("tcp_flags", 8), ("port_class", 8)):
        mask = rng.getrandbits(width) if rng.random() < 0.7 else (1 << width) - 1
        value = (key[field] & mask) | (rng.getrandbits(width) & ~mask)
        if mask and rng.random() > bias:
            bits = [b for b in range(width) if mask >> b & 1]
            value ^= 1 << rng.choice(bits)
        rule[field + "_mask"], rule[field] = mask, value
    if rng.random() < 0.05:
        rule["valid"] = 0
    return counted_in_range(rule)


def row_words(family, rules):
    """Lane words of a row from its slot rules (None for an empty slot)."""
    empty = dict(valid=0)
    if family == M.IPV6:
        return [M.lane_word6(rules[lane] or empty) for lane in range(M.LANES)]
    return [M.lane_word4(rules[2 * lane] or empty, rules[2 * lane + 1] or empty)
            for lane in range(M.LANES)]


def row_slots(family):
    """Rule slots of a row: two per lane for IPv4, one for IPv6."""
    return M.SLOTS if family == M.IPV4 else M.LANES


def random_mask(rng, family):
    slots = row_slots(family)
    chosen = rng.sample(range(slots), rng.randint(0, min(8, slots)))
    return sum(1 << slot for slot in chosen)


def walk_record(key, row, slot_mask, default_action, apply=1, error=0, leaf=1):
    record = dict(key)
    record.update(apply=apply, error=error, leaf=leaf, row=row, slot_mask=slot_mask,
                  default_action=M.ACTION.pack(**default_action))
    return record


# ---------------------------------------------------------------------------
# TESTS
# ---------------------------------------------------------------------------
@cocotb.test()
async def test_random_rules(dut):
    """Random rows of both families, keys near their rules, writes between the keys."""
    bench = Bench(dut, 21)
    rng = bench.rng
    await bench.start()
    rows = {}
    for row in range(ROWS):
        family = row % 2
        base = random_key(rng, family)
        slots = row_slots(family)
        rules = [rule_near(rng, base, bias=0.9) if rng.random() < 0.9 else None
                 for _ in range(slots)]
        rows[row] = (family, base, rules)
        bench.write_row(row, row_words(family, rules))
    await bench.drain()

    def next_walk():
        row = rng.randrange(ROWS)
        family, base, rules = rows[row]
        key = dict(base)
        for field in ("src_port", "dst_port", "proto", "dscp", "tcp_flags", "port_class"):
            if rng.random() < 0.1:
                key[field] = random_key(rng, family)[field]
        if rng.random() < 0.02:
            key["family"] ^= 1  # a row of the other format is still a defined result
        record = walk_record(key, row, random_mask(rng, family), random_action(rng))
        roll = rng.random()
        if roll < 0.04:
            record["apply"] = 0
        elif roll < 0.08:
            record["error"] = 1
        elif roll < 0.12:
            record["leaf"] = 0
        return record

    for burst in range(60):
        for _ in range(rng.randint(0, 3)):
            row = rng.randrange(ROWS)
            family, base, rules = rows[row]
            rules = list(rules)
            slot = rng.randrange(len(rules))
            rules[slot] = rule_near(rng, base, bias=0.9)
            rows[row] = (family, base, rules)
            words = row_words(family, rules)
            lane = slot if family == M.IPV6 else slot // 2
            bench.post_write(lane, row, words[lane])
            if rng.random() < 0.3:
                bench.post_read(rng.randrange(M.LANES), rng.randrange(ROWS))
        for _ in range(100):
            roll = rng.random()
            if roll < 0.85:
                await bench.key(next_walk())
            elif roll < 0.95:
                await bench.step(None)
            else:
                await bench.step("idle")
    await bench.drain()
    assert not bench.expected_rsp
    dut._log.info("%d results, %d hits, %d errors", bench.results, bench.hits, bench.errors)
    assert bench.results > 4500
    assert bench.hits > 1500
    assert bench.results - bench.hits > 1000


@cocotb.test()
async def test_port_edges(dut):
    """Ports at lo, hi, lo - 1, hi + 1 and single-port ranges, on both ports and families."""
    bench = Bench(dut, 22)
    rng = bench.rng
    await bench.start()
    cases = []
    row = 0
    for family in (M.IPV4, M.IPV6):
        for low, high in ((1000, 2000), (5, 5), (0, 0), (FULL, FULL), (0, FULL), (1, FULL - 1),
                          (300, 299)):
            for side in ("src", "dst"):
                key = random_key(rng, family)
                rule = open_rule(rng, family)
                rule[side + "_port_lo"], rule[side + "_port_hi"] = low, high
                rules = [rule] + [None] * (row_slots(family) - 1)
                bench.write_row(row, row_words(family, rules))
                for port in (low, high, low - 1, high + 1, (low + high) // 2):
                    if 0 <= port <= FULL:
                        probe = dict(key)
                        probe[side + "_port"] = port
                        cases.append(walk_record(probe, row, 1, random_action(rng)))
                row += 1
    await bench.send_walks(cases)
    assert bench.results == len(cases)
    assert 0 < bench.hits < bench.results


@cocotb.test()
async def test_prefix_lengths(dut):
    """Every prefix length of both families on both addresses: the key equal to the prefix,
    the last covered bit flipped, and the first uncovered bit flipped."""
    bench = Bench(dut, 23)
    rng = bench.rng
    await bench.start()
    cases = []
    row = 0
    for family, width in ((M.IPV4, 32), (M.IPV6, 128)):
        for side in ("src", "dst"):
            lengths = list(range(width + 1))
            # one row holds one rule per slot, each of its own length
            per_row = row_slots(family)
            for start in range(0, len(lengths), per_row):
                chunk = lengths[start:start + per_row]
                key = random_key(rng, family)
                rules = []
                for length in chunk:
                    rule = open_rule(rng, family)
                    rule[side + "_len"] = length
                    rule[side + "_prefix"] = key[side + "_addr"] ^ rng.getrandbits(width - length)
                    rules.append(rule)
                rules += [None] * (per_row - len(rules))
                bench.write_row(row, row_words(family, rules))
                for slot, length in enumerate(chunk):
                    probes = [key[side + "_addr"]]
                    if length:
                        probes.append(key[side + "_addr"] ^ (1 << (width - length)))
                    if length < width:
                        probes.append(key[side + "_addr"] ^ (1 << (width - length - 1)))
                    for address in probes:
                        probe = dict(key)
                        probe[side + "_addr"] = address
                        cases.append(walk_record(probe, row, 1 << slot, random_action(rng)))
                row += 1
    assert row <= ROWS
    await bench.send_walks(cases)
    assert bench.results == len(cases)
    assert 0 < bench.hits < bench.results


@cocotb.test()
async def test_field_masks(dut):
    """Every bit of the protocol, DSCP, TCP flag and port-class masks, set and clear, with
    the key differing from the value in that bit."""
    bench = Bench(dut, 24)
    rng = bench.rng
    await bench.start()
    cases = []
    row = 0
    for family in (M.IPV4, M.IPV6):
        for field, width in (("proto", 8), ("dscp", 6), ("tcp_flags", 8), ("port_class", 8)):
            key = random_key(rng, family)
            per_row = row_slots(family)
            rules = []
            for bit in range(per_row):
                rule = open_rule(rng, family)
                rule[field + "_mask"] = (1 << (bit % width)) if bit < 2 * width else 0
                if bit >= width:
                    rule[field + "_mask"] ^= (1 << width) - 1
                rule[field] = key[field]
                rules.append(rule)
            bench.write_row(row, row_words(family, rules))
            for slot in range(per_row):
                for bit in range(width):
                    probe = dict(key)
                    probe[field] ^= 1 << bit
                    cases.append(walk_record(probe, row, 1 << slot, random_action(rng)))
                cases.append(walk_record(key, row, 1 << slot, random_action(rng)))
            row += 1
    await bench.send_walks(cases)
    assert bench.results == len(cases)
    assert 0 < bench.hits < bench.results


@cocotb.test()
async def test_every_slot_mask(dut):
    """Every slot mask of at most 8 slots over a row whose rules all match, IPv4 (39,203
    masks) and IPv6 (256), with repeated ranks and rule ids so that ties occur."""
    bench = Bench(dut, 25)
    rng = bench.rng
    await bench.start()
    for family, row in ((M.IPV4, 3), (M.IPV6, 4)):
        key = random_key(rng, family)
        slots = row_slots(family)
        rules = []
        for _ in range(slots):
            rule = wildcard_rule(rng, family)
            rule.update(rank=rng.randrange(3), rule_id=rng.randrange(3))
            rules.append(rule)
        bench.write_row(row, row_words(family, rules))
        await bench.drain()
        action = random_action(rng)
        for count in range(0, 9):
            for chosen in itertools.combinations(range(slots), count):
                mask = sum(1 << slot for slot in chosen)
                await bench.key(walk_record(key, row, mask, action))
    await bench.drain()
    dut._log.info("%d results, %d hits", bench.results, bench.hits)
    assert bench.results == 39203 + 256


@cocotb.test()
async def test_eight_rules_and_ties(dut):
    """Eight matching rules in one leaf: distinct ranks, equal ranks (rule id decides) and
    equal rank and rule id (slot decides), in shuffled slot orders."""
    bench = Bench(dut, 26)
    rng = bench.rng
    await bench.start()
    cases = []
    row = 10
    for family in (M.IPV4, M.IPV6):
        slots = row_slots(family)
        for kind in ("ranks", "rule ids", "slots", "mixed"):
            for _ in range(6):
                key = random_key(rng, family)
                chosen = sorted(rng.sample(range(slots), 8))
                rules = [None] * slots
                for number, slot in enumerate(chosen):
                    rule = rule_near(rng, key, bias=1.0)
                    rule["valid"] = 1
                    if kind == "ranks":
                        rule.update(rank=rng.getrandbits(16), rule_id=rng.getrandbits(8))
                    elif kind == "rule ids":
                        rule.update(rank=77, rule_id=rng.getrandbits(8))
                    elif kind == "slots":
                        rule.update(rank=77, rule_id=234)
                    else:
                        rule.update(rank=rng.choice([5, 6]), rule_id=rng.choice([9, 10]))
                    rules[slot] = rule
                # the filler slots outside the leaf would win if they were read
                for slot in range(slots):
                    if rules[slot] is None:
                        rules[slot] = rule_near(rng, key, bias=1.0)
                        rules[slot].update(valid=1, rank=0, rule_id=0)
                bench.write_row(row, row_words(family, rules))
                mask = sum(1 << slot for slot in chosen)
                cases.append(walk_record(key, row, mask, random_action(rng)))
                row += 1
    await bench.send_walks(cases)
    assert bench.results == len(cases)
    assert bench.hits == len(cases)


@cocotb.test()
async def test_lane_errors(dut):
    """A double-bit word in a lane the key reads gives an error and an uncorrectable event. The
    same word in a lane outside the leaf gives neither, a single-bit word is corrected and
    logged, and keys without apply, with a walk error or away from a leaf read nothing."""
    bench = Bench(dut, 27)
    rng = bench.rng
    await bench.start()
    rows = {}
    for row in range(20, 36):
        family = row % 2
        key = random_key(rng, family)
        slots = row_slots(family)
        rules = [rule_near(rng, key, bias=0.95) for _ in range(slots)]
        words = row_words(family, rules)
        bench.write_row(row, words)
        bad_lane = rng.randrange(M.LANES)
        single_lane = (bad_lane + 1 + rng.randrange(M.LANES - 1)) % M.LANES
        bits = rng.sample(range(M.LANE_WORD_W), 2)
        bench.post_write(bad_lane, row, words[bad_lane], flip=(1 << bits[0]) | (1 << bits[1]))
        bench.post_write(single_lane, row, words[single_lane],
                         flip=1 << rng.randrange(M.LANE_WORD_W))
        rows[row] = (family, key, bad_lane, single_lane)
    await bench.drain()
    counts = dict(error=0, clean=0)
    for _ in range(1500):
        row = rng.randrange(20, 36)
        family, key, bad_lane, single_lane = rows[row]
        slots = row_slots(family)
        lane_slots = [bad_lane] if family == M.IPV6 else [2 * bad_lane, 2 * bad_lane + 1]
        roll = rng.random()
        if roll < 0.35:
            mask = random_mask(rng, family) | (1 << rng.choice(lane_slots))
            while bin(mask).count("1") > 8:
                mask &= mask - 1
            if not any(mask >> slot & 1 for slot in lane_slots):
                mask |= 1 << rng.choice(lane_slots)
                while bin(mask).count("1") > 8:
                    mask &= ~(1 << rng.choice([s for s in range(slots) if mask >> s & 1
                                               and s not in lane_slots]))
        else:
            mask = random_mask(rng, family) & ~sum(1 << slot for slot in lane_slots)
        record = walk_record(key, row, mask, random_action(rng))
        special = rng.random()
        if special < 0.05:
            record["apply"] = 0
            record["slot_mask"] = FULL
        elif special < 0.1:
            record["error"] = 1
            record["slot_mask"] = FULL
        elif special < 0.15:
            record["leaf"] = 0
            record["slot_mask"] = FULL
        words, bad = bench.words_for(record, bench.cycle + 1)
        counts["error" if M.leaf_match(record, words, bad)["error"] else "clean"] += 1
        await bench.key(record)
        if rng.random() < 0.1:
            await bench.step(None)
    await bench.drain()
    assert not bench.expected_ecc, f"{len(bench.expected_ecc)} ECC events missing"
    dut._log.info("%d results, %d hits, %d errors, %d ECC events, %s", bench.results,
                  bench.hits, bench.errors, bench.ecc_seen, counts)
    assert bench.errors == counts["error"] and counts["error"] > 400
    assert counts["clean"] > 700
    assert bench.ecc_seen > 600


@cocotb.test()
async def test_counter_range(dut):
    """A winning rule with count set and a rule id past the rule counters gives an error
    with the default action, while a lower-priority rule or an uncounted rule does not."""
    bench = Bench(dut, 26)
    rng = bench.rng
    await bench.start()
    beyond = M.RULE_COUNTER_DEPTH
    cases = {
        "counted winner past the counters": [(0, beyond, 1), (1, 5, 1)],
        "counted winner on the last counter": [(0, beyond - 1, 1), (1, beyond, 1)],
        "uncounted winner past the counters": [(0, (1 << 14) - 1, 0), (1, 7, 1)],
        "counted loser past the counters": [(1, beyond + 9, 1), (0, 3, 1)],
    }
    walks = {}
    for row, (name, ranked) in enumerate(cases.items()):
        family = row % 2
        rules = []
        for rank, rule_id, count in ranked:
            rule = open_rule(rng, family)
            rule.update(rank=rank, rule_id=rule_id, count=count)
            rules.append(rule)
        rules += [None] * (row_slots(family) - len(rules))
        bench.write_row(row, row_words(family, rules))
        walks[name] = walk_record(random_key(rng, family), row, 0b11, random_action(rng))
    await bench.drain()
    outcomes = {}
    for name, walk in walks.items():
        before = (bench.hits, bench.errors)
        for _ in range(4):
            await bench.key(walk)
        await bench.drain()
        outcomes[name] = (bench.hits - before[0], bench.errors - before[1])
    dut._log.info("hits and errors per case %s", outcomes)
    assert outcomes["counted winner past the counters"] == (0, 4)
    for name in ("counted winner on the last counter", "uncounted winner past the counters",
                 "counted loser past the counters"):
        assert outcomes[name] == (4, 0), name
