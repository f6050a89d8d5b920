"""Route commands of the host table and the long-prefix table, written from the interface
specification (Host table updates, Long-prefix table updates)."""

import zlib
from collections import deque

from . import secded

ST_OK, ST_EXISTS, ST_NOT_FOUND, ST_TABLE_FULL, ST_ECC_ERROR = 0, 1, 2, 4, 6
OP_ROUTE_ADD, OP_ROUTE_DEL, OP_ROUTE_MOD = 0x01, 0x02, 0x03
WAYS, SLOTS = 2, 4


def _crc32c_table():
    table = []
    for byte in range(256):
        crc = byte
        for _ in range(8):
            crc = (crc >> 1) ^ 0x82F63B78 if crc & 1 else crc >> 1
        table.append(crc)
    return table


_CRC32C = _crc32c_table()


def crc32c(data):
    crc = 0xFFFFFFFF
    for byte in data:
        crc = _CRC32C[(crc ^ byte) & 0xFF] ^ (crc >> 8)
    return crc ^ 0xFFFFFFFF


def hash_message(family, vrf, addr):
    """Family byte, VRF byte and 16 address bytes, most significant first."""
    return bytes([family, vrf]) + addr.to_bytes(16, "big")


class HostHash:
    def __init__(self, buckets):
        self.buckets = buckets
        self.cache = {}

    def __call__(self, family, vrf, addr):
        key = (family, vrf, addr)
        if key not in self.cache:
            message = hash_message(family, vrf, addr)
            h0 = zlib.crc32(message)
            h1 = crc32c(message)
            self.cache[key] = ((h0 * self.buckets) >> 32, (h1 * self.buckets) >> 32)
        return self.cache[key]


class HostTable:
    """slots[way][bucket][slot] is None or (family, vrf, addr, result)."""

    def __init__(self, buckets):
        self.buckets = buckets
        self.hash = HostHash(buckets)
        self.slots = [[[None] * SLOTS for _ in range(buckets)] for _ in range(WAYS)]

    def copy(self):
        other = HostTable.__new__(HostTable)
        other.buckets = self.buckets
        other.hash = self.hash
        other.slots = [[list(bucket) for bucket in way] for way in self.slots]
        return other

    def routes(self):
        found = {}
        for way in range(WAYS):
            for bucket in range(self.buckets):
                for slot in range(SLOTS):
                    entry = self.slots[way][bucket][slot]
                    if entry is not None:
                        found.setdefault(entry[:3], []).append((way, bucket, slot, entry[3]))
        return found

    def lookup(self, family, vrf, addr):
        """Result as a key sees it: any hit in its two buckets."""
        hits = set()
        for way, bucket in enumerate(self.hash(family, vrf, addr)):
            for entry in self.slots[way][bucket]:
                if entry is not None and entry[:3] == (family, vrf, addr):
                    hits.add(entry[3])
        return hits

    def _find(self, key):
        for way, bucket in enumerate(self.hash(*key)):
            for slot in range(SLOTS):
                entry = self.slots[way][bucket][slot]
                if entry is not None and entry[:3] == key:
                    return way, bucket, slot
        return None

    def command(self, opcode, family, vrf, addr, result, move_limit, budget, bad=()):
        """Apply one command. Returns (status, writes, moves, reads) where writes is the
        ordered list of (way, bucket, slot, entry or None, commit) and reads counts buckets.
        bad holds (way, bucket, slot) whose read is uncorrectable."""
        key = (family, vrf, addr)
        roots = self.hash(*key)
        for way in range(WAYS):
            for slot in range(SLOTS):
                if (way, roots[way], slot) in bad:
                    return ST_ECC_ERROR, [], 0, 2
        where = self._find(key)
        if opcode != OP_ROUTE_ADD:
            if where is None:
                return ST_NOT_FOUND, [], 0, 2
            entry = None if opcode == OP_ROUTE_DEL else key + (result,)
            return self._write([(where + (entry, True))]) + (0, 2)
        if where is not None:
            return ST_EXISTS, [], 0, 2
        for way in range(WAYS):
            for slot in range(SLOTS):
                if self.slots[way][roots[way]][slot] is None:
                    return self._write([(way, roots[way], slot, key + (result,), True)]) + (0, 2)
        return self._search(key, result, roots, move_limit, budget, bad)

    def _write(self, writes):
        for way, bucket, slot, entry, _ in writes:
            self.slots[way][bucket][slot] = entry
        return ST_OK, writes

    def _children(self, node):
        way, bucket, _, _, depth, parent_bucket = node
        seen = []
        children = []
        for slot in range(SLOTS):
            entry = self.slots[way][bucket][slot]
            other = self.hash(*entry[:3])[1 - way]
            if depth and other == parent_bucket:
                continue
            if other in seen:
                continue
            seen.append(other)
            children.append((1 - way, other, slot, depth + 1, bucket))
        return children

    def _search(self, key, result, roots, move_limit, budget, bad):
        # node: (way, bucket, parent index, parent slot, depth, parent bucket)
        nodes = [(0, roots[0], None, None, 0, None), (1, roots[1], None, None, 0, None)]
        queue = deque()
        for index in (0, 1):
            if move_limit > 0:
                for way, bucket, slot, depth, parent_bucket in self._children(nodes[index]):
                    nodes.append((way, bucket, index, slot, depth, parent_bucket))
                    queue.append(len(nodes) - 1)
        reads = 2
        while True:
            if not queue or reads >= budget:
                return ST_TABLE_FULL, [], 0, reads
            index = queue.popleft()
            way, bucket, _, _, depth, _ = nodes[index]
            reads += 1
            if any((way, bucket, slot) in bad for slot in range(SLOTS)):
                return ST_ECC_ERROR, [], 0, reads
            free = [slot for slot in range(SLOTS) if self.slots[way][bucket][slot] is None]
            if free:
                break
            if depth < move_limit:
                for child in self._children(nodes[index]):
                    nodes.append((child[0], child[1], index, child[2], child[3], child[4]))
                    queue.append(len(nodes) - 1)
        # moves from the far end back
        writes = []
        dest = (way, bucket, free[0])
        node = nodes[index]
        while node[4] > 0:
            parent = nodes[node[2]]
            source = (parent[0], parent[1], node[3])
            entry = self.slots[source[0]][source[1]][source[2]]
            writes.append(dest + (entry, False))
            self.slots[dest[0]][dest[1]][dest[2]] = entry
            dest = source
            node = parent
        writes.append(dest + (key + (result,), True))
        self.slots[dest[0]][dest[1]][dest[2]] = key + (result,)
        return ST_OK, writes, len(writes) - 1, reads

    def search_path(self, key, move_limit, budget):
        """Moves an insert of key would make, without changing the table."""
        trial = self.copy()
        return trial.command(OP_ROUTE_ADD, *key, 0, move_limit, budget)


class LongPrefixTable:
    """entries[i] is None or (vrf, length, prefix, result)."""

    def __init__(self, size):
        self.entries = [None] * size

    def command(self, opcode, vrf, length, prefix, result):
        prefix &= ~((1 << (128 - length)) - 1) & ((1 << 128) - 1)
        index = next((i for i, entry in enumerate(self.entries)
                      if entry is not None and entry[:3] == (vrf, length, prefix)), None)
        if opcode == OP_ROUTE_ADD:
            if index is not None:
                return ST_EXISTS
            free = next((i for i, entry in enumerate(self.entries) if entry is None), None)
            if free is None:
                return ST_TABLE_FULL
            self.entries[free] = (vrf, length, prefix, result)
            return ST_OK
        if index is None:
            return ST_NOT_FOUND
        self.entries[index] = None if opcode == OP_ROUTE_DEL else (vrf, length, prefix, result)
        return ST_OK


# COMMANDS AGAINST STORED WORDS
MEM_HOST_SLOT0, MEM_LP_GOLDEN, MEM_LP_ARRAY = 15, 23, 24
HOST_SLOT_BITS, LONG_PREFIX_BITS = 156, 163
SIZES = {"full": (12288, 128), "small": (64, 16)}
MOVE_LIMIT_DEFAULT, BUCKET_BUDGET_DEFAULT = 8, 64


def _host_entry(value):
    if not (value >> 155) & 1:
        return None
    return ((value >> 154) & 1, (value >> 146) & 0xFF, value & ((1 << 128) - 1),
            (value >> 128) & 0x3FFFF)


def _host_word(entry):
    if entry is None:
        return 0
    family, vrf, addr, result = entry
    return (1 << 155) | (family << 154) | (vrf << 146) | (result << 128) | addr


class _StoredWay:
    """One way of the host table, read bucket by bucket from the stored words."""

    def __init__(self, read_word, way, bad):
        self.read_word = read_word
        self.way = way
        self.bad = bad
        self.buckets = {}

    def __getitem__(self, bucket):
        if bucket not in self.buckets:
            slots = []
            for slot in range(SLOTS):
                data, check = self.read_word(MEM_HOST_SLOT0 + SLOTS * self.way + slot, bucket)
                value, _, _, uncorrectable = secded.decode(data, check, HOST_SLOT_BITS)
                if uncorrectable:
                    self.bad.add((self.way, bucket, slot))
                slots.append(_host_entry(value))
            self.buckets[bucket] = slots
        return self.buckets[bucket]


class _StoredBad(set):
    """Uncorrectable slots, found as their buckets are read."""

    def __init__(self):
        super().__init__()
        self.ways = None

    def __contains__(self, place):
        self.ways[place[0]][place[1]]
        return super().__contains__(place)


def table_command(read_word, size, lp_used, opcode, family, vrf, length, prefix, result,
                  move_limit=MOVE_LIMIT_DEFAULT, budget=BUCKET_BUDGET_DEFAULT):
    """A route command of the host table (IPv4 /32, IPv6 /128) or the long-prefix table (IPv6
    /65 to /127) against the stored words. Returns (status, writes as (memory, address, data,
    check) in write order, entries in use afterwards)."""
    buckets, entries = SIZES[size]
    if (family == 0 and length == 32) or (family == 1 and length == 128):
        addr = prefix & 0xFFFFFFFF if family == 0 else prefix & ((1 << 128) - 1)
        table = HostTable.__new__(HostTable)
        table.buckets = buckets
        table.hash = HostHash(buckets)
        bad = _StoredBad()
        table.slots = [_StoredWay(read_word, way, bad) for way in range(WAYS)]
        bad.ways = table.slots
        status, writes, _, _ = table.command(opcode, family, vrf, addr, result, move_limit,
                                             budget, bad)
        words = []
        for way, bucket, slot, entry, _ in writes:
            data = _host_word(entry)
            words.append((MEM_HOST_SLOT0 + SLOTS * way + slot, bucket, data,
                          secded.encode(data, HOST_SLOT_BITS)))
        return status, words, lp_used
    prefix &= ((1 << 128) - 1) ^ ((1 << (128 - length)) - 1)
    found = None
    for index in sorted(lp_used):
        data, check = read_word(MEM_LP_GOLDEN, index)
        value, _, _, uncorrectable = secded.decode(data, check, LONG_PREFIX_BITS)
        if uncorrectable:
            return ST_ECC_ERROR, [], lp_used
        if (value >> 162) & 1 and ((value >> 154) & 0xFF, (value >> 146) & 0xFF,
                                   value & ((1 << 128) - 1)) == (vrf, length, prefix):
            found = index
            break
    if opcode == OP_ROUTE_ADD:
        if found is not None:
            return ST_EXISTS, [], lp_used
        free = [index for index in range(entries) if index not in lp_used]
        if not free:
            return ST_TABLE_FULL, [], lp_used
        found, lp_used = free[0], lp_used | {free[0]}
    elif found is None:
        return ST_NOT_FOUND, [], lp_used
    elif opcode == OP_ROUTE_DEL:
        lp_used = lp_used - {found}
    data = 0
    if opcode != OP_ROUTE_DEL:
        data = (1 << 162) | (vrf << 154) | (length << 146) | (result << 128) | prefix
    check = secded.encode(data, LONG_PREFIX_BITS)
    return ST_OK, [(MEM_LP_GOLDEN, found, data, check), (MEM_LP_ARRAY, found, data, check)], lp_used
