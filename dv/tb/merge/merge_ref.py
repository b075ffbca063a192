# =============================================================================
# merge_ref.py : transaction model of the merge and slot manager
# =============================================================================

from dataclasses import dataclass, field

MASK16 = 0xFFFF
MASK32 = 0xFFFFFFFF

# Decision kinds (sps_pkg::dec_kind_e)
DEC_DROP = 0
DEC_ACCEPT = 1
DEC_COMMAND = 2

# Flow commands (sps_pkg::flow_cmd_e)
CMD_NONE = 0
CMD_ENABLE = 1
CMD_DISABLE = 2

# Cycles after its admission in which a claim or FREE has not yet reached
# the claimed count, as seen by the rules of a later packet
HELD_SPAN = 7


def sext16(value):
    value &= MASK16
    return value - 0x10000 if value & 0x8000 else value


def serial_lt(a, b):
    return ((a - b) & MASK32) >> 31 == 1


def serial_max(a, b):
    return b if serial_lt(a, b) else a


# =============================================================================
# Records
# =============================================================================


@dataclass
class Run:
    ssrc: int
    first: int
    last: int
    count: int
    late: bool


@dataclass
class FlowState:
    enabled: bool = False
    started: bool = False
    ssrc: int = 0
    offset: int = 0
    high: int = 0
    base: int = 0
    prev_valid: bool = False
    prev_ssrc: int = 0
    prev_offset: int = 0
    resync_point: int = 0
    resync_time: int = 0
    runs: list = field(default_factory=lambda: [None, None])
    seen: list = field(default_factory=lambda: [None, None])
    leg_high: list = field(default_factory=lambda: [None, None])


@dataclass
class Decision:
    kind: int
    flow: int
    leg: int = 0
    cmd: int = CMD_NONE
    buf_ptr: int = 0
    length: int = 0
    timestamp: int = 0
    arrival: int = 0
    ext: int = 0
    slot: int = 0
    start: bool = False
    resync: bool = False


@dataclass
class Count:
    flow: int
    leg: int
    received: bool = False
    accepted: bool = False
    duplicate: bool = False
    late: bool = False
    too_far: bool = False
    overrun: bool = False
    stale: bool = False
    out_of_order: bool = False
    lost: int = 0
    resync: bool = False
    disabled: bool = False


@dataclass
class Packet:
    flow: int
    leg: int
    seq: int
    ssrc: int
    hit: bool = True
    timestamp: int = 0
    length: int = 100
    buf_ptr: int = 0
    arrival: int = 0


# =============================================================================
# Model
# =============================================================================


class MergeRef:
    """Merge rules applied one admitted event at a time."""

    def __init__(self, resync_k=2, stale_window=10_000_000, leg_holdoff=1_000_000, flows=512):
        self.resync_k = resync_k
        self.stale_window = stale_window
        self.leg_holdoff = leg_holdoff
        self.flows = [FlowState() for _ in range(flows)]
        self.rings = [(0, 0)] * flows
        self.claimed = {}
        self.claimed_count = [0] * flows
        self.slot_op_cycle = [None] * flows

    def run_length(self, flow):
        return min(max(self.resync_k, 1), self.ring_size(flow))

    def set_ring(self, flow, ring_base, ring_log):
        self.rings[flow] = (ring_base, ring_log)

    def ring_size(self, flow):
        return 1 << self.rings[flow][1]

    def slot_of(self, flow, ext):
        base, log = self.rings[flow]
        return (base + (ext & ((1 << log) - 1))) & 0x3FFF

    # =========================================================================
    # Commands and releases
    # =========================================================================

    def command(self, flow, cmd):
        if cmd == CMD_ENABLE:
            self.flows[flow] = FlowState(enabled=True)
        elif cmd == CMD_DISABLE:
            self.flows[flow].enabled = False
        return Decision(DEC_COMMAND, flow, cmd=cmd)

    def free(self, flow, ext, slot, advance, word=False, mask=0, cycle=None):
        state = self.flows[flow]
        self.slot_op_cycle[flow] = cycle
        if word:
            for bit in range(64):
                if mask >> bit & 1:
                    self._release(flow, (slot & ~63) + bit)
            return
        if advance:
            state.base = serial_max(state.base, (ext + 1) & MASK32)
        self._release(flow, slot)

    def _release(self, flow, slot):
        if slot in self.claimed:
            del self.claimed[slot]
            self.claimed_count[flow] -= 1
            assert self.claimed_count[flow] >= 0

    # =========================================================================
    # Packets
    # =========================================================================

    def held(self, flow, cycle):
        """True while the flow holds a slot or a claim or FREE is on its way."""
        if self.claimed_count[flow]:
            return True
        last = self.slot_op_cycle[flow]
        return cycle is not None and last is not None and cycle - last <= HELD_SPAN

    def packet(self, pkt, now, cycle=None):
        dec = Decision(DEC_DROP, pkt.flow, pkt.leg, buf_ptr=pkt.buf_ptr, length=pkt.length,
                       timestamp=pkt.timestamp, arrival=pkt.arrival)
        cnt = Count(pkt.flow, pkt.leg)
        if not pkt.hit:
            return dec, cnt
        state = self.flows[pkt.flow]
        if not state.enabled:
            cnt.disabled = True
            return dec, cnt
        cnt.received = True
        ring = self.ring_size(pkt.flow)

        if not state.started:
            ext = sext16(pkt.seq) & MASK32
            state.started = True
            state.ssrc = pkt.ssrc
            state.offset = 0
            state.high = ext
            state.base = ext
            self._claim(pkt, state, ext, dec, cnt, now, cycle)
            dec.start = dec.kind == DEC_ACCEPT
            return dec, cnt

        ext = self._extend(state.high, pkt.seq, state.offset)
        dec.ext = ext

        if self._stale(state, pkt, now, ring):
            cnt.stale = True
            return dec, cnt

        if pkt.ssrc != state.ssrc:
            reason, late_run = None, False
        elif serial_lt(ext, state.base):
            late_by = (state.base - ext) & MASK32
            if late_by < ring:
                cnt.late = True
                self._order(pkt, state, ext, cnt)
                return dec, cnt
            reason, late_run = "late", True
        elif not serial_lt(ext, (state.base + ring) & MASK32):
            if serial_lt(ext, (state.high + ring) & MASK32):
                cnt.too_far = True
                return dec, cnt
            reason, late_run = "too_far", False
        else:
            state.runs[pkt.leg] = None
            self._claim(pkt, state, ext, dec, cnt, now, cycle)
            return dec, cnt

        if self._candidate(state, pkt, late_run, now):
            cnt.resync = True
            ext = self._extend(state.high, pkt.seq, state.offset)
            restart = False
            if not serial_lt(ext, (state.base + ring) & MASK32):
                if self.held(pkt.flow, cycle):
                    dec.ext = ext
                    cnt.too_far = True
                    return dec, cnt
                state.base = ext
                state.high = ext
                restart = True
            self._claim(pkt, state, ext, dec, cnt, now, cycle)
            dec.resync = dec.kind == DEC_ACCEPT
            dec.start = restart and dec.kind == DEC_ACCEPT
            assert not restart or dec.start, "a restart finds its slot claimed"
            return dec, cnt
        if reason == "late":
            cnt.late = True
            self._order(pkt, state, ext, cnt)
        elif reason == "too_far":
            cnt.too_far = True
        return dec, cnt

    @staticmethod
    def _extend(high, seq, offset):
        return (high + sext16(seq + offset - high)) & MASK32

    def _stale(self, state, pkt, now, ring):
        if not state.prev_valid or now - state.resync_time >= self.stale_window:
            return False
        if state.prev_ssrc != state.ssrc:
            return pkt.ssrc == state.prev_ssrc
        point = state.resync_point
        mapped = self._extend(point, pkt.seq, state.prev_offset)
        below = (point - mapped) & MASK32
        return 1 <= below <= ring

    def _candidate(self, state, pkt, late, now):
        """Update this leg's run and return True when the flow resyncs."""
        run = state.runs[pkt.leg]
        k = self.run_length(pkt.flow)
        if run is not None and run.ssrc == pkt.ssrc and pkt.seq == (run.last + 1) & MASK16:
            run.last = pkt.seq
            run.late = run.late and late
            if run.count < k:
                run.count += 1
            else:
                run.first = (run.first + 1) & MASK16
        elif run is not None and run.ssrc == pkt.ssrc and pkt.seq == run.last:
            return False
        else:
            run = Run(pkt.ssrc, pkt.seq, pkt.seq, 1, late)
            state.runs[pkt.leg] = run

        if run.count < k:
            return False
        if run.late and pkt.ssrc == state.ssrc:
            other = state.seen[1 - pkt.leg]
            if other is not None and now - other < self.leg_holdoff:
                return False

        state.prev_valid = True
        state.prev_ssrc = state.ssrc
        state.prev_offset = state.offset
        state.ssrc = pkt.ssrc
        state.offset = (state.high + 1 - run.first) & MASK16
        state.resync_point = (state.high + 1) & MASK32
        state.resync_time = now
        state.runs = [None, None]
        state.leg_high = [None, None]
        return True

    @staticmethod
    def _order(pkt, state, ext, cnt):
        high = state.leg_high[pkt.leg]
        if high is None:
            state.leg_high[pkt.leg] = ext
        elif serial_lt(high, ext):
            cnt.lost = min(((ext - high) & MASK32) - 1, 0xFFFF)
            state.leg_high[pkt.leg] = ext
        else:
            cnt.out_of_order = True

    def _claim(self, pkt, state, ext, dec, cnt, now, cycle):
        flow = pkt.flow
        self.slot_op_cycle[flow] = cycle
        state.seen[pkt.leg] = now
        state.high = serial_max(state.high, ext)
        self._order(pkt, state, ext, cnt)

        slot = self.slot_of(flow, ext)
        lap = ext >> self.rings[flow][1] & 1
        dec.ext = ext
        dec.slot = slot
        if slot not in self.claimed:
            self.claimed[slot] = lap
            self.claimed_count[flow] += 1
            assert self.claimed_count[flow] <= self.ring_size(flow)
            dec.kind = DEC_ACCEPT
            cnt.accepted = True
        elif self.claimed[slot] == lap:
            cnt.duplicate = True
        else:
            cnt.overrun = True
