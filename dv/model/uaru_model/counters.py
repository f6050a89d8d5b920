"""Packet and byte counters per next hop and per rule, advanced in key order.

A result with status FORWARD adds one packet and the key's pkt_len to its next hop's
counter, and a result with acl_hit and acl_count adds the same to its rule's counter.
COUNTER_READ returns the counter over every key numbered below its commit point since the
last read with clear, and a read with clear restarts it from there. Counters wrap modulo
2**64.
"""

from collections import deque
from dataclasses import dataclass

from .consts import RES_FORWARD

MEM_RULE_COUNTER = 42
MEM_NH_COUNTER = 43
COUNTER_MASK = (1 << 64) - 1
COUNTER_DEPTHS = {
    "full": {MEM_RULE_COUNTER: 16384, MEM_NH_COUNTER: 65536},
    "small": {MEM_RULE_COUNTER: 256, MEM_NH_COUNTER: 1024},
}


@dataclass
class CounterRead:
    commit_point: int
    mem: int
    index: int
    clear: bool
    packets: int
    nbytes: int
    text: str


class CounterModel:
    def __init__(self):
        self.counts = {}  # (mem, index) -> (packets, bytes)
        self.pending = deque()  # reads in commit point order
        self.keys_counted = 0
        self.reads_checked = 0

    def read(self, commit_point, mem, index, clear, data, text):
        """Record a COUNTER_READ that completed OK with counter word data."""
        self.pending.append(
            CounterRead(commit_point, mem, index, clear, data & COUNTER_MASK, (data >> 64) & COUNTER_MASK, text)
        )

    def _add(self, mem, index, length):
        packets, nbytes = self.counts.get((mem, index), (0, 0))
        self.counts[(mem, index)] = ((packets + 1) & COUNTER_MASK, (nbytes + length) & COUNTER_MASK)

    def settle(self, keys_counted):
        """Check every read whose commit point is at most keys_counted. Returns errors."""
        errors = []
        while self.pending and self.pending[0].commit_point <= keys_counted:
            read = self.pending.popleft()
            want = self.counts.get((read.mem, read.index), (0, 0))
            if (read.packets, read.nbytes) != want:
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
