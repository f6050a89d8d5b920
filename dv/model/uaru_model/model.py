"""Transaction-level reference model of the lookup engine.

The model keeps the route set of every VRF and family as a dictionary of prefixes and
finds the longest match by brute force. It never looks at trie words. Table state moves
forward in two ways:

- In command order, as completions are checked with complete(). This is the state a
  command sees, and it decides the expected status.
- In key order, for expected(). Every command that changed a table is kept in a commit
  log with its commit point, and a key numbered n sees exactly the commands whose commit
  point is at most n.
"""

from dataclasses import dataclass, field

from . import route_tables, secded
from .codec import Result, bits, flow_hash
from .consts import (
    ADDR_BITS,
    FAMILY_IPV4,
    FAMILY_IPV6,
    KIND_ECMP,
    KIND_NEXT_HOP,
    MAX_SLOT_COUNT,
    MEM_ECMP_GROUP,
    MEM_ECMP_MEMBER,
    MEM_NEXT_HOP,
    NUM_BUILT_MEMS,
    OP_ECMP_GROUP,
    OP_ECMP_MEMBER,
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
    RES_FORWARD,
    RES_LOOKUP_ERROR,
    RES_NO_ROUTE,
    SIZES,
    SRC_DEFAULT,
    SRC_TRIE,
    ST_BAD_COMMAND,
    ST_ECC_ERROR,
    ST_EXISTS,
    ST_NOT_FOUND,
    ST_OK,
    ST_OUT_OF_MEMORY,
    ST_UNSUPPORTED,
    STATUS_NAMES,
    UNBUILT_OPCODES,
    mem_data_bits,
    mem_depth,
)

WRITING_OPCODES = (OP_ROUTE_ADD, OP_ROUTE_DEL, OP_ROUTE_MOD, OP_NH_WRITE, OP_ECMP_GROUP, OP_ECMP_MEMBER, OP_MEM_WRITE)
WORD_MEMS = (MEM_NEXT_HOP, MEM_ECMP_GROUP, MEM_ECMP_MEMBER)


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
    (memory id, address) to the stored (data, check) of the three word tables, and a
    missing word is the all-zero codeword.
    """

    def __init__(self):
        self.routes = {}
        self.lengths = {}
        self.words = {}
        self.lp_used = frozenset()  # long-prefix entries taken by route commands

    def route_get(self, vrf, family, length, prefix):
        return self.routes.get((vrf, family), {}).get((length, prefix_top(family, length, prefix)))

    def route_set(self, vrf, family, length, top, result):
        table = self.routes.setdefault((vrf, family), {})
        table[(length, top)] = result
        counts = self.lengths.setdefault((vrf, family), {})
        counts[length] = counts.get(length, 0) + 1

    def route_remove(self, vrf, family, length, top):
        table = self.routes.get((vrf, family), {})
        if table.pop((length, top), None) is not None:
            counts = self.lengths[(vrf, family)]
            counts[length] -= 1
            if not counts[length]:
                del counts[length]

    def route_modify(self, vrf, family, length, top, result):
        self.routes[(vrf, family)][(length, top)] = result

    def longest_match(self, vrf, family, addr):
        """(length, route result) of the longest route covering addr, or None."""
        table = self.routes.get((vrf, family))
        if not table:
            return None
        width = ADDR_BITS[family]
        addr &= (1 << width) - 1
        for length in sorted(self.lengths[(vrf, family)], reverse=True):
            top = addr >> (width - length) if length else 0
            result = table.get((length, top))
            if result is not None:
                return length, result
        return None

    def word(self, mem, addr):
        return self.words.get((mem, addr), (0, 0))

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
        elif kind == "words":
            for mem, addr, data, check in operation[1]:
                self.words[(mem, addr)] = (data, check)
            self.lp_used = operation[2]


@dataclass
class CommitEntry:
    """A command that changed a table, with its commit point."""

    number: int  # command number in arrival order
    commit_point: int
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


@dataclass
class CompletionCheck:
    """What complete() found: the expected status and the list of errors."""

    expected_status: int
    errors: list = field(default_factory=list)
    writes: bool = False


class UaruModel:
    """Reference model.

    size is "full" or "small". allow_out_of_memory lets a ROUTE_ADD that the model
    expects to succeed complete with OUT_OF_MEMORY and leave the table unchanged, because
    the model does not track trie memory. allow_ecc_error does the same for ECC_ERROR on
    route commands, for tests that plant uncorrectable words.
    """

    def __init__(self, size="full", allow_out_of_memory=False, allow_ecc_error=False):
        self.size = size
        self.allow_out_of_memory = allow_out_of_memory
        self.allow_ecc_error = allow_ecc_error
        self.head = TableState()
        self.view = TableState()
        self.view_key_num = -1
        self.view_applied = 0
        self.commit_log = []
        self.profile_log = []
        self.commands_completed = 0
        self.last_commit_point = 0
        self.opaque_writes = 0

    # COMMAND CHECKS
    def decide(self, cmd):
        """Expected status and table operation of cmd against the command-order state.

        Returns (status, operation or None, whether the command writes a table).
        """
        fixed = OPCODE_BEATS.get(cmd.opcode)
        if fixed is None or cmd.beats != fixed or cmd.frame_beats != fixed:
            return ST_BAD_COMMAND, None, False
        if cmd.opcode in UNBUILT_OPCODES:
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
            if cmd.opcode != OP_ROUTE_DEL and (result >> 16) >= 2:
                return ST_BAD_COMMAND, None, False
            # Host table and long-prefix table, at the default MOVE_LIMIT and BUCKET_BUDGET
            if (family == FAMILY_IPV4 and length == 32) or (family == FAMILY_IPV6 and length > 64):
                status, words, used = route_tables.table_command(
                    self.head.word, self.size, self.head.lp_used, cmd.opcode, family, vrf, length,
                    prefix, result)
                if status != ST_OK:
                    return status, None, False
                return ST_OK, ("words", words, used), True
            top = prefix_top(family, length, prefix)
            present = self.head.route_get(vrf, family, length, prefix) is not None
            if cmd.opcode == OP_ROUTE_ADD:
                if present:
                    return ST_EXISTS, None, False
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
            return ST_OK, ("word", MEM_ECMP_GROUP, index, entry, secded.encode(entry, 32)), True
        if cmd.opcode == OP_ECMP_MEMBER:
            slot = bits(payload, 15, 0)
            if slot >= sizes["ecmp_member"]:
                return ST_BAD_COMMAND, None, False
            member = bits(payload, 31, 16)
            return ST_OK, ("word", MEM_ECMP_MEMBER, slot, member, secded.encode(member, 16)), True

        # Raw memory access
        if cmd.opcode in (OP_MEM_READ, OP_MEM_WRITE):
            mem = bits(payload, 5, 0)
            addr = bits(payload, 31, 8)
            if mem >= NUM_BUILT_MEMS or addr >= mem_depth(self.size, mem):
                return ST_BAD_COMMAND, None, False
            if cmd.opcode == OP_MEM_READ:
                return ST_OK, None, False
            width = mem_data_bits(mem)
            data = bits(payload, 96 + width - 1, 96)
            if bits(payload, 48, 48):
                check = secded.encode(data, width)
            else:
                check = bits(payload, 47, 32) & ((1 << secded.check_bits(width)) - 1)
            return ST_OK, ("word", mem, addr, data, check), True

        if cmd.opcode == OP_SYNC:
            return ST_OK, None, False
        return ST_BAD_COMMAND, None, False

    def complete(self, cmd, cpl):
        """Check the completion cpl of cmd and move the model on.

        cmd is the Command sent, cpl the decoded Completion. Commands must be completed in
        arrival order. A command that changed a table enters the commit log at the
        completion's commit point. Cycle-level bounds on the commit point are the
        scoreboard's job.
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
        if not accepted and status == ST_OK and cmd.opcode == OP_ROUTE_ADD:
            if cpl.status == ST_OUT_OF_MEMORY and self.allow_out_of_memory:
                accepted, operation, writes = True, None, False
        if not accepted and status == ST_OK and cmd.opcode in (OP_ROUTE_ADD, OP_ROUTE_DEL, OP_ROUTE_MOD):
            if cpl.status == ST_ECC_ERROR and self.allow_ecc_error:
                accepted, operation, writes = True, None, False
        if not accepted:
            errors.append(
                f"status {STATUS_NAMES.get(cpl.status, cpl.status)}, expected {STATUS_NAMES.get(status, status)}"
            )
            operation, writes = None, False
        check.writes = writes

        # Beats and data
        expected_beats = 5 if (cmd.opcode == OP_MEM_READ and status == ST_OK) else 1
        if cpl.beats != expected_beats or cpl.frame_beats != expected_beats:
            errors.append(f"completion beats field {cpl.beats}, frame {cpl.frame_beats}, expected {expected_beats}")
        if cmd.opcode == OP_MEM_READ and status == ST_OK and accepted:
            errors += self._check_mem_read(cmd, cpl)
        elif cpl.data:
            errors.append(f"data {cpl.data:#x}, expected 0")

        # Commit point rules that need no cycle count
        if status in (ST_BAD_COMMAND, ST_UNSUPPORTED) and cpl.commit_point != 0:
            errors.append(f"commit point {cpl.commit_point} of a command with no table access, expected 0")
        if writes or (cmd.opcode == OP_SYNC and status == ST_OK and accepted):
            if cpl.commit_point < self.last_commit_point:
                errors.append(f"commit point {cpl.commit_point} below an earlier one ({self.last_commit_point})")
            self.last_commit_point = max(self.last_commit_point, cpl.commit_point)

        # Table change
        if writes and operation is not None:
            self.head.apply(operation)
            self.commit_log.append(CommitEntry(number, cpl.commit_point, operation, str(cmd)))
            if operation[0] == "word" and operation[1] not in WORD_MEMS:
                self.opaque_writes += 1
        return check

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
            if (cpl.extra, stored_check) != (data, check):
                errors.append(
                    f"MEM_READ of memory {mem} word {addr} returned data {cpl.extra:#x} check {stored_check:#x}, "
                    f"expected {data:#x} {check:#x}"
                )
        return errors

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
        """Every Expectation that key number key_num may meet (more than one only while a
        profile write is in flight)."""
        self._move_view(key_num)
        return [self._lookup(key, profile) for profile in self.profiles_for(key.ingress_class, key_num)]

    def expected(self, key, key_num):
        """The expected Result of key number key_num (first candidate)."""
        return self.candidates(key, key_num)[0].result

    def _read_word(self, state, mem, addr):
        if addr >= mem_depth(self.size, mem):
            raise ModelError(f"memory {mem} address {addr} is beyond its depth, which the specification leaves open")
        data, check = state.word(mem, addr)
        value, _, _, uncorrectable = secded.decode(data, check, mem_data_bits(mem))
        return value, uncorrectable

    def _lookup(self, key, profile):
        state = self.view
        result = Result(tag=key.tag & 0xFFFF, flow_hash=flow_hash(key))
        if not bits(profile, 9, 9):
            result.status = RES_BYPASS
            return Expectation(result, note="bypass")
        vrf = bits(profile, 7, 0) if bits(profile, 8, 8) else key.vrf & 0xFF
        family = key.family & 1
        match = state.longest_match(vrf, family, key.lookup_addr())
        if match is None:
            result.status = RES_NO_ROUTE
            return Expectation(result, note="no route")
        length, route = match
        source = SRC_DEFAULT if length == 0 else SRC_TRIE
        kind = route >> 16
        index = route & 0xFFFF
        if kind == KIND_ECMP:
            group, bad = self._read_word(state, MEM_ECMP_GROUP, index)
            if bad:
                return self._lookup_error(result)
            slot_base = bits(group, 15, 0)
            slot_count = bits(group, 28, 16)
            if slot_count == 0:
                result.status = RES_NO_ROUTE
                result.source = source
                result.match_len = length
                return Expectation(result, note=f"empty group {index} via /{length}")
            slot = slot_base + (((result.flow_hash & 0xFFFF) * slot_count) >> 16)
            member, bad = self._read_word(state, MEM_ECMP_MEMBER, slot)
            if bad:
                return self._lookup_error(result)
            next_hop = member & 0xFFFF
            note = f"group {index} slot {slot} via /{length}"
        elif kind == KIND_NEXT_HOP:
            next_hop = index
            note = f"next hop via /{length}"
        else:
            raise ModelError(f"route result kind {kind} in the table")
        entry, bad = self._read_word(state, MEM_NEXT_HOP, next_hop)
        if bad:
            return self._lookup_error(result)
        result.status = RES_FORWARD
        result.source = source
        result.match_len = length
        result.next_hop = next_hop
        result.egress_port = bits(entry, 7, 0)
        result.rewrite_idx = bits(entry, 23, 8)
        result.drop = bits(entry, 24, 24)
        result.punt = bits(entry, 25, 25)
        return Expectation(result, note=note)

    @staticmethod
    def _lookup_error(result):
        result.status = RES_LOOKUP_ERROR
        return Expectation(result, note="lookup error")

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


def prefix_from_top(family, length, top):
    """The full-width prefix value whose top length bits are top."""
    width = ADDR_BITS[family]
    return top << (width - length) if length else 0
