# =============================================================================
# playout_ref.py : play pointer, discard, release and flush rules
# =============================================================================

import sys
from dataclasses import dataclass, field
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent.parent / "time_map"))

from time_map_ref import TimeMapRef  # noqa: E402

SEQ_MOD = 1 << 32
WORD_BITS = 64


def serial_lt(a, b):
    return ((a - b) % SEQ_MOD) >= SEQ_MOD // 2


@dataclass
class Stored:
    seq: int
    slot: int
    length: int
    deadline: int
    written: int


@dataclass
class FlowRef:
    ring_base: int = 0
    ring_log: int = 2
    tick: int = 0
    delay: int = 0
    enabled: bool = False
    started: bool = False
    pointer: int = 0
    credit: bool = False
    credit_time: int = 0
    present: dict = field(default_factory=dict)

    @property
    def size(self):
        return 1 << self.ring_log

    def slot(self, seq):
        return self.ring_base + seq % self.size


class PlayoutRef:
    """Playout rules without timing. Every packet without the error flag
    passes the time map, also one that is then discarded."""

    def __init__(self, map_limit):
        self.map_limit = map_limit
        self.timemap = TimeMapRef()
        self.flows = {}
        self.counts = {}

    def flow(self, flow):
        return self.flows.setdefault(flow, FlowRef())

    def count(self, flow, name, amount=1):
        key = (flow, name)
        self.counts[key] = self.counts.get(key, 0) + amount

    def params(self, flow, ring_base, ring_log, tick, delay):
        state = self.flow(flow)
        state.ring_base, state.ring_log, state.tick, state.delay = ring_base, ring_log, tick, delay

    def enable(self, flow, now):
        state = self.flow(flow)
        state.enabled, state.started, state.credit = True, False, True
        state.credit_time = now
        state.present = {}
        self.timemap.clear(flow)

    def disable(self, flow):
        """Word releases in word order, as (first slot of the word, mask)."""
        state = self.flow(flow)
        state.enabled = False
        words = {}
        for item in state.present.values():
            words[item.slot // WORD_BITS] = words.get(item.slot // WORD_BITS, 0) | (1 << (item.slot % WORD_BITS))
        state.present = {}
        frees = [(word * WORD_BITS, mask) for word, mask in sorted(words.items())]
        flushed = sum(bin(mask).count("1") for _, mask in frees)
        if flushed:
            self.count(flow, "flushed", flushed)
        return frees

    def written(self, flow, seq, length, ts, arrival, start=False, resync=False, error=False, now=0):
        """Returns ("store", deadline) or ("free", advance).

        Only the egress sets the advance flag (doc/interface.rst, Section 9.6),
        so every FREE of the playout carries it clear.
        """
        state = self.flow(flow)
        deadline = None
        if not error:
            deadline, jump, _ = self.timemap.map(flow, ts, arrival, state.tick, state.delay,
                                                 self.map_limit, start or resync)
            if jump and state.enabled:
                self.count(flow, "ts_jump")
        below = state.started and not start and serial_lt(seq, state.pointer)
        if state.enabled and (not state.started or start):
            state.started, state.pointer = True, seq
        if not state.enabled or error or below:
            self.count(flow, "discarded")
            return "free", False
        state.present[seq] = Stored(seq, state.slot(seq), length, deadline, now)
        return "store", deadline

    def first_present(self, flow):
        state = self.flow(flow)
        if not state.present:
            return None
        return min(state.present.values(), key=lambda item: (item.seq - state.pointer) % SEQ_MOD)

    def release(self, flow, seq, now):
        """Applies a release seen at the port and returns its expected packet."""
        state = self.flow(flow)
        first = self.first_present(flow)
        assert first is not None, f"flow {flow}: release of {seq} with nothing present"
        assert first.seq == seq, f"flow {flow}: released {seq}, first present is {first.seq}"
        assert state.credit, f"flow {flow}: release of {seq} without the credit"
        assert now >= first.deadline, f"flow {flow}: {seq} released at {now} before its deadline {first.deadline}"
        skipped = (seq - state.pointer) % SEQ_MOD
        if skipped:
            self.count(flow, "skipped", skipped)
        state.pointer = (seq + 1) % SEQ_MOD
        state.credit = False
        del state.present[seq]
        return first

    def credit(self, flow, now):
        state = self.flow(flow)
        assert not state.credit, f"flow {flow}: second credit"
        state.credit = True
        state.credit_time = now

    def due(self, flow, now):
        """The packet the playout owes at time now, if any."""
        state = self.flow(flow)
        first = self.first_present(flow)
        if state.enabled and state.credit and first is not None and first.deadline <= now:
            return first
        return None
