"""Transaction-level reference model of the lookup engine.

The model keeps the route set of every VRF and family as a dictionary of prefixes and
finds the longest match by brute force. It never looks at trie words. Table state moves
forward in two ways:

- In command order, as completions are checked with complete(). This is the state a
  command sees, and it decides the expected status.
- In key order, for expected(). Every command that changed a table is kept in a commit
  log with its commit point, and a key numbered n sees exactly the commands whose commit
  point is at most n.

An ACL outcome comes from a linear search of the table version's rules. The node words that
ACL_NODE wrote are followed only to tell whether a key's walk reads a word that holds a
planted uncorrectable error.
"""

from collections import deque
from dataclasses import dataclass, field

from . import secded
from .acl import AclRoot, AclRule, acl_search, key_field, slot_lane
from .codec import Result, bits, flow_hash, host_buckets
from .hostlp import LONG_PREFIX_BITS, host_slot, lp_entry, lp_match, unpack_host_slot, unpack_lp_entry
from .consts import (
    ACL_LANES,
    ADDR_BITS,
    ALL_UNITS,
    FAMILY_IPV4,
    FAMILY_IPV6,
    HOST_SLOTS,
    HOST_WAYS,
    KIND_ECMP,
    KIND_NEXT_HOP,
    BLOCK_UNITS,
    MAX_SLOT_COUNT,
    MEM_ACL_L2,
    MEM_ACL_LANE0,
    MEM_ACL_ROOT,
    MEM_ECMP_GROUP,
    MEM_ECMP_MEMBER,
    MEM_HOST_SLOT0,
    MEM_LP_ARRAY,
    MEM_LP_GOLDEN,
    MEM_NEXT_HOP,
    MEM_NH_COUNTER,
    MEM_RULE_COUNTER,
    NUM_MEMS,
    OP_ACL_NODE,
    OP_ACL_ROOT,
    OP_ACL_RULE,
    OP_ACL_SWITCH,
    OP_COUNTER_READ,
    OP_ECMP_GROUP,
    OP_ECMP_MEMBER,
    OP_MEM_INJECT,
    OP_MEM_READ,
    OP_MEM_WRITE,
    OP_NH_WRITE,
    OP_ROUTE_ADD,
    OP_ROUTE_DEL,
    OP_ROUTE_MOD,
    OP_SYNC,
    OPCODE_BEATS,
    PROFILE_RESET,
    RES_BYPASS,
    RES_DENY,
    RES_FORWARD,
    RES_LOOKUP_ERROR,
    RES_NO_ROUTE,
    SIZES,
    SRC_DEFAULT,
    SRC_HOST,
    SRC_LONG_PREFIX,
    SRC_REDIRECT,
    SRC_TRIE,
    ST_BAD_COMMAND,
    ST_ECC_ERROR,
    ST_EXISTS,
    ST_NOT_FOUND,
    ST_OK,
    ST_OUT_OF_MEMORY,
    ST_TABLE_FULL,
    ST_UNSUPPORTED,
    STATUS_NAMES,
    UNIT_ACL,
    UNIT_COUNTERS,
    UNIT_HOST,
    UNIT_LONG_PREFIX,
    UNIT_OPCODES,
    mem_data_bits,
    mem_depth,
)

WRITING_OPCODES = (
    OP_ROUTE_ADD,
    OP_ROUTE_DEL,
    OP_ROUTE_MOD,
    OP_NH_WRITE,
    OP_ECMP_GROUP,
    OP_ECMP_MEMBER,
    OP_MEM_WRITE,
    OP_ACL_NODE,
    OP_ACL_RULE,
    OP_ACL_ROOT,
    OP_ACL_SWITCH,
    OP_MEM_INJECT,
)
# Words the model holds as stored, reserved bits included, so MEM_READ of them is checked
ACL_WORD_MEMS = tuple(range(MEM_ACL_ROOT, MEM_ACL_LANE0 + ACL_LANES))
WORD_MEMS = (MEM_NEXT_HOP, MEM_ECMP_GROUP, MEM_ECMP_MEMBER) + ACL_WORD_MEMS
COUNTER_MEMS = (MEM_RULE_COUNTER, MEM_NH_COUNTER)
COUNTER_MASK = (1 << 64) - 1
HOST_MEMS = tuple(range(MEM_HOST_SLOT0, MEM_HOST_SLOT0 + HOST_WAYS * HOST_SLOTS))
KEY_NUMBER_MASK = (1 << 32) - 1


def route_kind_of_length(family, length):
    """Which table holds a route of this length: "default", "trie", "long_prefix" or "host"."""
    if length == 0:
        return "default"
    if length == ADDR_BITS[family]:
        return "host"
    if family == FAMILY_IPV6 and length > 64:
        return "long_prefix"
    return "trie"


ROUTE_SOURCE = {"default": SRC_DEFAULT, "trie": SRC_TRIE, "long_prefix": SRC_LONG_PREFIX, "host": SRC_HOST}


class ModelError(Exception):
    """The model was asked about a case that the specification leaves open."""


def prefix_top(family, length, prefix):
    """The top length bits of a prefix, the key of the route dictionaries."""
    width = ADDR_BITS[family]
    prefix &= (1 << width) - 1
    return prefix >> (width - length) if length else 0


# TABLE STATE
class TableState:
    """Routes, next hops, ECMP groups and member slots.

    routes maps (vrf, family) to {(length, top bits): route result}. words maps
    (memory id, address) to the stored (data, check) of the next-hop, group, member and ACL
    words, and a missing word is the all-zero codeword.
    """

    def __init__(self):
        self.routes = {}
        self.lengths = {}
        self.words = {}
        self.acl_rules = {}  # (table, version): rule list of the tree below that root
        self.acl_active = {}  # table: active version
        self.route_counts = {}  # "host" and "long_prefix": routes held
        self.bad_host = set()  # (mem, bucket) of host slots holding an uncorrectable word
        self.host_written = False  # a MEM_WRITE reached a host slot

        # Long-prefix table, entry by entry
        self.lp_used = set()  # the block's bitmap of entries in use
        self.lp_index = {}  # (vrf, length, top bits): entry, as route commands placed them
        self.lp_entries = {}  # entry: decoded compare-array word (value, syndrome, uncorrectable)
        self.lp_gave_up = set()  # entries whose repair met an uncorrectable golden word
        self.lp_first_compare = None  # first key compared since the current errors appeared
        self.lp_period = 0  # counts the times an entry took a new error

    def route_get(self, vrf, family, length, prefix):
        return self.routes.get((vrf, family), {}).get((length, prefix_top(family, length, prefix)))

    def route_set(self, vrf, family, length, top, result):
        table = self.routes.setdefault((vrf, family), {})
        table[(length, top)] = result
        counts = self.lengths.setdefault((vrf, family), {})
        counts[length] = counts.get(length, 0) + 1
        kind = route_kind_of_length(family, length)
        self.route_counts[kind] = self.route_counts.get(kind, 0) + 1

    def route_remove(self, vrf, family, length, top):
        table = self.routes.get((vrf, family), {})
        if table.pop((length, top), None) is not None:
            kind = route_kind_of_length(family, length)
            self.route_counts[kind] -= 1
            counts = self.lengths[(vrf, family)]
            counts[length] -= 1
            if not counts[length]:
                del counts[length]

    def route_modify(self, vrf, family, length, top, result):
        self.routes[(vrf, family)][(length, top)] = result

    def longest_match(self, vrf, family, addr):
        """(length, route result) of the longest host, trie or /0 route covering addr, or
        None. Long-prefix routes are matched on the compare array (long_prefix_match)."""
        table = self.routes.get((vrf, family))
        if not table:
            return None
        width = ADDR_BITS[family]
        addr &= (1 << width) - 1
        for length in sorted(self.lengths[(vrf, family)], reverse=True):
            if route_kind_of_length(family, length) == "long_prefix":
                continue
            top = addr >> (width - length) if length else 0
            result = table.get((length, top))
            if result is not None:
                return length, result
        return None

    def word(self, mem, addr):
        return self.words.get((mem, addr), (0, 0))

    # LONG-PREFIX TABLE
    def lp_store(self, mem, index, data, check):
        """A write of either copy of a long-prefix entry."""
        self.words[(mem, index)] = (data, check)
        self.lp_gave_up.discard(index)
        if mem != MEM_LP_ARRAY:
            return
        value, syndrome, _, uncorrectable = secded.decode(data, check, LONG_PREFIX_BITS)
        was_clean = not self.lp_entries.get(index, (0, 0, False))[1]
        if syndrome:
            self.lp_entries[index] = (value, syndrome, uncorrectable)
        elif value:
            self.lp_entries[index] = (value, 0, False)
        else:
            self.lp_entries.pop(index, None)
        if syndrome and was_clean:
            self.lp_first_compare = None
            self.lp_period += 1

    def lp_errors(self):
        """Entries holding an error that the unit still reports, lowest first."""
        return sorted(index for index, entry in self.lp_entries.items() if entry[1] and index not in self.lp_gave_up)

    def lp_broken(self):
        """Entries holding an uncorrectable word, reported or not."""
        return sorted(index for index, entry in self.lp_entries.items() if entry[2])

    def lp_reload(self, indices):
        """The repair of each entry: the golden data with fresh check bits, nothing when
        the entry is clean, and a give-up when the golden word is uncorrectable."""
        for index in indices:
            entry = self.lp_entries.get(index)
            if entry is None or not entry[1] or index in self.lp_gave_up:
                continue
            data, check = self.word(MEM_LP_GOLDEN, index)
            golden, _, _, uncorrectable = secded.decode(data, check, LONG_PREFIX_BITS)
            if uncorrectable:
                self.lp_gave_up.add(index)
                continue
            self.lp_store(MEM_LP_ARRAY, index, golden, secded.encode(golden, LONG_PREFIX_BITS))

    def long_prefix_match(self, vrf, addr, reloaded=()):
        """(uncorrectable, match) of the compare for an IPv6 address: match is (length,
        route result) of the longest matching entry, the lowest among equal lengths. Entries
        in reloaded are taken as their golden data, as after a repair."""
        broken = False
        best = None
        for index in sorted(self.lp_entries):
            value, syndrome, uncorrectable = self.lp_entries[index]
            if syndrome and index in reloaded and index not in self.lp_gave_up:
                data, check = self.word(MEM_LP_GOLDEN, index)
                value, _, _, uncorrectable = secded.decode(data, check, LONG_PREFIX_BITS)
            if uncorrectable:
                broken = True
                continue
            if lp_match(value, vrf, addr):
                entry = unpack_lp_entry(value)
                if best is None or entry["length"] > best[0]:
                    best = (entry["length"], entry["result"])
        return broken, best

    def _lp_entry(self, index, route):
        """A route command wrote entry index in both copies, with route (vrf, length, top,
        route result), or zero when route is None."""
        for held, at in list(self.lp_index.items()):
            if at == index:
                del self.lp_index[held]
                self.route_remove(held[0], FAMILY_IPV6, held[1], held[2])
        data = 0
        if route is None:
            self.lp_used.discard(index)
        else:
            vrf, length, top, result = route

            # The route may still be listed at another entry whose golden word MEM_WRITE
            # replaced, so it is removed first to keep the route counts right
            self.route_remove(vrf, FAMILY_IPV6, length, top)
            self.route_set(vrf, FAMILY_IPV6, length, top, result)
            self.lp_used.add(index)
            self.lp_index[(vrf, length, top)] = index
            data = lp_entry(vrf, length, prefix_from_top(FAMILY_IPV6, length, top), result)
        check = secded.encode(data, LONG_PREFIX_BITS)
        self.lp_store(MEM_LP_GOLDEN, index, data, check)
        self.lp_store(MEM_LP_ARRAY, index, data, check)

    def _track_fault(self, mem, addr):
        # Host slots hold what the block placed there, which the model does not know.
        # Their word here is the planted error pattern (or a raw MEM_WRITE), and SECDED is
        # linear, so the pattern alone decides the error kind.
        if mem in (MEM_LP_GOLDEN, MEM_LP_ARRAY):
            self.lp_store(mem, addr, *self.word(mem, addr))
            return
        if mem not in HOST_MEMS:
            return
        data, check = self.word(mem, addr)
        if secded.decode(data, check, mem_data_bits(mem))[3]:
            self.bad_host.add((mem, addr))
        else:
            self.bad_host.discard((mem, addr))

    # RAW WORDS IN MANAGED TABLES
    def raw_host(self, vrf, family, addr, buckets):
        """(memory id, bucket, route result) of the first slot of the route's buckets that
        holds the route in a word written by MEM_WRITE or by a command on such a word, or
        None."""
        if not self.host_written:
            return None
        width = ADDR_BITS[family]
        addr &= (1 << width) - 1
        for way, bucket in enumerate(host_buckets(vrf, family, addr, buckets)):
            for mem in HOST_MEMS[way * HOST_SLOTS : (way + 1) * HOST_SLOTS]:
                if (mem, bucket) not in self.words:
                    continue
                data, check = self.words[(mem, bucket)]
                value, _, _, bad = secded.decode(data, check, mem_data_bits(mem))
                slot = unpack_host_slot(value)
                if bad or not slot["valid"]:
                    continue
                if (slot["family"], slot["vrf"], slot["addr"]) == (family, vrf, addr):
                    return mem, bucket, slot["result"]
        return None

    def apply(self, operation):
        kind = operation[0]
        if kind == "add":
            self.route_set(*operation[1:])
        elif kind == "del":
            self.route_remove(*operation[1:])
        elif kind == "mod":
            self.route_modify(*operation[1:])
        elif kind == "word":
            _, mem, addr, data, check = operation
            self.words[(mem, addr)] = (data, check)
            self._track_fault(mem, addr)
            if mem in HOST_MEMS:
                self.host_written = True
        elif kind == "flip":
            _, mem, addr, data_flips, check_flips = operation
            data, check = self.word(mem, addr)
            self.words[(mem, addr)] = (data ^ data_flips, check ^ check_flips)
            self._track_fault(mem, addr)
        elif kind == "lp_reload":
            self.lp_reload(operation[1])
        elif kind == "lp_entry":
            self._lp_entry(*operation[1:])
        elif kind == "host_slot":
            # A route command on a slot that MEM_WRITE wrote, perhaps over a route that a
            # command had placed there
            _, mem, bucket, data, route, result = operation
            self.words[(mem, bucket)] = (data, secded.encode(data, mem_data_bits(mem)))
            self._track_fault(mem, bucket)
            placed = self.route_get(route[0], route[1], route[2], prefix_from_top(route[1], route[2], route[3]))
            if result is None and placed is not None:
                self.route_remove(*route)
            elif result is None:
                self.route_counts["host"] = self.route_counts.get("host", 0) - 1
            elif placed is not None:
                self.route_modify(*route, result)
        elif kind == "acl_root":
            _, table, version, root, check, rules = operation
            self.words[(MEM_ACL_ROOT, 2 * table + version)] = (root, check)
            self.acl_rules[(table, version)] = rules
        elif kind == "acl_switch":
            table = operation[1]
            self.acl_active[table] = self.acl_active.get(table, 0) ^ 1

    def scrub(self, mem, addr):
        """The scrubber wrote the corrected codeword of a single-bit error back."""
        data, check = self.word(mem, addr)
        width = mem_data_bits(mem)
        corrected, _, _, uncorrectable = secded.decode(data, check, width)
        assert not uncorrectable, f"memory {mem} word {addr} is uncorrectable and never scrubbed"
        self.words[(mem, addr)] = (corrected, secded.encode(corrected, width))


@dataclass
class CommitEntry:
    """A command that changed a table, with its commit point."""

    number: int  # command number in arrival order
    commit_point: int  # as a key count (see UaruModel.key_index)
    operation: tuple
    description: str


@dataclass
class ProfileChange:
    """A profile write. Keys from key_lo to key_hi - 1 may see either value."""

    ingress_class: int
    value: int
    key_lo: int
    key_hi: int


@dataclass
class Expectation:
    """An expected result and the fields that the specification leaves open for it."""

    result: Result
    ignore: tuple = ()
    note: str = ""
    repair: tuple = ()  # long-prefix entries this outcome takes as reloaded


@dataclass
class LongPrefixEvent:
    """A key compared while compare entries held an error. certain is False when its result
    cannot tell whether the repair had already landed."""

    key_num: int
    entry: int  # lowest entry with an error in the key-order state
    syndrome: int
    uncorrectable: bool
    certain: bool
    period: int


@dataclass
class CompletionCheck:
    """What complete() found: the expected status and the list of errors."""

    expected_status: int
    errors: list = field(default_factory=list)
    writes: bool = False


@dataclass
class CounterEvent:
    """A counter read, inject or write, settled in key order at its commit point."""

    commit_point: int  # as a key count
    kind: str  # "read", "poison" or "write"
    mem: int
    index: int
    clear: bool = False
    status: int = ST_OK
    packets: int = 0
    bytes: int = 0
    description: str = ""


class UaruModel:
    """Reference model.

    size is "full" or "small". units is the set of units the block is expected to have
    (consts.ALL_UNITS for the full specification; the default is consts.BLOCK_UNITS).
    allow_out_of_memory lets a ROUTE_ADD that the model expects to succeed complete with
    OUT_OF_MEMORY and leave the table unchanged, because the model does not track trie
    memory. allow_table_full does the same for TABLE_FULL on a host route, because the
    model does not track where the cuckoo search places routes. allow_ecc_error does the
    same for ECC_ERROR on route commands, for tests that plant uncorrectable words.

    Keys are counted from 0 in acceptance order, and first_key is the block's number for the
    first of them. The block numbers keys modulo 2^32, so a commit point is taken back to the
    count with key_index().
    """

    def __init__(
        self,
        size="full",
        allow_out_of_memory=False,
        allow_ecc_error=False,
        allow_table_full=False,
        units=None,
        first_key=0,
    ):
        self.size = size
        self.first_key = first_key
        self.units = BLOCK_UNITS if units is None else frozenset(units)
        self.allow_out_of_memory = allow_out_of_memory
        self.allow_ecc_error = allow_ecc_error
        self.allow_table_full = allow_table_full
        self.head = TableState()
        self.view = TableState()
        self.view_key_num = -1
        self.view_applied = 0
        self.commit_log = []
        self.profile_log = []
        self.commands_completed = 0
        self.last_commit_point = 0
        self.opaque_writes = 0
        self._open_errors = []  # reasons a lookup may also end in LOOKUP_ERROR
        self._reloaded = ()  # long-prefix entries a lookup takes as repaired
        self._compare = None  # the last key's long-prefix compare, until observed()
        self.long_prefix_events = []

        # Counters, in key order
        self.counters = {}  # (mem, index): [packets, bytes]
        self.poisoned = set()  # (mem, index) in key order
        self.head_poisoned = set()  # (mem, index) in command order
        self.counter_events = deque()
        self.counter_errors = []
        self.counter_reads_checked = 0
        self.keys_accounted = 0

    def built(self, unit):
        return unit in self.units

    # KEY NUMBERS
    def key_index(self, number):
        """Count of the key that the block numbers number."""
        return (number - self.first_key) & KEY_NUMBER_MASK

    def key_number(self, index):
        """The block's number of the key counted index."""
        return (index + self.first_key) & KEY_NUMBER_MASK

    def depth(self, mem):
        return mem_depth(self.size, mem, self.units)

    # COMMAND CHECKS
    def decide(self, cmd):
        """Expected status and table operation of cmd against the command-order state.

        Returns (status, operation or None, whether the command writes a table).
        """
        fixed = OPCODE_BEATS.get(cmd.opcode)
        if fixed is None or cmd.beats != fixed or cmd.frame_beats != fixed:
            return ST_BAD_COMMAND, None, False
        unit = UNIT_OPCODES.get(cmd.opcode)
        if unit is not None and not self.built(unit):
            return ST_UNSUPPORTED, None, False
        payload = cmd.payload
        sizes = SIZES[self.size]

        # Routes
        if cmd.opcode in (OP_ROUTE_ADD, OP_ROUTE_DEL, OP_ROUTE_MOD):
            length = bits(payload, 7, 0)
            family = bits(payload, 8, 8)
            vrf = bits(payload, 23, 16)
            result = bits(payload, 41, 24)
            prefix = bits(payload, 223, 96)
            if length > ADDR_BITS[family]:
                return ST_BAD_COMMAND, None, False
            if cmd.opcode != OP_ROUTE_DEL and not self.valid_route_result(result):
                return ST_BAD_COMMAND, None, False
            kind = route_kind_of_length(family, length)
            if kind == "host" and not self.built(UNIT_HOST):
                return ST_UNSUPPORTED, None, False
            if kind == "long_prefix" and not self.built(UNIT_LONG_PREFIX):
                return ST_UNSUPPORTED, None, False
            top = prefix_top(family, length, prefix)
            if kind == "long_prefix":
                return self._decide_long_prefix(cmd.opcode, vrf, length, top, result)
            if kind == "host":
                planted = self.head.raw_host(vrf, family, prefix, sizes["host_buckets"])
                if planted is not None:
                    mem, bucket, _ = planted
                    if cmd.opcode == OP_ROUTE_ADD:
                        return ST_EXISTS, None, False
                    route = (vrf, family, length, top)
                    if cmd.opcode == OP_ROUTE_DEL:
                        return ST_OK, ("host_slot", mem, bucket, 0, route, None), True
                    data = host_slot(family, vrf, prefix, result)
                    return ST_OK, ("host_slot", mem, bucket, data, route, result), True
            present = self.head.route_get(vrf, family, length, prefix) is not None
            if cmd.opcode == OP_ROUTE_ADD:
                if present:
                    return ST_EXISTS, None, False
                held = self.head.route_counts.get(kind, 0)
                if kind == "host" and held >= HOST_WAYS * HOST_SLOTS * sizes["host_buckets"]:
                    return ST_TABLE_FULL, None, False
                return ST_OK, ("add", vrf, family, length, top, result), True
            if not present:
                return ST_NOT_FOUND, None, False
            if cmd.opcode == OP_ROUTE_DEL:
                return ST_OK, ("del", vrf, family, length, top), True
            return ST_OK, ("mod", vrf, family, length, top, result), True

        # Word tables
        if cmd.opcode == OP_NH_WRITE:
            index = bits(payload, 15, 0)
            if index >= sizes["next_hop"]:
                return ST_BAD_COMMAND, None, False
            entry = bits(payload, 47, 16)
            return ST_OK, ("word", MEM_NEXT_HOP, index, entry, secded.encode(entry, 32)), True
        if cmd.opcode == OP_ECMP_GROUP:
            index = bits(payload, 15, 0)
            entry = bits(payload, 47, 16)
            if index >= sizes["ecmp_group"] or bits(entry, 28, 16) > MAX_SLOT_COUNT:
                return ST_BAD_COMMAND, None, False
            if bits(entry, 15, 0) + bits(entry, 28, 16) > sizes["ecmp_member"]:
                return ST_BAD_COMMAND, None, False
            return ST_OK, ("word", MEM_ECMP_GROUP, index, entry, secded.encode(entry, 32)), True
        if cmd.opcode == OP_ECMP_MEMBER:
            slot = bits(payload, 15, 0)
            member = bits(payload, 31, 16)
            if slot >= sizes["ecmp_member"] or member >= sizes["next_hop"]:
                return ST_BAD_COMMAND, None, False
            return ST_OK, ("word", MEM_ECMP_MEMBER, slot, member, secded.encode(member, 16)), True

        # ACL words
        if cmd.opcode == OP_ACL_NODE:
            level = bits(payload, 3, 0)
            addr = bits(payload, 19, 8)
            if not 2 <= level <= 9 or addr >= sizes["acl_nodes"]:
                return ST_BAD_COMMAND, None, False
            node = bits(payload, 127, 64)
            if self._bad_node_word(node, level):
                return ST_BAD_COMMAND, None, False
            return ST_OK, ("word", MEM_ACL_L2 + level - 2, addr, node, secded.encode(node, 64)), True
        if cmd.opcode == OP_ACL_RULE:
            row = bits(payload, 18, 8)
            if row >= sizes["acl_rows"]:
                return ST_BAD_COMMAND, None, False
            word = bits(payload, 607, 96)
            lane = bits(payload, 2, 0)
            if not self._rule_pointers_valid(bits(payload, 24, 24), word):
                return ST_BAD_COMMAND, None, False
            return ST_OK, ("word", MEM_ACL_LANE0 + lane, row, word, secded.encode(word, 512)), True
        if cmd.opcode == OP_ACL_ROOT:
            table = bits(payload, 5, 0)
            version = bits(payload, 8, 8)
            root = bits(payload, 186, 96)
            decoded = AclRoot.decode(root)
            action = decoded.default_action
            if decoded.valid and action.redirect and not self.valid_route_result(action.target):
                return ST_BAD_COMMAND, None, False
            if decoded.valid and self._bad_node_word(decoded.node, 1, decoded.family):
                return ST_BAD_COMMAND, None, False
            rules = tuple(getattr(cmd, "rules", ()) or ())
            return ST_OK, ("acl_root", table, version, root, secded.encode(root, 91), rules), True
        if cmd.opcode == OP_ACL_SWITCH:
            return ST_OK, ("acl_switch", bits(payload, 5, 0)), True

        # Counters
        if cmd.opcode == OP_COUNTER_READ:
            mem = bits(payload, 5, 0)
            index = bits(payload, 31, 8)
            if mem not in COUNTER_MEMS or index >= self.depth(mem):
                return ST_BAD_COMMAND, None, False
            status = ST_ECC_ERROR if (mem, index) in self.head_poisoned else ST_OK
            return status, ("counter", "read", mem, index, bool(bits(payload, 32, 32))), False

        # Raw memory access
        if cmd.opcode in (OP_MEM_READ, OP_MEM_WRITE, OP_MEM_INJECT):
            mem = bits(payload, 5, 0)
            addr = bits(payload, 31, 8)
            if mem >= NUM_MEMS or addr >= self.depth(mem):
                return ST_BAD_COMMAND, None, False
            if cmd.opcode == OP_MEM_READ:
                return ST_OK, None, False
            width = mem_data_bits(mem)
            code_bits = secded.check_bits(width)
            if cmd.opcode == OP_MEM_INJECT:
                flips = [bits(payload, 41, 32)]
                if bits(payload, 47, 47):
                    flips.append(bits(payload, 57, 48))
                if any(position >= width + code_bits for position in flips) or len(set(flips)) < len(flips):
                    return ST_BAD_COMMAND, None, False
                data_flips = check_flips = 0
                for position in flips:
                    if position < width:
                        data_flips ^= 1 << position
                    else:
                        check_flips ^= 1 << (position - width)
                if mem in COUNTER_MEMS:
                    two = bin(data_flips).count("1") + bin(check_flips).count("1") == 2
                    return ST_OK, ("counter", "poison" if two else "none", mem, addr, False), True
                return ST_OK, ("flip", mem, addr, data_flips, check_flips), True
            data = bits(payload, 96 + width - 1, 96)
            if bits(payload, 48, 48):
                check = secded.encode(data, width)
            else:
                check = bits(payload, 47, 32) & ((1 << code_bits) - 1)
            if mem in COUNTER_MEMS:
                return ST_OK, ("counter", "write", mem, addr, (data, check)), True
            return ST_OK, ("word", mem, addr, data, check), True

        if cmd.opcode == OP_SYNC:
            return ST_OK, None, False
        return ST_BAD_COMMAND, None, False

    # POINTERS BEYOND A TABLE
    def valid_route_result(self, result):
        """Kind 0 with an index below the next-hop depth, or kind 1 below the group depth."""
        kind, index = result >> 16, result & 0xFFFF
        if kind == KIND_NEXT_HOP:
            return index < self.depth(MEM_NEXT_HOP)
        if kind == KIND_ECMP:
            return index < self.depth(MEM_ECMP_GROUP)
        return False

    def _bad_node_word(self, node, level, family=None):
        """The format checks of ACL_NODE (level 2 to 9) and of a valid ACL_ROOT (level 1,
        family known)."""
        kind = node & 3
        if kind == 3:
            return True
        if kind == 1:
            if level == 9:
                return True
            widths = 0
            for number in range(3):
                cut = (node >> (2 + 14 * number)) & 0x3FFF
                width, offset, field_id = cut & 0xF, (cut >> 4) & 0x7F, cut >> 11
                if width and offset + width > ACL_NODE_FIELD_BITS[field_id]:
                    return True
                widths += width
            if widths > 8:
                return True
            return ((node >> 44) & 0xFFF) + (1 << widths) > self.depth(MEM_ACL_L2 + level - 1)
        if kind == 2:
            mask = (node >> 13) & 0xFFFF
            if ((node >> 2) & 0x7FF) >= self.depth(MEM_ACL_LANE0) or bin(mask).count("1") > 8:
                return True
            return family == FAMILY_IPV6 and (mask >> 8) != 0
        return False

    def _rule_pointers_valid(self, family, word):
        """ACL_RULE check of the valid rules of a lane word: prefix lengths within the
        address width, a redirect target that is a valid route result, and a counted rule id
        below the rule counters."""
        halves = (word & ((1 << 256) - 1), word >> 256) if family == FAMILY_IPV4 else (word & ((1 << 452) - 1),)
        for half in halves:
            rule = AclRule.decode(family, half)
            if not rule.valid:
                continue
            if max(rule.src_len, rule.dst_len) > ADDR_BITS[family]:
                return False
            if rule.action.redirect and not self.valid_route_result(rule.action.target):
                return False
            if rule.action.count and rule.rule_id >= self.depth(MEM_RULE_COUNTER):
                return False
        return True

    def _decide_long_prefix(self, opcode, vrf, length, top, result):
        """A long-prefix route command reads the golden copy of the entries in use, in
        index order, and stops at the first that holds the route. A raw write of the
        compare array is not seen here, and a raw write of the golden copy is."""
        state = self.head
        found = None
        for index in sorted(state.lp_used):
            value, _, _, bad = secded.decode(*state.word(MEM_LP_GOLDEN, index), LONG_PREFIX_BITS)
            if bad:
                return ST_ECC_ERROR, None, False
            entry = unpack_lp_entry(value)
            if not entry["valid"] or (entry["vrf"], entry["length"]) != (vrf, length):
                continue
            if prefix_top(FAMILY_IPV6, length, entry["prefix"]) == top:
                found = index
                break
        entries = SIZES[self.size]["long_prefix"]
        if opcode == OP_ROUTE_ADD:
            if found is not None:
                return ST_EXISTS, None, False
            if len(state.lp_used) >= entries:
                return ST_TABLE_FULL, None, False
            index = min(set(range(entries)) - state.lp_used)
            return ST_OK, ("lp_entry", index, (vrf, length, top, result)), True
        if found is None:
            return ST_NOT_FOUND, None, False
        if opcode == OP_ROUTE_DEL:
            return ST_OK, ("lp_entry", found, None), True
        return ST_OK, ("lp_entry", found, (vrf, length, top, result)), True

    def complete(self, cmd, cpl):
        """Check the completion cpl of cmd and move the model on.

        cmd is the Command sent, cpl the decoded Completion. Commands must be completed in
        arrival order. A command that changed a table enters the commit log at the
        completion's commit point. Cycle-level bounds on the commit point are the
        scoreboard's job. A counter read is checked later, once every key below its
        commit point is accounted (see account()).
        """
        status, operation, writes = self.decide(cmd)
        check = CompletionCheck(expected_status=status)
        errors = check.errors
        number = self.commands_completed
        self.commands_completed += 1

        # Echoed fields
        if cpl.opcode != (cmd.opcode & 0xFF):
            errors.append(f"opcode {cpl.opcode:#x}, sent {cmd.opcode:#x}")
        if cpl.tag != (cmd.tag & 0xFFFF):
            errors.append(f"tag {cpl.tag}, sent {cmd.tag}")
        if cpl.reserved:
            errors.append(f"reserved completion bits {cpl.reserved:#x}")

        # Status
        accepted = cpl.status == status
        is_route = cmd.opcode in (OP_ROUTE_ADD, OP_ROUTE_DEL, OP_ROUTE_MOD)
        if not accepted and status == ST_OK and cmd.opcode == OP_ROUTE_ADD:
            if cpl.status == ST_OUT_OF_MEMORY and self.allow_out_of_memory:
                accepted, operation, writes = True, None, False
            elif cpl.status == ST_TABLE_FULL and self.allow_table_full and operation is not None:
                if operation[0] == "add" and route_kind_of_length(operation[2], operation[3]) == "host":
                    accepted, operation, writes = True, None, False
        if not accepted and status == ST_OK and is_route:
            if cpl.status == ST_ECC_ERROR and self.allow_ecc_error:
                accepted, operation, writes = True, None, False
        if not accepted:
            errors.append(
                f"status {STATUS_NAMES.get(cpl.status, cpl.status)}, expected {STATUS_NAMES.get(status, status)}"
            )
            operation, writes = None, False
        check.writes = writes
        counter = operation is not None and operation[0] == "counter"

        # Beats and data
        if cmd.opcode == OP_MEM_READ and status == ST_OK:
            expected_beats = 5
        elif cmd.opcode == OP_COUNTER_READ and status == ST_OK:
            expected_beats = 2
        else:
            expected_beats = 1
        if cpl.beats != expected_beats or cpl.frame_beats != expected_beats:
            errors.append(f"completion beats field {cpl.beats}, frame {cpl.frame_beats}, expected {expected_beats}")
        if cmd.opcode == OP_MEM_READ and status == ST_OK and accepted:
            errors += self._check_mem_read(cmd, cpl)
            repair = self._long_prefix_repair(cmd, cpl)
            if repair is not None:
                operation, writes = repair, True
        elif cmd.opcode == OP_ACL_SWITCH and status == ST_OK and accepted:
            # Data bit 0 is the table's new active version
            version = self.head.acl_active.get(operation[1], 0) ^ 1
            if cpl.data != version:
                errors.append(f"ACL_SWITCH data {cpl.data:#x}, expected the new active version {version}")
        elif cpl.data:
            errors.append(f"data {cpl.data:#x}, expected 0")

        # Commit point rules that need no cycle count
        if status in (ST_BAD_COMMAND, ST_UNSUPPORTED) and cpl.commit_point != 0:
            errors.append(f"commit point {cpl.commit_point} of a command with no table access, expected 0")
        point = self.key_index(cpl.commit_point)
        ordered = writes or (cmd.opcode == OP_SYNC and status == ST_OK and accepted) or counter
        if ordered:
            if point < self.last_commit_point:
                errors.append(
                    f"commit point {cpl.commit_point} below an earlier one ({self.key_number(self.last_commit_point)})"
                )
            self.last_commit_point = max(self.last_commit_point, point)

        # Counter operations wait for the keys below their commit point
        if counter:
            _, what, mem, index, extra = operation
            if what == "read":
                packets, byte_count = cpl.counter_value() if cpl.status == ST_OK else (0, 0)
                self._counter_event(CounterEvent(point, "read", mem, index, extra, cpl.status, packets, byte_count, f"command {number} ({cmd})"))
                if extra:
                    self.head_poisoned.discard((mem, index))
            elif what == "poison":
                self.head_poisoned.add((mem, index))
                self._counter_event(CounterEvent(point, "poison", mem, index, description=str(cmd)))
            elif what == "write":
                data, code = extra
                value, _, _, uncorrectable = secded.decode(data, code, 128)
                if uncorrectable:
                    self.head_poisoned.add((mem, index))
                else:
                    self.head_poisoned.discard((mem, index))
                event = CounterEvent(point, "write", mem, index, description=str(cmd))
                event.status = ST_ECC_ERROR if uncorrectable else ST_OK
                event.packets, event.bytes = value & COUNTER_MASK, value >> 64
                self._counter_event(event)
            operation, writes = None, False

        # Table change
        if writes and operation is not None:
            self.head.apply(operation)
            self.commit_log.append(CommitEntry(number, point, operation, str(cmd)))
            if operation[0] == "word" and operation[1] not in WORD_MEMS:
                self.opaque_writes += 1
            if operation[0] == "flip" and operation[1] not in WORD_MEMS:
                if bin(operation[3]).count("1") + bin(operation[4]).count("1") > 1:
                    self.opaque_writes += 1
        return check

    def _long_prefix_repair(self, cmd, cpl):
        """A clean MEM_READ of a compare entry that holds an error shows its repair: keys
        from the read's commit point on see the golden data."""
        mem = bits(cmd.payload, 5, 0)
        addr = bits(cmd.payload, 31, 8)
        if mem != MEM_LP_ARRAY or not self.head.lp_entries.get(addr, (0, 0, False))[1]:
            return None
        _, syndrome, _, _ = cpl.mem_read_fields()
        if syndrome:
            return None
        return ("lp_reload", (addr,))

    def _check_mem_read(self, cmd, cpl):
        errors = []
        mem = bits(cmd.payload, 5, 0)
        addr = bits(cmd.payload, 31, 8)
        width = mem_data_bits(mem)
        stored_check, syndrome, corrected, uncorrectable = cpl.mem_read_fields()
        if cpl.extra >> width:
            errors.append(f"MEM_READ data above bit {width - 1} is not zero")
        _, want_syndrome, want_corrected, want_uncorrectable = secded.decode(cpl.extra, stored_check, width)
        if (syndrome, corrected, uncorrectable) != (want_syndrome, want_corrected, want_uncorrectable):
            errors.append(
                f"MEM_READ syndrome {syndrome:#x} corrected {corrected} uncorrectable {uncorrectable}, "
                f"the returned codeword gives {want_syndrome:#x} {want_corrected} {want_uncorrectable}"
            )
        if stored_check >> secded.check_bits(width):
            errors.append("MEM_READ check bits above the code width are not zero")
        if mem in WORD_MEMS:
            data, check = self.head.word(mem, addr)
            allowed = [(data, check)]
            # The scrubber may already have written a corrected word back.
            fixed, _, fixable, _ = secded.decode(data, check, width)
            if fixable:
                allowed.append((fixed, secded.encode(fixed, width)))
            if (cpl.extra, stored_check) not in allowed:
                errors.append(
                    f"MEM_READ of memory {mem} word {addr} returned data {cpl.extra:#x} check {stored_check:#x}, "
                    f"expected {data:#x} {check:#x}"
                )
        return errors

    # COUNTERS
    def _counter_event(self, event):
        if event.commit_point < self.keys_accounted:
            self.counter_errors.append(
                f"{event.description}: commit point {event.commit_point} is below key {self.keys_accounted}, "
                "which was already accounted"
            )
            return
        self.counter_events.append(event)

    def settle_counters(self, key_num):
        """Settle the counter events whose commit point is at most key_num. Every key below
        key_num must have been accounted."""
        while self.counter_events and self.counter_events[0].commit_point <= key_num:
            event = self.counter_events.popleft()
            where = (event.mem, event.index)
            if event.kind == "poison":
                self.poisoned.add(where)
                continue
            if event.kind == "write":
                if event.status == ST_ECC_ERROR:
                    self.poisoned.add(where)
                else:
                    self.poisoned.discard(where)
                    self.counters[where] = [event.packets, event.bytes]
                continue
            self.counter_reads_checked += 1
            want_status = ST_ECC_ERROR if where in self.poisoned else ST_OK
            packets, byte_count = self.counters.get(where, [0, 0])
            if event.status != want_status:
                self.counter_errors.append(
                    f"{event.description}: status {STATUS_NAMES.get(event.status)} at commit point "
                    f"{event.commit_point}, expected {STATUS_NAMES.get(want_status)}"
                )
            elif event.status == ST_OK and (event.packets, event.bytes) != (packets, byte_count):
                self.counter_errors.append(
                    f"{event.description}: read {event.packets} packets {event.bytes} bytes at commit point "
                    f"{event.commit_point}, expected {packets} packets {byte_count} bytes"
                )
            if event.clear:
                self.counters.pop(where, None)
                self.poisoned.discard(where)

    def account(self, key_num, result, pkt_len):
        """Add the counts of key number key_num, whose expected result is result."""
        if key_num < self.keys_accounted:
            raise ModelError(f"key {key_num} accounted twice or out of order, next is key {self.keys_accounted}")
        self.settle_counters(key_num)
        self.keys_accounted = key_num + 1
        if not self.built(UNIT_COUNTERS):
            return
        hits = []
        if result.status == RES_FORWARD:
            hits.append((MEM_NH_COUNTER, result.next_hop))
        if result.acl_hit and result.acl_count:
            # Rule ids beyond the counter table wrap, which happens only in the small build
            hits.append((MEM_RULE_COUNTER, result.rule_id % self.depth(MEM_RULE_COUNTER)))
        for where in hits:
            if where in self.poisoned:
                continue
            total = self.counters.setdefault(where, [0, 0])
            total[0] = (total[0] + 1) & COUNTER_MASK
            total[1] = (total[1] + pkt_len) & COUNTER_MASK

    def counter_total(self, mem, index):
        """(packets, bytes) of a counter over the keys accounted so far."""
        return tuple(self.counters.get((mem, index), [0, 0]))

    # PROFILES
    def set_profile(self, ingress_class, value, key_lo, key_hi=None):
        """Record a profile write. Keys numbered key_hi and above see it for sure, and
        keys from key_lo up may see it. key_hi defaults to key_lo."""
        if key_hi is None:
            key_hi = key_lo
        self.profile_log.append(ProfileChange(ingress_class, value & 0xFFFFFFFF, key_lo, key_hi))

    def profiles_for(self, ingress_class, key_num):
        """Profile values that key number key_num of ingress_class may use."""
        sure = PROFILE_RESET
        maybe = []
        for change in self.profile_log:
            if change.ingress_class != ingress_class:
                continue
            if change.key_hi <= key_num:
                sure = change.value
                maybe = []
            elif change.key_lo <= key_num:
                maybe.append(change.value)
        return [sure] + [value for value in maybe if value != sure]

    # LOOKUPS
    def _move_view(self, key_num):
        if key_num < self.view_key_num:
            self.view = TableState()
            self.view_applied = 0
        while self.view_applied < len(self.commit_log) and self.commit_log[self.view_applied].commit_point <= key_num:
            self.view.apply(self.commit_log[self.view_applied].operation)
            self.view_applied += 1
        self.view_key_num = key_num

    def candidates(self, key, key_num):
        """Every Expectation that key number key_num may meet: more than one while a profile
        write is in flight, and while long-prefix entries wait for their repair."""
        self._move_view(key_num)
        state = self.view
        errors = state.lp_errors()
        repairable = bool(errors) and state.lp_first_compare is not None and state.lp_first_compare < key_num
        out = []
        compared = distinct = False
        for profile in self.profiles_for(key.ingress_class, key_num):
            self._open_errors = []
            self._reloaded = ()
            expectation = self._lookup(key, profile)
            out.append(expectation)
            if self._open_errors and expectation.result.status != RES_LOOKUP_ERROR:
                out.append(self._lookup_error(expectation.result, " or ".join(self._open_errors)))
            if not self._compares_long_prefix(key, profile):
                continue
            compared = True
            if repairable:
                # The repair starts at the first key that meets the error and lands at a
                # bubble that no command reports, so the repaired table is accepted from
                # the next key on. observed() fixes the point once a result shows it.
                self._reloaded = tuple(errors)
                repaired = self._lookup(key, profile)
                self._reloaded = ()
                if expectation.result.differences(repaired.result):
                    repaired.repair = tuple(errors)
                    repaired.note = f"{repaired.note}, entries {list(errors)} repaired"
                    distinct = True
                    out.append(repaired)
        self._compare = None
        if compared and errors:
            if state.lp_first_compare is None:
                state.lp_first_compare = key_num
            _, syndrome, uncorrectable = state.lp_entries[errors[0]]
            self._compare = (key_num, errors[0], syndrome, uncorrectable, repairable, distinct, state.lp_period)
        return out

    def _compares_long_prefix(self, key, profile):
        return self.built(UNIT_LONG_PREFIX) and key.family & 1 == FAMILY_IPV6 and bits(profile, 9, 9)

    def observed(self, key_num, expectation):
        """The scoreboard matched key number key_num to expectation. A key that met
        long-prefix errors is logged as an event, and a key that saw the repaired entries
        fixes the repair in key order."""
        compare, self._compare = self._compare, None
        if compare is None or compare[0] != key_num:
            return
        _, entry, syndrome, uncorrectable, repairable, distinct, period = compare
        if expectation.repair:
            operation = ("lp_reload", expectation.repair)
            if self.view_key_num != key_num:
                raise ModelError(f"repair seen at key {key_num} while the key-order state is at {self.view_key_num}")
            self.commit_log.insert(self.view_applied, CommitEntry(-1, key_num, operation, "long-prefix repair"))
            self.view.apply(operation)
            self.view_applied += 1
            self.head.apply(operation)
            return
        certain = not repairable or distinct
        self.long_prefix_events.append(LongPrefixEvent(key_num, entry, syndrome, uncorrectable, certain, period))

    def long_prefix_event_bounds(self, first=0, last=None):
        """(fewest, most) long-prefix key events of keys first to last - 1, corrected and
        uncorrectable together, because the repair of a lower entry can change the kind
        unseen. A key whose result cannot tell counts as certain when a later key of the
        same error period surely met the error."""
        events = [event for event in self.long_prefix_events if event.key_num >= first and (last is None or event.key_num < last)]
        last_certain = {}
        for event in events:
            if event.certain:
                last_certain[event.period] = event.key_num
        fewest = sum(1 for event in events if event.certain or event.key_num < last_certain.get(event.period, -1))
        return fewest, len(events)

    def expected(self, key, key_num):
        """The expected Result of key number key_num (first candidate)."""
        return self.candidates(key, key_num)[0].result

    def _read_word(self, state, mem, addr):
        if addr >= mem_depth(self.size, mem, ALL_UNITS):
            raise ModelError(f"memory {mem} address {addr} is beyond its depth, which the specification leaves open")
        data, check = state.word(mem, addr)
        value, _, _, uncorrectable = secded.decode(data, check, mem_data_bits(mem))
        return value, uncorrectable

    def acl_outcome(self, state, key, profile):
        """The ACL's part of a key: None when no ACL applies, "error" for a lookup error,
        else (action, matching rule or None)."""
        if not self.built(UNIT_ACL):
            return None
        family = key.family & 1
        if family == FAMILY_IPV4:
            enable, table = bits(profile, 10, 10), bits(profile, 16, 11)
        else:
            enable, table = bits(profile, 17, 17), bits(profile, 23, 18)
        if not enable:
            return None
        version = state.acl_active.get(table, 0)
        value, uncorrectable = self._read_word(state, MEM_ACL_ROOT, 2 * table + version)
        if uncorrectable:
            return "error"
        root = AclRoot.decode(value)
        if not root.valid:
            return None
        if root.family != family:
            return "error"
        if self._acl_walk_error(state, key, family, root.node, bits(profile, 31, 24)):
            return "error"
        rule = acl_search(state.acl_rules.get((table, version), ()), key, bits(profile, 31, 24))
        if rule is None:
            return root.default_action, None
        if rule.action.count and rule.rule_id >= self.depth(MEM_RULE_COUNTER):
            return "error"
        return rule.action, rule

    def _acl_walk_error(self, state, key, family, node, port_class):
        """Whether the key's walk below the root reads an uncorrectable node or rule-lane
        word, or meets a child block or leaf row beyond its table. The walk follows the
        node words that ACL_NODE and MEM_WRITE wrote, as the specification describes it.
        Only the lanes that hold a slot of the leaf are read."""
        level = 1
        while True:
            kind = node & 3
            if kind == 1 and level < 9:
                widths = [(node >> (2 + 14 * number)) & 0xF for number in range(3)]
                child_mem = MEM_ACL_L2 + level - 1
                if sum(widths) > 8 or ((node >> 44) & 0xFFF) + (1 << sum(widths)) > self.depth(child_mem):
                    return True
            if kind == 1:
                index = 0
                for number in range(3):
                    cut = (node >> (2 + 14 * number)) & 0x3FFF
                    width, offset, field_id = cut & 0xF, (cut >> 4) & 0x7F, cut >> 11
                    if width:
                        value = (key_field(key, field_id, port_class) >> offset) & ((1 << width) - 1)
                        index = (index << width) | value
                level += 1
                if level > 9:
                    return False
                mem = MEM_ACL_L2 + level - 2
                addr = ((node >> 44) & 0xFFF) + index
                node, bad = self._read_word(state, mem, addr)
                if bad:
                    return True
            elif kind == 2:
                row = (node >> 2) & 0x7FF
                mask = (node >> 13) & 0xFFFF
                if row >= self.depth(MEM_ACL_LANE0):
                    return True
                # IPv6 mask bits 15:8 name no lane
                lanes = {slot_lane(family, slot)[0] for slot in range(16) if (mask >> slot) & 1} & set(range(8))
                for lane in sorted(lanes):
                    mem = MEM_ACL_LANE0 + lane
                    if (mem, row) not in state.words:
                        continue
                    if self._read_word(state, mem, row)[1]:
                        return True
                return False
            else:
                return False

    def _route_path_error(self, state, key, vrf, family):
        """Whether the route lookup of the key reads an uncorrectable word of the host
        table (both buckets of its VRF, family and address)."""
        if state.bad_host:
            buckets = host_buckets(vrf, family, key.lookup_addr(), SIZES[self.size]["host_buckets"])
            for mem, bucket in state.bad_host:
                way = (mem - MEM_HOST_SLOT0) // HOST_SLOTS
                if buckets[way] == bucket:
                    return True
        return False

    def _host_route(self, state, vrf, family, addr):
        """Route result of the key's host route, or None. A host slot that MEM_WRITE wrote
        is found first, as the block holds it."""
        if self.built(UNIT_HOST):
            planted = state.raw_host(vrf, family, addr, SIZES[self.size]["host_buckets"])
            if planted is not None:
                return planted[2]
        return state.route_get(vrf, family, ADDR_BITS[family], addr)

    def _lookup(self, key, profile):
        state = self.view
        result = Result(tag=key.tag & 0xFFFF, flow_hash=flow_hash(key))
        long_match = None
        acl = self.acl_outcome(state, key, profile)
        if acl == "error":
            return self._lookup_error(result, "ACL root, node or rule lane")
        if bits(profile, 9, 9):
            route_vrf = bits(profile, 7, 0) if bits(profile, 8, 8) else key.vrf & 0xFF
            if self._route_path_error(state, key, route_vrf, key.family & 1):
                return self._lookup_error(result, "host bucket")
            if self._compares_long_prefix(key, profile):
                broken, long_match = state.long_prefix_match(route_vrf, key.lookup_addr(), self._reloaded)
                if broken and self._host_route(state, route_vrf, FAMILY_IPV6, key.lookup_addr()) is None:
                    return self._lookup_error(result, f"long-prefix entries {state.lp_broken()}")
        action = None
        if acl is not None:
            action, rule = acl
            result.qos = action.qos
            if rule is not None:
                result.acl_hit = 1
                result.acl_count = rule.action.count
                result.rule_id = rule.rule_id
        acl_note = "" if acl is None else (f", rule {acl[1].rule_id}" if acl[1] is not None else ", ACL default")

        # Deny, redirect or the route
        if action is not None and action.deny:
            result.status = RES_DENY
            return Expectation(result, note="deny" + acl_note)
        if action is not None and action.redirect:
            route, source, length = action.target, SRC_REDIRECT, 0
            note = "redirect"
        elif not bits(profile, 9, 9):
            result.status = RES_BYPASS
            return Expectation(result, note="bypass" + acl_note)
        else:
            vrf = bits(profile, 7, 0) if bits(profile, 8, 8) else key.vrf & 0xFF
            family = key.family & 1
            match = self._route_match(state, vrf, family, key.lookup_addr(), long_match)
            if match is None:
                result.status = RES_NO_ROUTE
                return Expectation(result, note="no route" + acl_note)
            length, route, source = match
            note = f"/{length}"

        # Group, member and next hop
        kind = route >> 16
        index = route & 0xFFFF
        if not self.valid_route_result(route):
            return self._lookup_error(result, f"route result {route:#x} beyond its table")
        if kind == KIND_ECMP:
            group, bad = self._read_word(state, MEM_ECMP_GROUP, index)
            if bad:
                return self._lookup_error(result, "group word")
            slot_base = bits(group, 15, 0)
            slot_count = bits(group, 28, 16)
            if slot_count and slot_base + slot_count > self.depth(MEM_ECMP_MEMBER):
                return self._lookup_error(result, f"group {index} beyond the member slots")
            if slot_count == 0:
                result.status = RES_NO_ROUTE
                result.source = source
                result.match_len = length
                return Expectation(result, note=f"empty group {index} via {note}" + acl_note)
            slot = slot_base + (((result.flow_hash & 0xFFFF) * slot_count) >> 16)
            member, bad = self._read_word(state, MEM_ECMP_MEMBER, slot)
            if bad:
                return self._lookup_error(result, "member word")
            next_hop = member & 0xFFFF
            if next_hop >= self.depth(MEM_NEXT_HOP):
                return self._lookup_error(result, f"member slot {slot} beyond the next hops")
            note = f"group {index} slot {slot} via {note}"
        else:
            next_hop = index
            note = f"next hop via {note}"
        entry, bad = self._read_word(state, MEM_NEXT_HOP, next_hop)
        if bad:
            return self._lookup_error(result, "next-hop word")
        result.status = RES_FORWARD
        result.source = source
        result.match_len = length
        result.next_hop = next_hop
        result.egress_port = bits(entry, 7, 0)
        result.rewrite_idx = bits(entry, 23, 8)
        result.drop = bits(entry, 24, 24)
        result.punt = bits(entry, 25, 25)
        return Expectation(result, note=note + acl_note)

    def _route_match(self, state, vrf, family, addr, long_match):
        """(length, route result, source) of the key's route, or None. long_match is the
        compare array's (length, route result) for an IPv6 key."""
        host = self._host_route(state, vrf, family, addr)
        if host is not None:
            return ADDR_BITS[family], host, SRC_HOST
        if long_match is not None:
            return long_match[0], long_match[1], SRC_LONG_PREFIX
        match = state.longest_match(vrf, family, addr)
        if match is None:
            return None
        length, route = match
        return length, route, ROUTE_SOURCE[route_kind_of_length(family, length)]

    @staticmethod
    def _lookup_error(result, where=""):
        clean = Result(tag=result.tag, flow_hash=result.flow_hash, status=RES_LOOKUP_ERROR)
        return Expectation(clean, note=f"lookup error ({where})" if where else "lookup error")

    # COMMAND-ORDER QUERIES
    def route_present(self, vrf, family, length, prefix):
        """Whether the route is in the command-order state."""
        return self.head.route_get(vrf, family, length, prefix) is not None

    def routes(self, vrf=None, family=None):
        """[(vrf, family, length, top bits, route result)] of the command-order state."""
        out = []
        for (table_vrf, table_family), table in self.head.routes.items():
            if vrf is not None and table_vrf != vrf:
                continue
            if family is not None and table_family != family:
                continue
            for (length, top), result in table.items():
                out.append((table_vrf, table_family, length, top, result))
        return out

    def acl_active_version(self, table):
        """Active version of an ACL table in the command-order state."""
        return self.head.acl_active.get(table, 0)


# Field widths that an ACL_NODE cut is checked against, addresses at 128 bits in both families
ACL_NODE_FIELD_BITS = (128, 128, 16, 16, 8, 6, 8, 8)


def prefix_from_top(family, length, top):
    """The full-width prefix value whose top length bits are top."""
    width = ADDR_BITS[family]
    return top << (width - length) if length else 0
