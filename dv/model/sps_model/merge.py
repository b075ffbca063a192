# =============================================================================
# merge.py : sequence extension, window decisions, resync and slot claims
# =============================================================================

from dataclasses import dataclass, field

from .fixed import serial_lt, serial_max, signed, wrap

ACCEPT = "accept"
DUPLICATE = "duplicate"
OVERRUN = "overrun"
LATE = "late"
TOO_FAR = "too_far"
STALE = "stale"
MISS = "miss"
DISABLED = "disabled"
CANDIDATE = "candidate"


@dataclass
class Run:
    ssrc: int
    last: int
    count: int


@dataclass
class FlowMerge:
    enabled: bool = False
    started: bool = False
    ssrc: int = 0
    offset: int = 0
    prev_valid: bool = False
    prev_ssrc: int = 0
    prev_offset: int = 0
    high: int = 0
    base: int = 0
    resync_point: int = 0
    resync_time: int = 0
    leg_high: list = field(default_factory=lambda: [None, None])
    runs: list = field(default_factory=lambda: [None, None])
    last_in_window: list = field(default_factory=lambda: [None, None])


@dataclass
class Decision:
    kind: str
    flow: int = None
    leg: int = 0
    ext: int = 0
    slot: int = 0
    start: bool = False
    resync: bool = False
    lost: int = 0
    out_of_order: bool = False

    @property
    def accepted(self):
        return self.kind == ACCEPT


class Merge:
    """Merge stage and slot manager of the whole block, one event at a time."""

    def __init__(self, config, params, flows=512, slots=16384):
        self.config = config
        self.params = params
        self.flows = [FlowMerge() for _ in range(flows)]
        self.claimed = [None] * slots
        self.claimed_count = [0] * flows

    # =========================================================================
    # Commands and releases
    # =========================================================================

    def enable(self, flow):
        self.flows[flow] = FlowMerge(enabled=True)

    def disable(self, flow):
        self.flows[flow].enabled = False

    def free(self, flow, ext, slot, advance):
        """Return one slot; only the egress FREE of a read packet sets advance."""
        state = self.flows[flow]
        if advance:
            state.base = serial_max(state.base, wrap(ext + 1, 32))
        return self._unclaim(flow, slot)

    def free_word(self, flow, word, mask):
        """Return the slots of one 64-slot word under mask; B is unchanged."""
        return sum(self._unclaim(flow, word * 64 + bit) for bit in range(64) if mask >> bit & 1)

    def _unclaim(self, flow, slot):
        if self.claimed[slot] is None:
            return 0
        self.claimed[slot] = None
        self.claimed_count[flow] -= 1
        return 1

    # =========================================================================
    # Packets
    # =========================================================================

    def slot_of(self, flow, ext):
        params = self.params[flow]
        return params.ring_base + (ext & (params.ring_size - 1))

    def packet(self, flow, leg, seq, ssrc, arrival):
        """Decide one looked-up packet; flow is None on a lookup miss."""
        if flow is None:
            return Decision(MISS, leg=leg)
        state = self.flows[flow]
        if not state.enabled:
            return Decision(DISABLED, flow, leg)

        # Row 3: START
        if not state.started:
            ext = wrap(signed(seq, 16), 32)
            state.started = True
            state.ssrc = ssrc
            state.offset = 0
            state.high = ext
            state.base = ext
            decision = self._slot(flow, state, leg, ext)
            decision.start = True
            self._leg_order(state, leg, decision)
            return decision

        ring = self.params[flow].ring_size
        ext = self.extend(state, seq)

        # Row 4: stale source
        if self._stale(state, seq, ssrc, arrival, ring):
            return Decision(STALE, flow, leg, ext)

        # Rows 5 to 7: candidates, late and too far
        if ssrc != state.ssrc:
            return self._candidate(flow, state, leg, seq, ssrc, arrival, ext, CANDIDATE, False)
        if serial_lt(ext, state.base):
            if wrap(state.base - ext, 32) >= ring:
                return self._candidate(flow, state, leg, seq, ssrc, arrival, ext, LATE, True)
            decision = Decision(LATE, flow, leg, ext)
            self._leg_order(state, leg, decision)
            return decision
        if wrap(ext - state.base, 32) >= ring:
            if wrap(ext - state.high, 32) < ring:
                return Decision(TOO_FAR, flow, leg, ext)
            return self._candidate(flow, state, leg, seq, ssrc, arrival, ext, TOO_FAR, False)

        # Row 8: in window
        return self._in_window(flow, state, leg, ext, arrival)

    def run_length(self, flow):
        return min(self.config.effective_k, self.params[flow].ring_size)

    @staticmethod
    def extend(state, seq):
        return wrap(state.high + signed(wrap(seq + state.offset - state.high, 16), 16), 32)

    def _stale(self, state, seq, ssrc, arrival, ring):
        if not state.prev_valid or arrival - state.resync_time >= self.config.stale_window:
            return False
        if state.prev_ssrc != state.ssrc:
            return ssrc == state.prev_ssrc
        below = wrap(state.resync_point - seq - state.prev_offset, 16)
        return 1 <= below <= ring

    def _candidate(self, flow, state, leg, seq, ssrc, arrival, ext, reason, late):
        k = self.run_length(flow)
        run = state.runs[leg]
        if run is not None and run.ssrc == ssrc and run.last == wrap(seq - 1, 16):
            run.last = seq
            run.count = min(run.count + 1, k)
        elif run is not None and run.ssrc == ssrc and run.last == seq:
            return self._dropped(state, leg, Decision(reason, flow, leg, ext), late)
        else:
            run = Run(ssrc, seq, 1)
            state.runs[leg] = run
        if run.count < k:
            return self._dropped(state, leg, Decision(reason, flow, leg, ext), late)
        if late and ssrc == state.ssrc:
            other = state.last_in_window[1 - leg]
            if other is not None and arrival - other < self.config.leg_holdoff:
                return self._dropped(state, leg, Decision(reason, flow, leg, ext), late)

        # Resync: this packet maps to H + K
        state.prev_valid = True
        state.prev_ssrc = state.ssrc
        state.prev_offset = state.offset
        state.resync_point = wrap(state.high + 1, 32)
        state.resync_time = arrival
        state.ssrc = ssrc
        state.offset = wrap(state.high + k - seq, 16)
        state.runs = [None, None]
        state.leg_high = [None, None]
        ext = wrap(state.high + k, 32)

        # Beyond the window: an empty flow restarts at the packet, flagged
        # START so that the playout moves P with B
        restart = False
        if wrap(ext - state.base, 32) >= self.params[flow].ring_size:
            if self.holds_slot(flow):
                return Decision(TOO_FAR, flow, leg, ext, resync=True)
            restart = True
            state.base = ext
            state.high = ext
        decision = self._in_window(flow, state, leg, ext, arrival)
        decision.start = restart
        decision.resync = True
        return decision

    def holds_slot(self, flow):
        """A slot is claimed from acceptance until its FREE. Claims and FREEs
        take effect here at once, so none is ever on its way to the slots."""
        return self.claimed_count[flow] != 0

    def _dropped(self, state, leg, decision, late):
        if late:
            self._leg_order(state, leg, decision)
        return decision

    def _in_window(self, flow, state, leg, ext, arrival):
        state.high = serial_max(state.high, ext)
        state.last_in_window[leg] = arrival
        state.runs[leg] = None
        decision = self._slot(flow, state, leg, ext)
        self._leg_order(state, leg, decision)
        return decision

    @staticmethod
    def _leg_order(state, leg, decision):
        high = state.leg_high[leg]
        if high is None:
            state.leg_high[leg] = decision.ext
        elif serial_lt(high, decision.ext):
            decision.lost = min(wrap(decision.ext - high, 32) - 1, 65535)
            state.leg_high[leg] = decision.ext
        else:
            decision.out_of_order = True

    def _slot(self, flow, state, leg, ext):
        ring_log = self.params[flow].ring_log
        slot = self.slot_of(flow, ext)
        lap = ext >> ring_log & 1
        claim = self.claimed[slot]
        if claim is None:
            self.claimed[slot] = (flow, ext, lap)
            self.claimed_count[flow] += 1
            kind = ACCEPT
        elif claim[2] == lap:
            kind = DUPLICATE
        else:
            kind = OVERRUN
        return Decision(kind, flow, leg, ext, slot)
