"""Packet and byte counters per next hop and per rule, advanced in key order.

A result with status FORWARD adds one packet and the key's pkt_len to its next hop's
counter, and a result with acl_hit and acl_count adds the same to its rule's counter.
COUNTER_READ returns the counter over every key numbered below its commit point since the
last read with clear, and a read with clear restarts it from there. Counters wrap modulo
2**64. MEM_WRITE of a counter word sets the counter at its commit point. A word written with an
uncorrectable codeword is poisoned: increments leave it poisoned, COUNTER_READ completes with
ECC_ERROR, and a read with clear or a clean MEM_WRITE restores it. Poison depends on commands only,
so it is kept in command order.
"""

from collections import deque
from dataclasses import dataclass

from . import secded

from .consts import RES_FORWARD

MEM_RULE_COUNTER = 42
MEM_NH_COUNTER = 43
COUNTER_MASK = (1 << 64) - 1
COUNTER_WORD_BITS = 128
COUNTER_DEPTHS = {
    "full": {MEM_RULE_COUNTER: 16384, MEM_NH_COUNTER: 65536},
    "small": {MEM_RULE_COUNTER: 256, MEM_NH_COUNTER: 1024},
}


@dataclass
class CounterEvent:
    """A read (checked against the count) or a write (sets it), at its commit point."""

    commit_point: int
    mem: int
    index: int
    clear: bool
    packets: int
    nbytes: int
    text: str
    check: bool = True
    write: bool = False


class CounterModel:
    def __init__(self):
        self.counts = {}  # (mem, index) -> (packets, bytes)
        self.pending = deque()  # events in commit point order
        self.poisoned = set()  # (mem, index), in command order
        self.keys_counted = 0
        self.reads_checked = 0

    def read(self, commit_point, mem, index, clear, data, text, check=True):
        """Record a COUNTER_READ. data is the counter word of an OK read. Without check
        (an ECC_ERROR read) only its clear takes effect."""
        if clear:
            self.poisoned.discard((mem, index))
        self.pending.append(
            CounterEvent(commit_point, mem, index, clear, data & COUNTER_MASK, (data >> 64) & COUNTER_MASK, text, check)
        )

    def write(self, commit_point, mem, index, data, check, text):
        """Record a MEM_WRITE of a counter word with its stored check bits."""
        value, _, _, uncorrectable = secded.decode(data, check, COUNTER_WORD_BITS)
        if uncorrectable:
            self.poisoned.add((mem, index))
            value = 0
        else:
            self.poisoned.discard((mem, index))
        self.pending.append(
            CounterEvent(
                commit_point, mem, index, False, value & COUNTER_MASK, (value >> 64) & COUNTER_MASK, text, False, True
            )
        )

    def is_poisoned(self, mem, index):
        return (mem, index) in self.poisoned

    def _add(self, mem, index, length):
        packets, nbytes = self.counts.get((mem, index), (0, 0))
        self.counts[(mem, index)] = ((packets + 1) & COUNTER_MASK, (nbytes + length) & COUNTER_MASK)

    def settle(self, keys_counted):
        """Check every read whose commit point is at most keys_counted. Returns errors."""
        errors = []
        while self.pending and self.pending[0].commit_point <= keys_counted:
            read = self.pending.popleft()
            if read.write:
                self.counts[(read.mem, read.index)] = (read.packets, read.nbytes)
                continue
            want = self.counts.get((read.mem, read.index), (0, 0))
            if read.check and (read.packets, read.nbytes) != want:
                errors.append(
                    f"{read.text} at commit point {read.commit_point} returned {read.packets} packets and "
                    f"{read.nbytes} bytes, expected {want[0]} and {want[1]}"
                )
            if read.clear:
                self.counts[(read.mem, read.index)] = (0, 0)
            self.reads_checked += 1
        return errors

    def account(self, key_num, key, result, rule_depth, nh_depth):
        """Count the result of key number key_num. Keys must come in order. Returns errors."""
        errors = []
        if key_num != self.keys_counted:
            errors.append(f"key {key_num} counted out of order, expected key {self.keys_counted}")
        errors += self.settle(key_num)
        if result.status == RES_FORWARD:
            self._add(MEM_NH_COUNTER, result.next_hop % nh_depth, key.pkt_len & 0xFFFF)
        if result.acl_hit and result.acl_count:
            self._add(MEM_RULE_COUNTER, result.rule_id % rule_depth, key.pkt_len & 0xFFFF)
        self.keys_counted = key_num + 1
        return errors

    def value(self, mem, index):
        return self.counts.get((mem, index), (0, 0))
