"""Key-order scoreboard of the top-level testbench.

The monitor in env.py calls the on_* methods once per handshake, with the cycle number.
Keys are counted from 0 in acceptance order, and result n belongs to key n. The block's own
key numbers run modulo 2^32 from the model's first_key, and every commit point is taken back
to a count before it is compared. A result is checked against the model once no command
still in flight can have a commit point at or below its key's number, so every check uses
the exact table of that key.
"""

import bisect
from array import array
from collections import deque

from uaru_model import Completion, Result, consts
from uaru_model.consts import OP_SYNC, OPCODE_NAMES, ST_OK
from uaru_model.model import WRITING_OPCODES


class KeyRecord:
    """One key: what was sent and what was seen of it."""

    __slots__ = ("number", "key", "accept_cycle", "presented_cycle", "result", "stalled", "checked")

    def __init__(self, key):
        self.key = key
        self.number = None
        self.accept_cycle = None
        self.presented_cycle = None
        self.result = None
        self.stalled = None
        self.checked = False

    @property
    def latency(self):
        return self.presented_cycle - self.accept_cycle


class CommandRecord:
    """One command: timing and completion. done is set when the completion arrives."""

    __slots__ = (
        "number",
        "command",
        "first_beat_cycle",
        "last_beat_cycle",
        "keys_before",
        "commit_floor",
        "completion_cycle",
        "presented_cycle",
        "keys_at_completion",
        "completion",
        "expected_status",
        "errors",
        "done",
    )

    def __init__(self, number, command, done):
        self.number = number
        self.command = command
        self.first_beat_cycle = None
        self.last_beat_cycle = None
        self.keys_before = None
        self.commit_floor = None
        self.completion_cycle = None
        self.presented_cycle = None
        self.keys_at_completion = None
        self.completion = None
        self.expected_status = None
        self.errors = []
        self.done = done


class Scoreboard:
    """Checks results and completions against the model.

    model is a UaruModel, latency the L to hold keys to (None skips the latency check).
    errors collects one line per failed check. make_event builds the event that a
    CommandRecord sets when its completion arrives.
    """

    def __init__(self, model, latency, log, make_event, max_errors=25):
        self.model = model
        self.latency = latency
        self.log = log
        self.make_event = make_event
        self.max_errors = max_errors
        self.errors = []
        self.sent_keys = deque()  # KeyRecords queued but not yet accepted
        self.in_flight = deque()  # accepted, result not yet seen
        self.unchecked = deque()  # result seen, waiting for the commit log
        self.records = []  # every accepted key, when keep_records is set
        self.keep_records = True
        self.keys_accepted = 0
        self.results_seen = 0
        self.results_checked = 0
        self.latency_checked = 0
        self.latency_stalled = 0
        self.stall_cycles = []
        self.commands = deque()  # queued, completion not yet seen
        self.completed = []
        self.command_count = 0
        self.beats_pending = deque()  # commands whose last beat is not accepted yet
        self.result_counts = {}
        self.dump = None  # a text file that gets one line per checked result
        self.accept_cycles = array("q")
        self.result_cycles = array("q")
        self.command_cycles = array("q")  # last beat of each command
        self.completion_cycles = array("q")  # last beat of each completion
        self.now = 0
        self.early_commits = 0

    # ERRORS
    def error(self, text):
        self.errors.append(text)
        if len(self.errors) <= self.max_errors:
            self.log.error(text)
        if len(self.errors) == self.max_errors:
            raise AssertionError(f"scoreboard stopped after {self.max_errors} errors, first: {self.errors[0]}")

    # KEYS
    def key_queued(self, key):
        self.sent_keys.append(KeyRecord(key))

    def on_key_accepted(self, cycle):
        if not self.sent_keys:
            self.error(f"cycle {cycle}: a key was accepted that the testbench did not send")
            record = KeyRecord(None)
        else:
            record = self.sent_keys.popleft()
        record.number = self.keys_accepted
        record.accept_cycle = cycle
        self.now = cycle
        self.accept_cycles.append(cycle)
        self.keys_accepted += 1
        self.in_flight.append(record)
        if self.keep_records:
            self.records.append(record)

    def on_stall(self, cycle):
        self.stall_cycles.append(cycle)

    def _stalled_between(self, first, last):
        index = bisect.bisect_left(self.stall_cycles, first)
        return index < len(self.stall_cycles) and self.stall_cycles[index] <= last

    def on_result(self, value, presented_cycle, cycle):
        self.now = cycle
        self.results_seen += 1
        self.result_cycles.append(cycle)
        result = Result.decode(value)
        if not self.in_flight:
            self.error(f"cycle {cycle}: result tag {result.tag} with no key in flight (duplicate or extra)")
            return
        record = self.in_flight.popleft()
        record.result = result
        record.presented_cycle = presented_cycle
        if record.key is None:
            return
        if result.tag != record.key.tag & 0xFFFF:
            self.error(
                f"key {record.number}: result tag {result.tag}, expected {record.key.tag & 0xFFFF} "
                "(lost, duplicated or reordered result)"
            )
        if self.latency is not None:
            record.stalled = self._stalled_between(record.accept_cycle, record.accept_cycle + self.latency - 1)
            if record.stalled:
                self.latency_stalled += 1
            else:
                self.latency_checked += 1
                if record.latency != self.latency:
                    self.error(
                        f"key {record.number}: accepted in cycle {record.accept_cycle}, result valid in cycle "
                        f"{presented_cycle}, latency {record.latency} with no stall, expected {self.latency}"
                    )
        self.unchecked.append(record)
        self.check_ready()

    def outstanding(self):
        """Keys accepted whose result has not been handed over."""
        return self.keys_accepted - self.results_seen

    # COMMANDS
    def command_queued(self, command):
        record = CommandRecord(self.command_count, command, self.make_event())
        self.command_count += 1
        self.commands.append(record)
        self.beats_pending.append(record)
        return record

    def reach(self):
        """Cycles before a command's last beat whose keys may still fall at or above its
        commit point. A bubble already in the pipeline can perform the command's write, but
        the commit point is never below the keys accepted L cycles before the last beat."""
        return self.latency if self.latency is not None else consts.LATENCY

    def keys_before_cycle(self, cycle):
        """Keys accepted before cycle."""
        return bisect.bisect_left(self.accept_cycles, cycle)

    def counts_before_cycle(self, cycle):
        """Keys, results, commands and completions whose transfer, or last beat, was
        accepted before cycle."""
        return tuple(
            bisect.bisect_left(cycles, cycle)
            for cycles in (self.accept_cycles, self.result_cycles, self.command_cycles, self.completion_cycles)
        )

    def on_command_beat(self, cycle, last, keys_before):
        if last:
            self.command_cycles.append(cycle)
        if not self.beats_pending:
            self.error(f"cycle {cycle}: a command beat was accepted that the testbench did not send")
            return
        record = self.beats_pending[0]
        if record.first_beat_cycle is None:
            record.first_beat_cycle = cycle
        self.now = cycle
        if last:
            record.last_beat_cycle = cycle
            record.keys_before = keys_before
            record.commit_floor = self.keys_before_cycle(cycle - self.reach())
            self.beats_pending.popleft()

    def on_completion(self, beats, presented_cycle, cycle, keys_now):
        self.now = cycle
        self.completion_cycles.append(cycle)
        cpl = Completion.decode(beats)
        if not self.commands:
            self.error(f"cycle {cycle}: completion tag {cpl.tag} with no command outstanding")
            return
        record = self.commands.popleft()
        record.completion = cpl
        record.completion_cycle = cycle
        record.presented_cycle = presented_cycle
        record.keys_at_completion = keys_now
        command = record.command
        check = self.model.complete(command, cpl)
        record.expected_status = check.expected_status
        errors = list(check.errors)
        point = self.model.key_index(cpl.commit_point)
        number = self.model.key_number
        if record.last_beat_cycle is None:
            errors.append("completion before the last beat of its command was accepted")
        else:
            bounded = cpl.commit_point != 0 or (cpl.status == ST_OK and command.opcode in WRITING_OPCODES)
            if bounded and point > keys_now:
                errors.append(f"commit point {cpl.commit_point} above {number(keys_now)}, the next key's number at completion")
            if check.writes and point < record.commit_floor:
                errors.append(
                    f"commit point {cpl.commit_point} below {number(record.commit_floor)}, the next key's number "
                    f"{self.reach()} cycles before its last beat"
                )
            if check.writes and point < record.keys_before:
                self.early_commits += 1
            if check.writes and 0 < point <= len(self.accept_cycles) and self.latency is not None:
                # Every key below the commit point must be past its table reads, which end
                # well after stage L - 8, before the completion is sent.
                last_key_cycle = self.accept_cycles[point - 1]
                if presented_cycle < last_key_cycle + self.latency - 8:
                    errors.append(
                        f"completion valid in cycle {presented_cycle}, only {presented_cycle - last_key_cycle} "
                        f"cycles after key {number(point - 1)} below its commit point was accepted"
                    )
        if command.opcode == OP_SYNC and cpl.status == ST_OK and point > keys_now:
            errors.append(f"SYNC commit point {cpl.commit_point} above {number(keys_now)}, the next key's number")
        record.errors = errors
        for text in errors:
            self.error(f"command {record.number} ({command}): {text}")
        self.completed.append(record)
        record.done.set()
        self.check_ready()

    def _checkable_below(self):
        """Keys numbered below this are seen by no command still in flight."""
        if not self.commands:
            return None
        oldest = self.commands[0]
        if oldest.last_beat_cycle is None:
            return self.keys_before_cycle(self.now - self.reach())
        return oldest.commit_floor

    # CHECKS
    def check_ready(self):
        bound = self._checkable_below()
        while self.unchecked:
            record = self.unchecked[0]
            if bound is not None and record.number >= bound:
                return
            self.unchecked.popleft()
            self._check(record)

    def _check(self, record):
        record.checked = True
        self.results_checked += 1
        candidates = self.model.candidates(record.key, record.number)
        result = record.result
        if self.dump is not None:
            want = candidates[0].result
            self.dump.write(
                f"{record.number} {record.key.vrf} {record.key.family} {record.key.dst_addr:#x} "
                f"got {result.status}/{result.source}/{result.match_len}/{result.next_hop} "
                f"want {want.status}/{want.source}/{want.match_len}/{want.next_hop}\n"
            )
        for expectation in candidates:
            if not result.differences(expectation.result, ignore=expectation.ignore):
                status = result.status
                self.result_counts[status] = self.result_counts.get(status, 0) + 1
                self.model.observed(record.number, expectation)
                self._account(record, expectation.result)
                return
        expectation = candidates[0]
        self._account(record, expectation.result)
        fields = result.differences(expectation.result, ignore=expectation.ignore)
        detail = ", ".join(
            f"{name} {getattr(result, name)} expected {getattr(expectation.result, name)}" for name in fields
        )
        key = record.key
        self.error(
            f"key {record.number} (tag {key.tag & 0xFFFF}, vrf {key.vrf}, family {key.family}, "
            f"dst {key.dst_addr:#x}, class {key.ingress_class}): {detail} [{expectation.note}]"
            f"{self._commits_near(record.number)}"
        )

    def _account(self, record, expected):
        """Counter accounting of the key in key order, from the model's result."""
        self.model.account(record.number, expected, record.key.pkt_len & 0xFFFF)
        self._counter_errors()

    def _counter_errors(self):
        while self.model.counter_errors:
            self.error(self.model.counter_errors.pop(0))

    def _commits_near(self, number):
        """The commits just before and after key number, for failure messages."""
        log = self.model.commit_log
        index = bisect.bisect_right([entry.commit_point for entry in log], number)
        parts = []
        if index > 0:
            entry = log[index - 1]
            parts.append(f"last commit seen: command {entry.number} {entry.description} at {entry.commit_point}")
        if index < len(log):
            entry = log[index]
            parts.append(f"next commit: command {entry.number} {entry.description} at {entry.commit_point}")
        return (" (" + "; ".join(parts) + ")") if parts else ""

    def final_check(self):
        """End-of-test checks: every key has its result and every result was checked."""
        if self.sent_keys:
            self.error(f"{len(self.sent_keys)} keys were sent but never accepted")
        if self.in_flight:
            self.error(f"{len(self.in_flight)} accepted keys have no result (first is key {self.in_flight[0].number})")
        if self.commands:
            self.error(f"{len(self.commands)} commands have no completion (first: {self.commands[0].command})")
        self.check_ready()
        if self.unchecked:
            self.error(f"{len(self.unchecked)} results could not be checked")
        elif not self.in_flight:
            self.model.settle_counters(self.keys_accepted)
            self._counter_errors()
            for event in self.model.counter_events:
                self.error(f"{event.description}: commit point {event.commit_point} above the {self.keys_accepted} keys accepted")
        return not self.errors

    def summary(self):
        statuses = ", ".join(
            f"{name} {self.result_counts.get(code, 0)}"
            for code, name in (
                (consts.RES_FORWARD, "FORWARD"),
                (consts.RES_NO_ROUTE, "NO_ROUTE"),
                (consts.RES_DENY, "DENY"),
                (consts.RES_LOOKUP_ERROR, "LOOKUP_ERROR"),
                (consts.RES_BYPASS, "BYPASS"),
            )
        )
        return (
            f"{self.keys_accepted} keys, {self.results_checked} results checked ({statuses}), "
            f"latency held exact for {self.latency_checked} keys ({self.latency_stalled} saw a stall), "
            f"{len(self.completed)} commands completed ({self.early_commits} with a commit point below the keys "
            f"accepted when they arrived), {len(self.errors)} errors"
        )

    def command_times(self):
        """Per opcode name: list of service clocks, from the later of the command's last beat
        and the previous completion to the cycle its own completion became valid."""
        times = {}
        previous = None
        for record in self.completed:
            start = record.last_beat_cycle
            if previous is not None and previous > start:
                start = previous
            end = record.presented_cycle
            times.setdefault(OPCODE_NAMES.get(record.command.opcode, "?"), []).append(end - start)
            previous = end
        return times
