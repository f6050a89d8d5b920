"""Helpers shared by the reset, exhaustion and design-review tests.

Trie words are decoded from the formats of the package (trie_node_t, trie_root_t) only to
find the address of a node for fault planting. Expected results never come from them.
"""

import cocotb
from cocotb.triggers import RisingEdge

from uaru_model import Expectation, Key, Result, UaruModel, flow_hash, mem_read, mem_write, secded
from uaru_model.consts import (
    ADDR_BITS,
    CSR_ALLOC_FREE_BASE,
    CSR_ERRLOG_ENTRY0,
    CSR_ERRLOG_ENTRY1,
    CSR_ERRLOG_STATUS,
    FAMILY_IPV4,
    MEM_TRIE_ROOT,
    RES_LOOKUP_ERROR,
    ST_OK,
    ST_OUT_OF_MEMORY,
    mem_data_bits,
)

STRIDE = 6
ALLOCATORS = 11  # trie levels 2 to 11 and the route results


# TRIE WORDS
def node_fields(word):
    """Fields of a trie_node_t word (also the low 224 bits of a root word)."""
    return {
        "int_bitmap": (word >> 1) & ((1 << 126) - 1),
        "ext_bitmap": (word >> 127) & ((1 << 64) - 1),
        "child_base": (word >> 191) & 0xFFFF,
        "result_base": (word >> 207) & 0x1FFFF,
        "default_result": (word >> 224) & 0x3FFFF,
        "default_valid": (word >> 242) & 1,
    }


def stride_value(family, address, level):
    """Six address bits that select the child below trie level level (1 is the root)."""
    width = ADDR_BITS[family]
    shift = width - STRIDE * level
    if shift >= 0:
        return (address >> shift) & 0x3F
    return (address << -shift) & 0x3F


def internal_bit(relative_length, value):
    """Internal bitmap bit of a prefix relative_length (1 to 6) bits into a node, whose
    top bits are value."""
    return (1 << relative_length) - 2 + value


def child_address(fields, value):
    """Word of the child for value in the next bank, or None if the child is absent."""
    ext = fields["ext_bitmap"]
    if not (ext >> value) & 1:
        return None
    return fields["child_base"] + bin(ext & ((1 << value) - 1)).count("1")


def node_children(routes, family, address, level):
    """Chunk values of the children of the trie node at level (1 is the root) on the path of
    address, derived from a route set of (length, prefix) pairs and never from trie words.
    A child exists for every chunk under the node's path that leads to a trie route longer
    than the node's own lengths."""
    width = ADDR_BITS[family]
    longest = 31 if family == FAMILY_IPV4 else 64
    path = STRIDE * (level - 1)
    children = set()
    for length, prefix in routes:
        if not STRIDE * level < length <= longest:
            continue
        if prefix >> (width - path) != address >> (width - path):
            continue
        children.add(stride_value(family, prefix, level))
    return children


# RAW MEMORY ACCESS
class MemWord:
    """A MEM_READ answer: data, stored check bits and the error flags."""

    def __init__(self, mem, addr, completion):
        self.mem = mem
        self.addr = addr
        self.check, self.syndrome, self.corrected, self.uncorrectable = completion.mem_read_fields()
        self.data = completion.extra
        self.width = mem_data_bits(mem)


async def read_word(env, mem, addr, tag=0x6000):
    """MEM_READ one word; fails unless the completion is OK."""
    completion = await env.command(mem_read(mem, addr, tag=tag))
    if completion.status != ST_OK:
        raise AssertionError(f"MEM_READ of memory {mem} word {addr} completed {completion.status_name}")
    return MemWord(mem, addr, completion)


async def write_word(env, mem, addr, data, check=0, encode=True, tag=0x6100):
    """MEM_WRITE one word and return its completion (status is checked by the model)."""
    return await env.command(mem_write(mem, addr, data, check=check, encode=encode, tag=tag))


def double_error(mem, addr, data):
    """MEM_WRITE of data with two data bits flipped under the check bits of the clean data."""
    return mem_write(mem, addr, data ^ 0b11, check=secded.encode(data, mem_data_bits(mem)), encode=False)


def single_bit_syndrome(mem, bit):
    """Syndrome of codeword bit bit flipped alone, as MEM_INJECT numbers it, which SECDED makes
    independent of the data."""
    width = mem_data_bits(mem)
    data = 1 << bit if bit < width else 0
    check = 1 << (bit - width) if bit >= width else 0
    syndrome, corrected = secded.decode(data, check, width)[1:3]
    assert corrected, f"bit {bit} of memory {mem} is not a correctable position"
    return syndrome


def flip_bits(value, positions):
    for position in positions:
        value ^= 1 << position
    return value


async def find_trie_node(env, vrf, family, address, level):
    """Memory id, address and MEM_READ word of the trie node at level (2 to 11) on the
    path of address. Fails if the path stops early."""
    word = await read_word(env, MEM_TRIE_ROOT, (family << 8) | vrf)
    if word.syndrome:
        raise AssertionError(f"root word of VRF {vrf} family {family} reads syndrome {word.syndrome:#x}")
    for current in range(1, level):
        value = stride_value(family, address, current)
        child = child_address(node_fields(word.data), value)
        if child is None:
            raise AssertionError(
                f"trie walk of {address:#x} stopped at level {current}: no child {value} in external bitmap"
            )
        word = await read_word(env, current, child)
    return word


# PLANTED FAULTS IN THE MODEL
class PlantedModel(UaruModel):
    """UaruModel that also knows which keys cross a trie word planted with MEM_WRITE.

    The trie words are opaque to the model, so a test registers each node it plants with
    watch_node(). A key that crosses a watched node while the node's last MEM_WRITE (in
    key order, by commit point) holds an uncorrectable codeword expects LOOKUP_ERROR.
    """

    def __init__(self, *args, **kwargs):
        super().__init__(*args, **kwargs)
        self.watched = []

    def watch_node(self, mem, addr, vrf, family, prefix, length):
        """Keys of (vrf, family) whose address starts with prefix/length read word addr of
        memory mem."""
        self.watched.append((mem, addr, vrf, family, prefix, length))

    def candidates(self, key, key_num):
        self._move_view(key_num)
        for mem, addr, vrf, family, prefix, length in self.watched:
            if (mem, addr) not in self.view.words:
                continue
            if key.family != family or key.vrf != vrf or key.ingress_class != 0:
                continue
            width = ADDR_BITS[family]
            if (key.lookup_addr() >> (width - length)) != (prefix >> (width - length)):
                continue
            data, check = self.view.words[(mem, addr)]
            if secded.decode(data, check, mem_data_bits(mem))[3]:
                result = Result(tag=key.tag & 0xFFFF, flow_hash=flow_hash(key), status=RES_LOOKUP_ERROR)
                return [Expectation(result, ignore=("match_len",), note=f"planted error in memory {mem} word {addr}")]
        return super().candidates(key, key_num)


def use_planted_model(env):
    """Swap the env's fresh model for a PlantedModel (call right after env.start())."""
    model = PlantedModel(env.size, **env.model_options)
    env.model = model
    env.sb.model = model
    return model


# ERROR LOG
def errlog_entry(low, high):
    value = low | (high << 32)
    return {
        "mem": value & 0x3F,
        "addr": (value >> 6) & 0xFFFFFF,
        "syndrome": (value >> 30) & 0xFFFF,
        "uncorrectable": (value >> 46) & 1,
        "source": (value >> 47) & 3,
        "repeat": (value >> 49) & 0x7FFF,
    }


async def errlog_head(env):
    status = await env.csr_read(CSR_ERRLOG_STATUS)
    low = await env.csr_read(CSR_ERRLOG_ENTRY0)
    high = await env.csr_read(CSR_ERRLOG_ENTRY1)
    return status, errlog_entry(low, high)


# TRAFFIC
class Traffic:
    """Keys streamed from make_key until stop(). Use start(), then stop() and env.drain()."""

    def __init__(self, env, make_key, depth=32):
        self.env = env
        self.make_key = make_key
        self.depth = depth
        self.running = False

    def start(self):
        self.running = True
        cocotb.start_soon(self.env.stream_keys(lambda: self.make_key(), lambda: not self.running, self.depth))
        return self

    async def stop(self, drain=True):
        self.running = False
        await RisingEdge(self.env.dut.clk)
        if drain:
            await self.env.drain()


def hold_pattern(rng, hold_min, hold_max, free_min, free_max, ready_fraction=0.5):
    """Pause generator with long holds (never ready) between random stretches."""
    while True:
        for _ in range(rng.randint(hold_min, hold_max)):
            yield True
        for _ in range(rng.randint(free_min, free_max)):
            yield rng.random() >= ready_fraction


def stall_phases(stall, free):
    """Pause generator: stall cycles never ready, then free cycles always ready, repeated."""
    while True:
        for _ in range(stall):
            yield True
        for _ in range(free):
            yield False


def ipv4(a, b, c, d):
    return (a << 24) | (b << 16) | (c << 8) | d


def key_to(env_tag, vrf, family, address, rng, ingress_class=0):
    """A key to address with random 5-tuple fields."""
    width = ADDR_BITS[family]
    return Key(
        tag=env_tag & 0xFFFF,
        ingress_class=ingress_class,
        family=family,
        vrf=vrf,
        pkt_len=rng.randint(64, 1500),
        src_addr=rng.getrandbits(width),
        dst_addr=address,
        proto=rng.choice([6, 17]),
        src_port=rng.getrandbits(16),
        dst_port=rng.getrandbits(16),
        dscp=rng.getrandbits(6),
        tcp_flags=rng.getrandbits(8),
    )


class AimedKeys:
    """Key maker aimed at a list of (vrf, family, prefix, length) regions, with tags
    counting up from tag_base."""

    def __init__(self, rng, regions, tag_base=0, miss_share=0.05, vrfs=(0,)):
        self.rng = rng
        self.regions = list(regions)
        self.tag = tag_base
        self.miss_share = miss_share
        self.vrfs = list(vrfs)

    def __call__(self):
        rng = self.rng
        if self.regions and rng.random() >= self.miss_share:
            vrf, family, prefix, length = rng.choice(self.regions)
            width = ADDR_BITS[family]
            low = width - length
            address = prefix | (rng.getrandbits(low) if low else 0)
        else:
            vrf, family = rng.choice(self.vrfs), FAMILY_IPV4
            address = rng.getrandbits(32)
        key = key_to(self.tag, vrf, family, address, rng)
        self.tag += 1
        return key


# COUNTERS
async def check_counters(env):
    """KEYS, RESULTS, COMMANDS and COMPLETIONS against the monitor's counts."""
    seen, expected = await env.read_counters()
    assert seen == expected, f"KEYS, RESULTS, COMMANDS, COMPLETIONS read {seen}, the testbench counted {expected}"


# ALLOCATORS
async def alloc_free(env):
    """ALLOC_FREE of every allocator, read one after another."""
    return [await env.csr_read(CSR_ALLOC_FREE_BASE + 4 * number) for number in range(ALLOCATORS)]


async def add_batch(env, commands, items, added, refused):
    """Runs one batch of ROUTE_ADD commands. The item of each add that completes OK goes to
    added, that of each OUT_OF_MEMORY to refused, and any other status fails. Returns True if
    an add ran out of memory."""
    records = await env.run_commands(commands)
    full = False
    for record, item in zip(records, items):
        status = record.completion.status
        if status == ST_OK:
            added.append(item)
        elif status == ST_OUT_OF_MEMORY:
            refused.append(item)
            full = True
        else:
            raise AssertionError(f"{record.command} completed {record.completion.status_name}")
    return full


# STREAM PORT HOLD
MAX_HOLD_ERRORS = 20


class StreamHold:
    """Hold rule of the stream port named port: a beat shown with tready low is shown again
    at the next edge with the same tdata and tlast. The owner calls sample() at every edge out
    of reset and clear() in reset, and report() gets the text of each broken hold. The edges
    of the stalls are kept, and inner_stall_edges keeps those of a beat after the first of
    its packet."""

    def __init__(self, dut, port, report):
        self.port = port
        self.report = report
        self.valid, self.ready, self.data, self.last = (
            getattr(dut, f"{port}_{name}")._handle.get_signal_val_binstr for name in ("tvalid", "tready", "tdata", "tlast")
        )
        self.stall_edges = []
        self.inner_stall_edges = []
        self.clear()

    def clear(self):
        self.held = None
        self.beat = 0

    def sample(self, edge):
        """Checks edge against the beat held at the edge before and returns tvalid and tready."""
        shown, moved = self.valid() == "1", self.ready() == "1"
        beat = (self.data(), self.last()) if shown else None
        if self.held is not None:
            if not shown:
                self.report(f"edge {edge}: {self.port}_tvalid fell while beat {self.beat} of its packet waited from edge {edge - 1}")
            elif beat != self.held:
                self.report(
                    f"edge {edge}: {self.port}_tdata or tlast changed while tvalid was high and tready low "
                    f"(beat {self.beat} of its packet)"
                )
        self.held = beat if shown and not moved else None
        if shown and not moved:
            self.stall_edges.append(edge)
            if self.beat:
                self.inner_stall_edges.append(edge)
        if shown and moved:
            self.beat = 0 if beat[1] == "1" else self.beat + 1
        return shown, moved


class CompletionHold(StreamHold):
    """StreamHold of m_cpl_axis on its own coroutine, which keeps the first MAX_HOLD_ERRORS
    errors and counts the stalls, and those inside a completion of more than one beat."""

    def __init__(self, dut, env):
        super().__init__(dut, "m_cpl_axis", self._error)
        self.dut = dut
        self.env = env
        self.errors = []
        cocotb.start_soon(self._run())

    @property
    def stalls(self):
        return len(self.stall_edges)

    @property
    def inner_stalls(self):
        return len(self.inner_stall_edges)

    def _error(self, text):
        if len(self.errors) < MAX_HOLD_ERRORS:
            self.errors.append(text)
            self.env.log.error(text)

    async def _run(self):
        while True:
            await RisingEdge(self.dut.clk)
            if self.env.in_reset:
                self.clear()
                continue
            self.sample(self.env.cycle)


def service_times(records):
    """(record, clocks) from the later of the last beat and the previous completion's tvalid
    rise to the command's own completion tvalid rise."""
    times = []
    previous = None
    for record in records:
        start = record.last_beat_cycle if previous is None else max(record.last_beat_cycle, previous)
        times.append((record, record.presented_cycle - start))
        previous = record.presented_cycle
    return times
