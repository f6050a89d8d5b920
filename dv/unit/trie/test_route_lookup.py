import random
import sys
from collections import Counter, deque
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

from trie_model import (
    ECC_EVENT,
    FULL_DEPTHS,
    RESULT_DEPTH,
    RESULTS_PER_WORD,
    ROUTE_RES_W,
    INIT_BUS,
    LOOKUP_KEY,
    MAINT_DONE,
    MAINT_HEAD,
    MAINT_RSP,
    MEM_ROUTE_RESULT,
    MEM_TRIE_L1,
    REQ_ROUTE,
    ROUTE_OUT,
    SRC_DEFAULT,
    SRC_NONE,
    SRC_TRIE,
    SLOT,
    STAGE_INTAKE_OUT,
    STAGE_ROUTE_OUT,
    build_trie,
    has_child_level,
    level_reference,
    lpm,
    mem_stage,
    mem_width,
    random_result,
    random_routes,
    root_word,
    address_under,
    secded_check,
    walk_image,
)

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))

from uaru_model.codec import host_buckets  # noqa: E402

ROUTE_LATENCY = STAGE_ROUTE_OUT - STAGE_INTAKE_OUT  # output for a key presented at stage 4
INTAKE_DELAY = 3  # stage 1 slot to the stage 4 record
NUM_ROUTE_MEM = 12
ECC_SRC_LOOKUP = 0
HOST_BUCKETS = 12288
INIT_WORDS = HOST_BUCKETS  # every host bucket; the trie words used sit below 512
MEM_HOST_SLOT0 = 15
SRC_HOST = 4


# ---------------------------------------------------------------------------
# FABRIC AND INTAKE EMULATION
# ---------------------------------------------------------------------------
class Bench:
    """Drives one slot per cycle at stage 4, plays the maintenance arbiter (ordered head,
    pop on done, min_seq from the performing bubble) and checks every stage-42 record."""

    def __init__(self, dut, rng):
        self.dut = dut
        self.rng = rng
        self.queue = deque()
        self.min_seq = 0
        self.seq = 0
        self.key_num = 0
        self.cycle = 0
        self.expected_out = {}
        self.expected_rsp = {}
        self.watch_ecc = {}
        self.rsp_seen = 0
        self.init_addr = None
        self.checked_keys = 0
        self.checked_hits = 0
        self.coverage = Counter()
        self.performed = []
        self.ecc_seen = 0
        self.intake_stages = deque([None] * INTAKE_DELAY)

    def post(self, mem, addr, write, data=0, raw=False, check=0):
        self.queue.append(
            {
                "requester": REQ_ROUTE,
                "mem": mem,
                "addr": addr,
                "write": int(write),
                "raw": int(raw),
                "commit": 0,
                "wcheck": check,
                "wdata": data,
            }
        )

    def reset_state(self):
        self.queue.clear()
        self.min_seq = 0
        self.seq = 0
        self.key_num = 0
        self.expected_out.clear()
        self.expected_rsp.clear()

    async def step(self, kind="idle", key=None, expect=None, rst_n=1):
        """One cycle. kind is idle, bubble or key; expect is the route result of a key. The
        slot enters at stage 1 and its record is presented at stage 4 three cycles later."""
        dut = self.dut
        await FallingEdge(dut.clk)
        dut.rst_n.value = rst_n
        slot = {"valid": 0, "key": 0, "seq": self.rng.getrandbits(16), "key_num": 0}
        if kind == "bubble":
            self.seq = (self.seq + 1) & 0xFFFF
            slot = {"valid": 1, "key": 0, "seq": self.seq, "key_num": self.key_num}
        elif kind == "key":
            slot = {"valid": 1, "key": 1, "seq": self.seq, "key_num": self.key_num}
            self.key_num += 1
        record = dict(key or {}) if kind == "key" else self.random_fill()
        record["slot"] = slot
        dut.intake_route_slot_s1.value = SLOT.pack(slot)
        if not rst_n:
            # records still in the intake are lost with the reset
            self.intake_stages = deque([None] * INTAKE_DELAY)
        self.intake_stages.append((kind, record, expect))
        kind, record, expect = self.intake_stages.popleft() or ("idle", self.idle_record(), None)
        slot = record["slot"]
        dut.intake_route_key_s4.value = LOOKUP_KEY.pack(record)

        head = {"valid": 0, "min_seq": self.min_seq}
        if self.queue:
            head = {"valid": 1, "min_seq": self.min_seq, "req": self.queue[0]}
        dut.fabric_ram_head.value = MAINT_HEAD.pack(head)
        init = {"active": 0, "addr": self.rng.getrandbits(24)}
        if self.init_addr is not None:
            init = {"active": 1, "addr": self.init_addr}
        dut.fabric_ram_init.value = INIT_BUS.pack(init)

        if rst_n and slot["valid"]:
            out = {"slot": slot}
            if kind == "key":
                out.update(
                    tag=record["tag"],
                    family=record["family"],
                    flow_hash=record["flow_hash"],
                    pkt_len=record["pkt_len"],
                    route_enable=record["route_enable"],
                    expect=expect,
                )
            self.expected_out[self.cycle + ROUTE_LATENCY] = out

        await ReadOnly()
        self.check_done(head)
        self.check_rsp()
        self.check_out(rst_n)
        self.check_ecc()
        self.cycle += 1

    def idle_record(self):
        """Filler for stage 4 while the intake stages are still empty. It draws nothing
        from the generator, so the stimulus stream stays the same."""
        return {
            "tag": 0,
            "family": 0,
            "vrf": 0,
            "dst_addr": 0,
            "flow_hash": 0,
            "pkt_len": 0,
            "route_enable": 0,
            "slot": {"valid": 0, "key": 0, "seq": 0, "key_num": 0},
        }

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

    def check_done(self, head):
        done = MAINT_DONE.unpack(self.dut.route_fabric_done.value)
        if not done["valid"]:
            return
        assert head["valid"], f"cycle {self.cycle}: done without a head"
        req = self.queue.popleft()
        stage_slot_seq = done["seq"]
        diff = (stage_slot_seq - self.min_seq) & 0xFFFF
        assert diff < 0x8000, f"cycle {self.cycle}: performed in a bubble older than min_seq"
        self.min_seq = stage_slot_seq
        self.performed.append((done["key_num"], req))
        if not req["write"]:
            self.expected_rsp[self.cycle + 1] = req

    def check_rsp(self):
        rsp = MAINT_RSP.unpack(self.dut.route_fabric_rsp.value)
        req = self.expected_rsp.pop(self.cycle, None)
        if req is None:
            assert rsp["valid"] == 0, f"cycle {self.cycle}: unexpected response"
            return
        assert rsp["valid"] == 1, f"cycle {self.cycle}: response missing"
        assert (rsp["mem"], rsp["addr"], rsp["requester"]) == (
            req["mem"],
            req["addr"],
            req["requester"],
        )
        want = req.get("expect_data")
        assert rsp["rdata"] == want, f"cycle {self.cycle}: read {rsp['rdata']:#x} want {want:#x}"
        assert rsp["err_corr"] == 0 and rsp["err_uncorr"] == 0
        self.rsp_seen += 1

    def check_out(self, rst_n):
        out = ROUTE_OUT.unpack(self.dut.route_nexthop_out_s42.value)
        want = self.expected_out.pop(self.cycle, None)
        if want is None or not rst_n:
            assert out["slot"]["valid"] == 0, f"cycle {self.cycle}: output slot with nothing sent"
            return
        assert out["slot"] == want["slot"], f"cycle {self.cycle}: slot {out['slot']} {want['slot']}"
        if not want["slot"]["key"]:
            return
        for field in ("tag", "family", "flow_hash", "pkt_len", "route_enable"):
            assert out[field] == want[field], f"cycle {self.cycle}: {field}"
        if callable(want["expect"]):
            want["expect"] = want["expect"](want["slot"]["key_num"])
        error, hit, source, result, length = want["expect"]
        got = (out["lookup_error"], out["hit"], out["source"], out["result"], out["match_len"])
        assert got == (error, hit, source, result, length), (
            f"cycle {self.cycle} key {want['slot']['key_num']}: got {got} want "
            f"{(error, hit, source, result, length)}"
        )
        self.checked_keys += 1
        self.checked_hits += hit
        if not want["route_enable"]:
            self.coverage["route disabled"] += 1
        elif error:
            self.coverage["lookup error"] += 1
        else:
            self.coverage[(want["family"], source, length)] += 1

    def check_ecc(self):
        for mem in range(NUM_ROUTE_MEM):
            event = ECC_EVENT.unpack(self.dut.route_fabric_ecc[mem].value)
            want = self.watch_ecc.get((self.cycle, mem))
            if want is None:
                assert event["valid"] == 0, f"cycle {self.cycle}: ECC event on port {mem}"
                continue
            assert event["valid"] == 1, f"cycle {self.cycle}: ECC event missing on port {mem}"
            assert (event["mem"], event["addr"], event["uncorr"], event["source"]) == want
            self.ecc_seen += 1

    async def drain(self, limit=400):
        """Bubbles until the queue is empty, then idles until the pipeline is empty."""
        for _ in range(limit):
            if not self.queue:
                break
            await self.step("bubble")
        assert not self.queue, "maintenance queue did not drain"
        for _ in range(ROUTE_LATENCY + 4):
            await self.step("idle")


# ---------------------------------------------------------------------------
# STIMULUS
# ---------------------------------------------------------------------------
def make_routes(rng):
    routes = {}
    bases = {}
    for family, vrf, count in ((0, 0, 160), (0, 3, 40), (1, 0, 120), (1, 9, 40)):
        bases[(family, vrf)], routes[(family, vrf)] = random_routes(rng, family, vrf, count)
    return routes, bases


def random_key(rng, routes, bases):
    family, vrf = rng.choice(list(routes) + [(0, 77), (1, 200)])
    width = 32 if family == 0 else 128
    table = routes.get((family, vrf), {})
    choice = rng.random()
    if table and choice < 0.6:
        addr = address_under(rng, family, rng.choice(list(table)))
    elif (family, vrf) in bases and choice < 0.85:
        base = rng.choice(bases[(family, vrf)])
        addr = base ^ (rng.getrandbits(width) >> rng.randint(1, width))
    else:
        addr = rng.getrandbits(width)
    if family == 0:
        addr |= rng.getrandbits(96) << 32  # ignored above bit 31
    return {
        "tag": rng.getrandbits(16),
        "family": family,
        "vrf": vrf,
        "dst_addr": addr,
        "flow_hash": rng.getrandbits(32),
        "pkt_len": rng.getrandbits(16),
        "route_enable": int(rng.random() < 0.95),
    }


def expectation(images, routes, key, bad=()):
    """Expected (lookup_error, hit, source, result, match_len) and the words read."""
    if not key["route_enable"]:
        return (0, 0, SRC_NONE, 0, 0), []
    family, vrf, addr = key["family"], key["vrf"], key["dst_addr"]
    brute = lpm(routes, family, vrf, addr)
    walked, reads = walk_image(images, family, vrf, addr)
    assert walked == brute, f"trie builder disagrees with the route set: {walked} {brute}"
    for index, word in enumerate(reads):
        if word in bad:
            return (1, 0, SRC_NONE, 0, 0), reads[: index + 1]
    return (0,) + brute, reads


async def start(dut, rng):
    Clock(dut.clk, 10, unit="ns").start()
    bench = Bench(dut, rng)
    dut.rst_n.value = 0
    dut.intake_route_key_s4.value = 0
    dut.intake_route_slot_s1.value = 0
    dut.fabric_ram_head.value = 0
    dut.fabric_ram_init.value = 0
    for _ in range(3):
        await FallingEdge(dut.clk)

    # Zero the words every key reads, as the init engine does
    bench.init_addr = 0
    await bench.step("idle")
    for addr in range(INIT_WORDS):
        bench.init_addr = addr
        await bench.step("idle")
    bench.init_addr = None
    return bench


async def load(bench, images):
    writes = [
        (mem, addr, data)
        for mem, words in images.items()
        for addr, data in sorted(words.items())
    ]
    writes.sort(key=lambda write: -mem_stage(write[0]))
    for mem, addr, data in writes:
        bench.post(mem, addr, True, data)
    start_cycle = bench.cycle
    await bench.drain(limit=4 * len(writes) + 100)
    bench.dut._log.info(
        "loaded %d words in %d cycles", len(writes), bench.cycle - start_cycle
    )


async def run_keys(bench, images, routes, bases, count, bad=()):
    rng = bench.rng
    for _ in range(count):
        draw = rng.random()
        if draw < 0.08:
            await bench.step("bubble")
        elif draw < 0.14:
            await bench.step("idle")
        else:
            key = random_key(rng, routes, bases)
            want, _ = expectation(images, routes, key, bad)
            await bench.step("key", key, want)


# ---------------------------------------------------------------------------
# TESTS
# ---------------------------------------------------------------------------
@cocotb.test()
async def lookups_match_brute_force(dut):
    """Random IPv4 and IPv6 route sets loaded by maintenance writes, then keys, bubbles and
    idle cycles checked at stage 42 against a brute-force longest match."""
    rng = random.Random(4242)
    bench = await start(dut, rng)
    routes, bases = make_routes(rng)
    images = build_trie(routes, rng)
    await load(bench, images)

    # Read back a root word and a result word while keys flow
    for mem in (MEM_TRIE_L1, MEM_ROUTE_RESULT):
        addr = rng.choice(sorted(images[mem]))
        bench.post(mem, addr, False)
        bench.queue[-1]["expect_data"] = images[mem][addr]

    await run_keys(bench, images, routes, bases, 3000)
    await bench.drain()
    dut._log.info("%d keys checked, %d hits", bench.checked_keys, bench.checked_hits)
    assert bench.checked_keys > 2000
    assert bench.checked_hits > bench.checked_keys // 3
    coverage = bench.coverage
    assert coverage["route disabled"] > 0
    for family in (0, 1):
        assert coverage[(family, SRC_NONE, 0)] > 0, f"family {family} never missed"
        assert coverage[(family, SRC_DEFAULT, 0)] > 0, f"family {family} never took /0"
    assert coverage[(0, SRC_TRIE, 31)] > 0, "no IPv4 /31 match"
    assert any(coverage[(1, SRC_TRIE, length)] for length in range(61, 65)), "level 11 unused"
    assert any(coverage[(0, SRC_TRIE, length)] for length in range(1, 7)), "no root match"
    assert bench.rsp_seen == 2


@cocotb.test()
async def planted_errors(dut):
    """An uncorrectable node word gives lookup_error to every key that reads it, a corrected
    result word gives the right route, and each read reports its ECC event."""
    rng = random.Random(777)
    bench = await start(dut, rng)
    routes, bases = make_routes(rng)
    images = build_trie(routes, rng)
    await load(bench, images)

    # Pick a level-3 node and a result word that many keys read
    keys = [random_key(rng, routes, bases) for _ in range(2000)]
    usage = {}
    for key in keys:
        if key["route_enable"]:
            _, reads = walk_image(images, key["family"], key["vrf"], key["dst_addr"])
            for word in reads:
                usage[word] = usage.get(word, 0) + 1
    node = max((word for word in usage if word[0] == 2), key=lambda word: usage[word])
    result = max(
        (word for word in usage if word[0] == MEM_ROUTE_RESULT), key=lambda word: usage[word]
    )
    node_data = images[node[0]][node[1]]
    result_data = images[result[0]][result[1]]
    width = mem_width(node[0])
    bench.post(
        node[0],
        node[1],
        True,
        node_data ^ (1 << 3) ^ (1 << (width - 5)),
        raw=True,
        check=secded_check(node_data, width),
    )
    bench.post(
        result[0],
        result[1],
        True,
        result_data ^ (1 << 5),
        raw=True,
        check=secded_check(result_data, mem_width(result[0])),
    )
    await bench.drain()

    # Expected events for every read of the two words
    bench.watch_ecc = {}
    errors = 0
    for key in keys:
        want, reads = expectation(images, routes, key, bad={node})
        for index, (mem, addr) in enumerate(reads):
            if (mem, addr) in (node, result):
                cycle = bench.cycle + INTAKE_DELAY + mem_stage(mem) - STAGE_INTAKE_OUT + 2
                bench.watch_ecc[(cycle, mem)] = (mem, addr, int((mem, addr) == node), ECC_SRC_LOOKUP)
        errors += want[0]
        await bench.step("key", key, want)
    await bench.drain()
    dut._log.info("%d keys, %d lookup errors, %d ECC events", len(keys), errors, bench.ecc_seen)
    assert errors > 0, "no key read the planted node"
    assert bench.ecc_seen > errors, "no corrected event seen"

    # Repair both words, then every key is clean again
    bench.watch_ecc = {}
    bench.post(node[0], node[1], True, node_data)
    bench.post(result[0], result[1], True, result_data)
    await bench.drain()
    for key in keys[:500]:
        want, _ = expectation(images, routes, key)
        await bench.step("key", key, want)
    await bench.drain()


@cocotb.test()
async def reset_in_traffic(dut):
    """A reset drops the records in flight, the tables survive it, and a key in the first
    cycle after the reset is looked up correctly."""
    rng = random.Random(99)
    bench = await start(dut, rng)
    routes, bases = make_routes(rng)
    images = build_trie(routes, rng)
    await load(bench, images)
    await run_keys(bench, images, routes, bases, 200)

    for _ in range(2):
        await bench.step("idle", rst_n=0)
    bench.reset_state()
    checked = bench.checked_keys
    key = random_key(rng, routes, bases)
    key["route_enable"] = 1
    want, _ = expectation(images, routes, key)
    await bench.step("key", key, want)
    await run_keys(bench, images, routes, bases, 300)
    await bench.drain()
    assert bench.checked_keys - checked > 150


@cocotb.test()
async def updates_in_key_order(dut):
    """Result words and /0 routes rewritten under traffic: a key sees a write exactly when
    the bubble that performed it was accepted before the key."""
    rng = random.Random(31337)
    bench = await start(dut, rng)
    routes, bases = make_routes(rng)
    images = build_trie(routes, rng)
    await load(bench, images)
    bench.performed.clear()

    def expect_at(key):
        def resolve(key_num):
            view = {mem: dict(words) for mem, words in images.items()}
            for done_key_num, req in bench.performed:
                if req["write"] and done_key_num <= key_num:
                    view[req["mem"]][req["addr"]] = req["wdata"]
            if not key["route_enable"]:
                return (0, 0, SRC_NONE, 0, 0)
            walked, _ = walk_image(view, key["family"], key["vrf"], key["dst_addr"])
            return (0,) + walked

        return resolve

    # Writes only change results, so every walk keeps its shape
    roots = sorted(images[MEM_TRIE_L1])
    results = sorted(images[MEM_ROUTE_RESULT])
    latest = {mem: dict(words) for mem, words in images.items()}
    posted = 0
    for cycle in range(2400):
        if cycle % 30 == 0:
            if rng.random() < 0.3:
                addr = rng.choice(roots)
                node = latest[MEM_TRIE_L1][addr] & ((1 << 224) - 1)
                data = root_word(rng.randrange(2), random_result(rng), node)
                mem = MEM_TRIE_L1
            else:
                addr = rng.choice(results)
                data = sum(random_result(rng) << (18 * lane) for lane in range(4))
                mem = MEM_ROUTE_RESULT
            latest[mem][addr] = data
            bench.post(mem, addr, True, data)
            posted += 1
        if cycle % 8 == 7:
            await bench.step("bubble")
        else:
            key = random_key(rng, routes, bases)
            await bench.step("key", key, expect_at(key))
    await bench.drain()
    writes = [req for _, req in bench.performed if req["write"]]
    dut._log.info("%d writes performed, %d keys checked", len(writes), bench.checked_keys)
    assert len(writes) == posted
    assert bench.checked_keys > 1500


def host_slot_word(family, vrf, addr, result):
    """host_slot_t: valid 155, family 154, VRF 153:146, result 145:128, address 127:0."""
    return (1 << 155) | (family << 154) | (vrf << 146) | (result << 128) | addr


@cocotb.test()
async def host_route_over_bad_result_word(dut):
    """Keys that the host table decides may read the trie result word behind them. An
    uncorrectable error in that word must not flag them or reach the ECC events, while keys
    without a host route that read the word get lookup_error and report it."""
    rng = random.Random(2718)
    bench = await start(dut, rng)
    routes, bases = make_routes(rng)
    images = build_trie(routes, rng)
    await load(bench, images)

    # Keys whose trie match reads a result word, and the word most of them read
    keys = []
    for _ in range(4000):
        key = random_key(rng, routes, bases)
        key["route_enable"] = 1
        want, reads = expectation(images, routes, key)
        if want[2] == SRC_TRIE:
            key["result_word"] = reads[-1]
            keys.append(key)
    usage = Counter(key["result_word"] for key in keys)
    bad_word = usage.most_common(1)[0][0]
    readers = [key for key in keys if key["result_word"] == bad_word]
    assert len(readers) >= 8, "no result word is shared by enough keys"

    # Host routes for half of the readers, placed in way 0 of their buckets
    host = {}
    used = Counter()
    for key in readers[::2]:
        family, vrf = key["family"], key["vrf"]
        addr = key["dst_addr"] & ((1 << 32) - 1) if family == 0 else key["dst_addr"]
        bucket = host_buckets(vrf, family, addr, HOST_BUCKETS)[0]
        if (family, vrf, addr) in host or used[bucket] == 4:
            continue
        result = random_result(rng)
        mem = MEM_HOST_SLOT0 + used[bucket]
        used[bucket] += 1
        bench.post(mem, bucket, True, host_slot_word(family, vrf, addr, result))
        host[(family, vrf, addr)] = result

    width = mem_width(MEM_ROUTE_RESULT)
    data = images[MEM_ROUTE_RESULT][bad_word[1]]
    bench.post(
        MEM_ROUTE_RESULT,
        bad_word[1],
        True,
        data ^ (1 << 2) ^ (1 << (width - 3)),
        raw=True,
        check=secded_check(data, width),
    )
    await bench.drain()

    # Readers in random order with other traffic between them
    bench.watch_ecc = {}
    hidden = flagged = 0
    for _ in range(3):
        for key in rng.sample(readers, len(readers)):
            family, vrf = key["family"], key["vrf"]
            addr = key["dst_addr"] & ((1 << 32) - 1) if family == 0 else key["dst_addr"]
            result = host.get((family, vrf, addr))
            if result is not None:
                want = (0, 1, SRC_HOST, result, 32 if family == 0 else 128)
                hidden += 1
            else:
                want = (1, 0, SRC_NONE, 0, 0)
                cycle = bench.cycle + INTAKE_DELAY + mem_stage(MEM_ROUTE_RESULT) + 2
                cycle -= STAGE_INTAKE_OUT
                bench.watch_ecc[(cycle, MEM_ROUTE_RESULT)] = (
                    MEM_ROUTE_RESULT,
                    bad_word[1],
                    1,
                    ECC_SRC_LOOKUP,
                )
                flagged += 1
            await bench.step("key", key, want)
            for _ in range(rng.randrange(3)):
                await bench.step(rng.choice(["idle", "bubble"]))
    await bench.drain()
    dut._log.info("%d host keys over the bad word, %d flagged keys", hidden, flagged)
    assert hidden > 0 and flagged > 0
    assert bench.ecc_seen == flagged


CHILD_BASE_LSB = 191
RESULT_BASE_LSB = 207
LOOKUP_ERROR = (1, 0, SRC_NONE, 0, 0)


def with_field(word, lsb, width, value):
    mask = ((1 << width) - 1) << lsb
    return (word & ~mask) | (value << lsb)


def walk_in_range(images, family, vrf, addr):
    """The key's route from the words as stored, where a child or result word at or above
    its memory's depth ends the walk with a lookup error instead of being truncated.
    Returns (expectation, steps), a step being ("child", mem, addr, child rank) for each word
    whose child the key followed and ("match", mem, addr, result rank) for its final match."""
    word = images[MEM_TRIE_L1].get((family << 8) | vrf, 0)
    default_valid = (word >> 242) & 1
    default_result = (word >> 224) & ((1 << ROUTE_RES_W) - 1)
    mem, where, match, path = MEM_TRIE_L1, (family << 8) | vrf, None, []
    level = 1
    while True:
        result_base = (word >> RESULT_BASE_LSB) & ((1 << 17) - 1)
        child_base = (word >> CHILD_BASE_LSB) & 0xFFFF
        found, ext_hit, child = level_reference(
            level,
            family,
            addr,
            (word >> 1) & ((1 << 126) - 1),
            (word >> 127) & ((1 << 64) - 1),
            result_base,
            child_base,
        )
        if found:
            match = found
            match_step = ("match", mem, where, found[1] - result_base * RESULTS_PER_WORD)
        if not (ext_hit and has_child_level(level, family)):
            break
        path.append(("child", mem, where, child - child_base))
        if child >= FULL_DEPTHS[level + 1]:
            return LOOKUP_ERROR, path
        level += 1
        mem, where = level - 1, child
        word = images[mem].get(child, 0)
    if match:
        path.append(match_step)
        length, entry = match
        if entry // RESULTS_PER_WORD >= RESULT_DEPTH:
            return LOOKUP_ERROR, path
        data = images[MEM_ROUTE_RESULT].get(entry // RESULTS_PER_WORD, 0)
        result = (data >> (ROUTE_RES_W * (entry % RESULTS_PER_WORD))) & ((1 << ROUTE_RES_W) - 1)
        return (0, 1, SRC_TRIE, result, length), path
    if default_valid:
        return (0, 1, SRC_DEFAULT, default_result, 0), path
    return (0, 0, SRC_NONE, 0, 0), path


async def relocate(bench, images, node, field_lsb, block_mem, new_base, words):
    """Move the child or result block of a node so that it starts at new_base, copying the
    words that still fit below the memory's depth, and rewrite the node word."""
    depth = RESULT_DEPTH if block_mem == MEM_ROUTE_RESULT else FULL_DEPTHS[block_mem + 1]
    width = 17 if field_lsb == RESULT_BASE_LSB else 16
    mem, addr = node
    old_base = (images[mem][addr] >> field_lsb) & ((1 << width) - 1)
    for offset in range(words):
        if new_base + offset < depth:
            data = images[block_mem].get(old_base + offset, 0)
            images[block_mem][new_base + offset] = data
            bench.post(block_mem, new_base + offset, True, data)
    images[mem][addr] = with_field(images[mem][addr], field_lsb, width, new_base)
    bench.post(mem, addr, True, images[mem][addr])
    await bench.drain()


async def run_readers(bench, images, keys, coverage):
    for key in keys:
        want, _ = walk_in_range(images, key["family"], key["vrf"], key["dst_addr"])
        coverage["beyond" if want == LOOKUP_ERROR else "inside"] += 1
        await bench.step("key", key, want)
        if bench.rng.random() < 0.3:
            await bench.step(bench.rng.choice(["idle", "bubble"]))
    await bench.drain()


@cocotb.test()
async def pointers_beyond_banks(dut):
    """Child and result blocks moved to the top of their memories. A block that ends exactly
    at the top is read as usual, a child or result word past the top gives lookup_error with
    no read and no ECC event, and a child base whose add carries out of 16 bits is caught
    rather than wrapped to a low word."""
    rng = random.Random(9191)
    bench = await start(dut, rng)
    routes, bases = make_routes(rng)
    images = build_trie(routes, rng)
    await load(bench, images)

    keys = []
    for _ in range(4000):
        key = random_key(rng, routes, bases)
        key["route_enable"] = 1
        keys.append(key)

    def users(kind, mems, high):
        """Among the nodes of the given memories, the one whose child (or final match) is used
        by most keys on both sides of a rank split, and the keys that use it. high(node, rank)
        tells the sides apart."""
        sides = {}
        for key in keys:
            _, path = walk_in_range(images, key["family"], key["vrf"], key["dst_addr"])
            for step, mem, where, rank in path:
                if step == kind and mem in mems:
                    sides.setdefault((mem, where), Counter())[high((mem, where), rank)] += 1
        node = max(sides, key=lambda node: min(sides[node][False], sides[node][True]))
        assert min(sides[node].values()) > 0 and len(sides[node]) == 2, "no node fits the split"
        readers = []
        for key in keys:
            _, path = walk_in_range(images, key["family"], key["vrf"], key["dst_addr"])
            if any(step[:3] == (kind,) + node for step in path):
                readers.append(key)
        return node, readers

    def children(node):
        return bin((images[node[0]][node[1]] >> 127) & ((1 << 64) - 1)).count("1")

    # No ECC event is expected anywhere in this test, so check_ecc fails on any
    coverage = Counter()
    bench.watch_ecc = {}

    # Child block of a level-2 node at the very end of level 3, then one word past it
    node, readers = users("child", (1,), lambda node, rank: rank == children(node) - 1)
    count = children(node)
    depth = FULL_DEPTHS[3]
    await relocate(bench, images, node, CHILD_BASE_LSB, 2, depth - count, count)
    await run_readers(bench, images, readers, coverage)
    assert coverage["beyond"] == 0, "a block that ends at the bank end was refused"
    await relocate(bench, images, node, CHILD_BASE_LSB, 2, depth - count + 1, count)
    await run_readers(bench, images, readers, coverage)
    assert coverage["beyond"] > 0, "no key used the child past the bank end"

    # Child base at the last word of level 4, so the next children carry out of 16 bits
    node, readers = users("child", (2,), lambda node, rank: rank > 0)
    before = Counter(coverage)
    await relocate(bench, images, node, CHILD_BASE_LSB, 3, FULL_DEPTHS[4] - 1, children(node))
    await run_readers(bench, images, readers, coverage)
    assert coverage["beyond"] > before["beyond"], "no key used a wrapped child"
    assert coverage["inside"] > before["inside"], "no key used the last word of level 4"

    # Result block at the last word of the result memory. Ranks 4 and up lie past the top
    # and alias low words, so those words get an uncorrectable error that nobody may see.
    node, readers = users("match", tuple(range(11)), lambda node, rank: rank >= 4)
    before = Counter(coverage)
    await relocate(bench, images, node, RESULT_BASE_LSB, MEM_ROUTE_RESULT, RESULT_DEPTH - 1, 32)
    planted = 0
    for alias in range(31):
        if alias not in images[MEM_ROUTE_RESULT]:
            bench.post(MEM_ROUTE_RESULT, alias, True, 0b11, raw=True, check=0)
            planted += 1
    await bench.drain()
    await run_readers(bench, images, readers, coverage)
    dut._log.info("pointer keys %s, %d aliased result words poisoned", dict(coverage), planted)
    assert coverage["beyond"] > before["beyond"], "no key used a result past the top"
    assert coverage["inside"] > before["inside"], "no key used the last result word"
    assert planted > 0, "every aliased result word is in use"


# ---------------------------------------------------------------------------
# PYTEST ENTRY
# ---------------------------------------------------------------------------
def test_route_lookup():
    from trie_runner import run

    run(toplevel="uaru_route_lookup", test_module="test_route_lookup", build_name="route_lookup")
