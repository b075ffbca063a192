# =============================================================================
# merge_model.py : block model's merge behind the unit's event interface
# =============================================================================

import sys
from pathlib import Path

MODEL = Path(__file__).resolve().parents[2] / "model"
if str(MODEL) not in sys.path:
    sys.path.insert(0, str(MODEL))

from sps_model import merge as shared  # noqa: E402
from sps_model.params import FlowParams, GlobalConfig  # noqa: E402

from merge_ref import (DEC_ACCEPT, DEC_COMMAND, DEC_DROP, CMD_DISABLE, CMD_ENABLE, HELD_SPAN,  # noqa: E402
                       Count, Decision)

WORD_BITS = 64

# Counter flag of each model decision, beyond FLC_RECEIVED
COUNT_OF = {
    shared.ACCEPT: "accepted",
    shared.DUPLICATE: "duplicate",
    shared.OVERRUN: "overrun",
    shared.LATE: "late",
    shared.TOO_FAR: "too_far",
    shared.STALE: "stale",
    shared.CANDIDATE: None,
}

# Decisions that reach the slot manager as a claim
CLAIMS = (shared.ACCEPT, shared.DUPLICATE, shared.OVERRUN)


class PipelinedMerge(shared.Merge):
    """The block model applies claims and FREEs at once. In the unit a claim
    or FREE reaches the claimed count HELD_SPAN cycles after its admission,
    and until then it holds its flow for the restart of Section 9.4."""

    def __init__(self, *args):
        super().__init__(*args)
        self.cycle = None
        self.slot_op_cycle = [None] * len(self.flows)

    def slot_op(self, flow):
        self.slot_op_cycle[flow] = self.cycle

    def holds_slot(self, flow):
        last = self.slot_op_cycle[flow]
        in_flight = self.cycle is not None and last is not None and self.cycle - last <= HELD_SPAN
        return super().holds_slot(flow) or in_flight


class SharedMerge:
    """Expected values from sps_model.merge, one admitted event at a time,
    in the records that the scoreboard compares with the unit's ports."""

    def __init__(self, resync_k=2, stale_window=10_000_000, leg_holdoff=1_000_000, flows=512,
                 slots=16384):
        self.config = GlobalConfig(resync_k=resync_k, stale_window=stale_window,
                                   leg_holdoff=leg_holdoff)
        # Rings start cleared, as the unit's initialization leaves them
        self.params = [FlowParams(ring_base=0, ring_log=0) for _ in range(flows)]
        self.merge = PipelinedMerge(self.config, self.params, flows, slots)

    # =========================================================================
    # Configuration
    # =========================================================================

    @property
    def resync_k(self):
        return self.config.resync_k

    @resync_k.setter
    def resync_k(self, value):
        self.config.resync_k = value

    @property
    def stale_window(self):
        return self.config.stale_window

    @stale_window.setter
    def stale_window(self, value):
        self.config.stale_window = value

    @property
    def leg_holdoff(self):
        return self.config.leg_holdoff

    @leg_holdoff.setter
    def leg_holdoff(self, value):
        self.config.leg_holdoff = value

    def set_ring(self, flow, ring_base, ring_log):
        self.params[flow] = FlowParams(ring_base=ring_base, ring_log=ring_log)

    def slot_of(self, flow, ext):
        return self.merge.slot_of(flow, ext)

    @property
    def claimed_count(self):
        return self.merge.claimed_count

    # =========================================================================
    # Events
    # =========================================================================

    def command(self, flow, cmd):
        if cmd == CMD_ENABLE:
            self.merge.enable(flow)
        elif cmd == CMD_DISABLE:
            self.merge.disable(flow)
        return Decision(DEC_COMMAND, flow, cmd=cmd)

    def free(self, flow, ext, slot, advance, word=False, mask=0, cycle=None):
        self.merge.cycle = cycle
        self.merge.slot_op(flow)
        if word:
            self.merge.free_word(flow, slot // WORD_BITS, mask)
        else:
            self.merge.free(flow, ext, slot, advance)

    def packet(self, pkt, now, cycle=None):
        self.merge.cycle = cycle
        decided = self.merge.packet(pkt.flow if pkt.hit else None, pkt.leg, pkt.seq, pkt.ssrc, now)
        if decided.kind in CLAIMS:
            self.merge.slot_op(pkt.flow)
        dec = Decision(DEC_DROP, pkt.flow, pkt.leg, buf_ptr=pkt.buf_ptr, length=pkt.length,
                       timestamp=pkt.timestamp, arrival=pkt.arrival, ext=decided.ext)
        cnt = Count(pkt.flow, pkt.leg)
        if decided.kind == shared.MISS:
            return dec, cnt
        if decided.kind == shared.DISABLED:
            cnt.disabled = True
            return dec, cnt

        cnt.received = True
        flag = COUNT_OF[decided.kind]
        if flag is not None:
            setattr(cnt, flag, True)
        cnt.resync = decided.resync
        cnt.lost = decided.lost
        cnt.out_of_order = decided.out_of_order
        if decided.accepted:
            dec.kind = DEC_ACCEPT
            dec.slot = decided.slot
            dec.start = decided.start
            dec.resync = decided.resync
        return dec, cnt
