STRIDE = 6
NUM_LEVELS = 11
IPV4_LEVELS = 6
MAX_TRIE_LEN = {0: 31, 1: 64}  # by family: IPv4 0, IPv6 1
ADDR_BITS = {0: 32, 1: 128}

SRC_NONE = 0
SRC_DEFAULT = 1
SRC_TRIE = 2

MEM_TRIE_L1 = 0
MEM_ROUTE_RESULT = 11
REQ_ROUTE = 1

# Pipeline stages of the stage map
STAGE_INTAKE_OUT = 4
STAGE_TRIE_L1 = 5
STAGE_ROUTE_RESULT = 39
STAGE_ROUTE_OUT = 42

TRIE_NODE_W = 224
TRIE_ROOT_W = 243
RESULT_WORD_W = 72
ROUTE_RES_W = 18
RESULTS_PER_WORD = 4

FULL_DEPTHS = {
    1: 512,
    2: 16384,
    3: 32768,
    4: 65536,
    5: 16384,
    6: 32768,
    7: 32768,
    8: 32768,
    9: 8192,
    10: 8192,
    11: 4096,
}
RESULT_DEPTH = 131072


# ---------------------------------------------------------------------------
# PACKED STRUCTS
# ---------------------------------------------------------------------------
class Struct:
    """A packed struct given as (name, width or Struct) pairs, most significant field first."""

    def __init__(self, *fields):
        self.fields = fields
        self.width = sum(f if isinstance(f, int) else f.width for _, f in fields)

    def pack(self, values=None, **kwargs):
        values = dict(values or {}, **kwargs)
        word = 0
        for name, field in self.fields:
            width = field if isinstance(field, int) else field.width
            value = values.get(name, 0)
            if isinstance(value, dict):
                value = field.pack(value)
            word = (word << width) | (int(value) & ((1 << width) - 1))
        return word

    def unpack(self, word):
        word = int(word)
        values = {}
        shift = self.width
        for name, field in self.fields:
            width = field if isinstance(field, int) else field.width
            shift -= width
            value = (word >> shift) & ((1 << width) - 1)
            values[name] = field.unpack(value) if isinstance(field, Struct) else value
        return values


SLOT = Struct(("valid", 1), ("key", 1), ("seq", 16), ("key_num", 32))
LOOKUP_KEY = Struct(
    ("slot", SLOT),
    ("tag", 16),
    ("family", 1),
    ("vrf", 8),
    ("dst_addr", 128),
    ("flow_hash", 32),
    ("pkt_len", 16),
    ("route_enable", 1),
)
MAINT_REQ = Struct(
    ("requester", 3),
    ("mem", 6),
    ("addr", 24),
    ("write", 1),
    ("raw", 1),
    ("commit", 1),
    ("clear", 1),
    ("flip", 1),
    ("wcheck", 16),
    ("wdata", 512),
)
MAINT_HEAD = Struct(("valid", 1), ("min_seq", 16), ("req", MAINT_REQ))
MAINT_DONE = Struct(("valid", 1), ("seq", 16), ("key_num", 32))
MAINT_RSP = Struct(
    ("valid", 1),
    ("requester", 3),
    ("mem", 6),
    ("addr", 24),
    ("err_corr", 1),
    ("err_uncorr", 1),
    ("syndrome", 16),
    ("rcheck", 16),
    ("rdata", 512),
)
ECC_EVENT = Struct(
    ("valid", 1), ("uncorr", 1), ("source", 2), ("mem", 6), ("addr", 24), ("syndrome", 16)
)
INIT_BUS = Struct(("active", 1), ("addr", 24))
ROUTE_OUT = Struct(
    ("slot", SLOT),
    ("tag", 16),
    ("family", 1),
    ("flow_hash", 32),
    ("pkt_len", 16),
    ("route_enable", 1),
    ("lookup_error", 1),
    ("hit", 1),
    ("source", 3),
    ("result", 18),
    ("match_len", 8),
)
TRIE_BEST = Struct(
    ("valid", 1), ("source", 3), ("length", 8), ("entry", 20), ("default_result", 18)
)
TRIE_PENDING = Struct(
    ("valid", 1), ("length", 8), ("result_base", 17), ("prefix_rank", 7), ("region_rank", 7)
)
TRIE_WALK = Struct(
    ("key", LOOKUP_KEY),
    ("read", 1),
    ("child_addr", 16),
    ("error", 1),
    ("best", TRIE_BEST),
    ("pending", TRIE_PENDING),
)


def node_word(result_base, child_base, ext_bitmap, int_bitmap):
    """trie_node_t: result_base 223:207, child_base 206:191, ext 190:127, int 126:1."""
    return (result_base << 207) | (child_base << 191) | (ext_bitmap << 127) | (int_bitmap << 1)


def root_word(default_valid, default_result, node):
    return (default_valid << 242) | (default_result << 224) | node


# ---------------------------------------------------------------------------
# SECDED
# ---------------------------------------------------------------------------
def hamming_bits(data_w):
    r = 1
    while (1 << r) < data_w + r + 1:
        r += 1
    return r


def secded_check(data, data_w):
    """Check field of the extended Hamming code: c_i in bit i, overall parity in bit r."""
    r = hamming_bits(data_w)
    check = 0
    position = 1
    bit = 0
    while bit < data_w:
        if position & (position - 1):
            if (data >> bit) & 1:
                check ^= position & ((1 << r) - 1)
            bit += 1
        position += 1
    overall = bin(data).count("1") + bin(check).count("1")
    return check | ((overall & 1) << r)


# ---------------------------------------------------------------------------
# ADDRESSES
# ---------------------------------------------------------------------------
def trie_addr(family, addr):
    return (addr & 0xFFFFFFFF) << 96 if family == 0 else addr


def chunk(family, addr, level):
    return (trie_addr(family, addr) >> (128 - STRIDE * level)) & 0x3F


def popcount(value):
    return bin(value).count("1")


def prefix_bits(family, addr, length):
    """The leading length bits of an address as a string."""
    width = ADDR_BITS[family]
    return format(addr & ((1 << width) - 1), f"0{width}b")[:length]


# ---------------------------------------------------------------------------
# ONE LEVEL, FROM THE DEFINITION
# ---------------------------------------------------------------------------
def level_reference(level, family, addr, int_bitmap, ext_bitmap, result_base, child_base):
    """Longest internal match and child of one node word, straight from the tree bitmap rules.

    Returns (match or None, ext_hit, child_addr), match = (length, entry).
    """
    value = chunk(family, addr, level)
    match = None
    for r in range(STRIDE, 0, -1):
        length = STRIDE * (level - 1) + r
        if length > MAX_TRIE_LEN[family]:
            continue
        index = (1 << r) - 2 + (value >> (STRIDE - r))
        if (int_bitmap >> index) & 1:
            rank = popcount(int_bitmap & ((1 << index) - 1))
            match = (length, result_base * RESULTS_PER_WORD + rank)
            break
    ext_hit = bool((ext_bitmap >> value) & 1)
    child = child_base + popcount(ext_bitmap & ((1 << value) - 1))
    return match, ext_hit, child


def has_child_level(level, family):
    return level < (IPV4_LEVELS if family == 0 else NUM_LEVELS)


# ---------------------------------------------------------------------------
# ROUTE SET AND BRUTE-FORCE MATCH
# ---------------------------------------------------------------------------
def lpm(routes, family, vrf, addr):
    """Longest match over the route set: (hit, source, result, length)."""
    table = routes.get((family, vrf), {})
    for length in range(MAX_TRIE_LEN[family], -1, -1):
        result = table.get(prefix_bits(family, addr, length))
        if result is not None:
            return 1, (SRC_DEFAULT if length == 0 else SRC_TRIE), result, length
    return 0, SRC_NONE, 0, 0


# ---------------------------------------------------------------------------
# TREE BITMAP BUILDER
# ---------------------------------------------------------------------------
class Node:
    def __init__(self, level, path):
        self.level = level
        self.path = path  # 6(level-1) bits
        self.int_results = {}  # internal bit index -> route result
        self.children = {}  # chunk -> Node
        self.child_base = 0
        self.result_base = 0


def build_trie(routes, rng, depths=None, result_depth=RESULT_DEPTH):
    """Turn {(family, vrf): {prefix bit string: route result}} into memory words.

    Returns {mem id: {address: data}}, with every root of the route set written (an empty
    table has an all-zero root). Blocks are placed by bump allocation with random gaps, so
    bases are not trivially zero.
    """
    depths = depths or FULL_DEPTHS
    images = {mem: {} for mem in range(12)}
    next_free = {level: rng.randrange(0, 8) for level in range(2, NUM_LEVELS + 1)}
    next_result = rng.randrange(0, 8)

    def take(level, words):
        start = next_free[level]
        next_free[level] = start + words + rng.randrange(0, 3)
        assert next_free[level] <= depths[level], f"bank of level {level} is full"
        return start

    def take_results(words):
        nonlocal next_result
        start = next_result
        next_result = start + words + rng.randrange(0, 3)
        assert next_result <= result_depth, "result memory is full"
        return start

    for (family, vrf), table in sorted(routes.items()):
        root = Node(1, "")
        default = None
        for bits, result in table.items():
            length = len(bits)
            if length == 0:
                default = result
                continue
            level = (length - 1) // STRIDE + 1
            node = root
            for upper in range(1, level):
                step = int(bits[STRIDE * (upper - 1) : STRIDE * upper], 2)
                if step not in node.children:
                    node.children[step] = Node(upper + 1, bits[: STRIDE * upper])
                node = node.children[step]
            r = length - STRIDE * (level - 1)
            index = (1 << r) - 2 + int(bits[STRIDE * (level - 1) :], 2)
            node.int_results[index] = result

        # Place children and results breadth first
        queue = [root]
        while queue:
            node = queue.pop(0)
            if node.children:
                node.child_base = take(node.level + 1, len(node.children))
                for offset, step in enumerate(sorted(node.children)):
                    child = node.children[step]
                    child.address = node.child_base + offset
                    queue.append(child)
            if node.int_results:
                ordered = [node.int_results[i] for i in sorted(node.int_results)]
                words = (len(ordered) + RESULTS_PER_WORD - 1) // RESULTS_PER_WORD
                node.result_base = take_results(words)
                for w in range(words):
                    data = 0
                    for lane, result in enumerate(ordered[w * 4 : w * 4 + 4]):
                        data |= result << (ROUTE_RES_W * lane)
                    images[MEM_ROUTE_RESULT][node.result_base + w] = data
            int_bitmap = sum(1 << i for i in node.int_results)
            ext_bitmap = sum(1 << c for c in node.children)
            word = node_word(node.result_base, node.child_base, ext_bitmap, int_bitmap)
            if node.level == 1:
                root_addr = (family << 8) | vrf
                images[MEM_TRIE_L1][root_addr] = root_word(
                    int(default is not None), default or 0, word
                )
            else:
                images[node.level - 1][node.address] = word
    return images


def random_routes(rng, family, vrf, count, clusters=4):
    """Prefixes clustered under a few aggregates, with nested lengths and sometimes /0."""
    width = ADDR_BITS[family]
    max_len = MAX_TRIE_LEN[family]
    bases = [rng.getrandbits(width) for _ in range(clusters)]
    table = {}
    if rng.random() < 0.6:
        table[""] = random_result(rng)
    while len(table) < count:
        base = rng.choice(bases)
        length = rng.choice(
            [rng.randint(1, max_len), rng.randint(max(1, max_len - 12), max_len), max_len]
        )
        addr = base ^ (rng.getrandbits(width) >> rng.randint(4, width))
        table[prefix_bits(family, addr, length)] = random_result(rng)
    return bases, table


def random_result(rng):
    return (rng.randrange(2) << 16) | rng.getrandbits(16)


def address_under(rng, family, bits):
    """A random address that starts with the given prefix bits."""
    width = ADDR_BITS[family]
    tail = width - len(bits)
    head = int(bits, 2) << tail if bits else 0
    return head | (rng.getrandbits(tail) if tail else 0)



# ---------------------------------------------------------------------------
# LOOKUP OVER THE MEMORY IMAGE
# ---------------------------------------------------------------------------
def walk_image(images, family, vrf, addr):
    """Follow the words as the pipeline does. Returns ((hit, source, result, length), reads),
    reads being the (mem id, address) of every word the key reads."""
    root_addr = (family << 8) | vrf
    reads = [(MEM_TRIE_L1, root_addr)]
    word = images[MEM_TRIE_L1].get(root_addr, 0)
    default_valid = (word >> 242) & 1
    default_result = (word >> 224) & ((1 << ROUTE_RES_W) - 1)
    match = None
    level = 1
    while True:
        int_bitmap = (word >> 1) & ((1 << 126) - 1)
        ext_bitmap = (word >> 127) & ((1 << 64) - 1)
        child_base = (word >> 191) & 0xFFFF
        result_base = (word >> 207) & ((1 << 17) - 1)
        found, ext_hit, child = level_reference(
            level, family, addr, int_bitmap, ext_bitmap, result_base, child_base
        )
        match = found or match
        if not (ext_hit and has_child_level(level, family)):
            break
        level += 1
        reads.append((level - 1, child))
        assert child in images[level - 1], f"walk reads unwritten word {child} of level {level}"
        word = images[level - 1][child]
    if match:
        length, entry = match
        reads.append((MEM_ROUTE_RESULT, entry // RESULTS_PER_WORD))
        data = images[MEM_ROUTE_RESULT][entry // RESULTS_PER_WORD]
        result = (data >> (ROUTE_RES_W * (entry % RESULTS_PER_WORD))) & ((1 << ROUTE_RES_W) - 1)
        return (1, SRC_TRIE, result, length), reads
    if default_valid:
        return (1, SRC_DEFAULT, default_result, 0), reads
    return (0, SRC_NONE, 0, 0), reads


def mem_stage(mem):
    """Access stage of a route memory: root at 5, three stages per level, results at 39."""
    return STAGE_ROUTE_RESULT if mem == MEM_ROUTE_RESULT else STAGE_TRIE_L1 + 3 * mem


def mem_width(mem):
    if mem == MEM_TRIE_L1:
        return TRIE_ROOT_W
    return RESULT_WORD_W if mem == MEM_ROUTE_RESULT else TRIE_NODE_W
