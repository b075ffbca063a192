# =============================================================================
# block.py : event model of the whole engine
# =============================================================================

import heapq
import itertools
from dataclasses import dataclass, field

from .counters import Counters, Flow, FlowLeg, Global, Rx
from .egress import rewrite
from .fixed import RATE_FRAC
from .merge import (ACCEPT, DISABLED, DUPLICATE, LATE, MISS, OVERRUN, STALE,
                    TOO_FAR, Merge)
from .params import NUM_FLOWS, NUM_SLOTS, FlowParams, GlobalConfig
from .parser import lookup_key, parse_frame
from .playout import Playout
from .shaper import Packet, Shaper, ShaperTiming

MERGE_COUNTER = {
    ACCEPT: FlowLeg.ACCEPTED,
    DUPLICATE: FlowLeg.DUPLICATE,
    OVERRUN: FlowLeg.OVERRUN,
    LATE: FlowLeg.LATE,
    TOO_FAR: FlowLeg.TOO_FAR,
    STALE: FlowLeg.STALE,
}


@dataclass
class Latencies:
    """Block latencies of the event model in ns."""

    write: int = 600
    read: int = 600


@dataclass
class Accepted:
    flow: int
    leg: int
    ext: int
    slot: int
    seq: int
    timestamp: int
    arrival: int
    datagram: bytes
    start: bool
    resync: bool
    deadline: int = None


@dataclass
class Sent:
    flow: int
    ext: int
    slot: int
    adt: int
    entry: int
    due: int
    overdue: bool
    frame: bytes
    release: int
    deadline: int
    class_two: int = 0
    stamp: int = 0


class Block:
    def __init__(self, config=None, latencies=None):
        self.config = config or GlobalConfig()
        self.latencies = latencies or Latencies()
        self.params = [FlowParams() for _ in range(NUM_FLOWS)]
        self.counters = Counters()
        self.keys = {}
        self.merge = Merge(self.config, self.params, NUM_FLOWS, NUM_SLOTS)
        self.playout = Playout(self.config, self.params, self.counters, NUM_FLOWS)
        self.shaper = Shaper(NUM_FLOWS, ShaperTiming(), self.config.port_rate,
                             self.config.port_overhead)
        self.enabled = [False] * NUM_FLOWS
        self.decisions = []
        self.accepted = []
        self.sent = []
        self.events = []
        self.sequence = itertools.count()
        self.now = 0
        self.stored = {}
        self.write_error = None
        self.read_error = None
        self.read_failed = []

    # =========================================================================
    # Software
    # =========================================================================

    def set_params(self, flow, params):
        assert not self.enabled[flow]
        self.params[flow] = params
        self.shaper.configure_from(flow, params)

    def add_key(self, leg, dst_ip, dst_port, flow):
        self.keys[lookup_key(leg, dst_ip, dst_port)] = flow

    def remove_key(self, leg, dst_ip, dst_port):
        self.keys.pop(lookup_key(leg, dst_ip, dst_port), None)

    def enable(self, flow, time):
        self._push(time, 0, "enable", flow)

    def disable(self, flow, time):
        self._push(time, 0, "disable", flow)

    # =========================================================================
    # Stimulus
    # =========================================================================

    def frame(self, leg, frame, arrival, end=None, mac_error=False, tag=None):
        """A receive frame whose first beat came at arrival and last beat at end."""
        self._push(arrival if end is None else end, 1, "frame", (leg, bytes(frame), arrival, mac_error, tag))

    def _push(self, time, priority, kind, data):
        heapq.heappush(self.events, (time, priority, next(self.sequence), kind, data))

    # =========================================================================
    # Run
    # =========================================================================

    def run(self, until):
        while True:
            candidates = []
            if self.events:
                candidates.append(self.events[0][0])
            eligible = self.shaper.next_event_time()
            if eligible is not None:
                candidates.append(max(eligible, self.now))
            extract = self.shaper.next_extract_time()
            if extract is not None:
                candidates.append(max(extract, self.now))
            timer = self.playout.next_timer()
            if timer is not None:
                candidates.append(max(timer[0], self.now))
            if not candidates:
                break
            time = min(candidates)
            if time > until:
                break
            self.now = time
            while self.events and self.events[0][0] <= time:
                _, _, _, kind, data = heapq.heappop(self.events)
                getattr(self, "_on_" + kind)(data)
            for flow, state in enumerate(self.playout.flows):
                if state.timer is not None and state.timer <= time:
                    self._evaluate(flow)
            self._shaper_step()
        self.now = max(self.now, until)

    def _shaper_step(self):
        for _ in range(2):
            departure = self.shaper.step(self.now, self.now)
            self._after_entries()
            if departure is None:
                break
            self._depart(departure)

    def _after_entries(self):
        while self.shaper.entered:
            flow = self.shaper.entered.pop(0)
            self.playout.credit_return(flow, self.now)
            self._take_releases()

    # =========================================================================
    # Handlers
    # =========================================================================

    def _on_enable(self, flow):
        self.enabled[flow] = True
        self.merge.enable(flow)
        self.playout.enable(flow)
        self.shaper.enable(flow)

    def _on_disable(self, flow):
        self.enabled[flow] = False
        self.merge.disable(flow)
        self._push(self.now + self.latencies.write, 0, "disable_written", flow)

    def _on_disable_written(self, flow):
        self.playout.disable(flow, self.now)
        self._drain_frees()
        for dropped in self.shaper.disable(flow):
            self.merge.free(flow, dropped.ext_seq, dropped.slot, False)

    def _on_frame(self, data):
        leg, frame, arrival, mac_error, tag = data
        descriptor, reason = parse_frame(frame, leg, arrival, mac_error)
        if descriptor is None:
            self.counters.leg(reason, leg)
            return
        self.counters.leg(Rx.FRAME, leg)
        flow = self.keys.get(descriptor.key)
        decision = self.merge.packet(flow, leg, descriptor.seq, descriptor.ssrc, descriptor.arrival)
        self.decisions.append((descriptor, decision, tag))
        if decision.kind == MISS:
            self.counters.leg(Rx.LOOKUP_MISS, leg)
            return
        if decision.kind == DISABLED:
            self.counters.leg(Rx.DISABLED, leg)
            return
        self.counters.flow_leg(FlowLeg.RECEIVED, flow, leg)
        if decision.kind in MERGE_COUNTER:
            self.counters.flow_leg(MERGE_COUNTER[decision.kind], flow, leg)
        if decision.lost:
            self.counters.flow_leg(FlowLeg.LOST, flow, leg, decision.lost)
        if decision.out_of_order:
            self.counters.flow_leg(FlowLeg.OUT_OF_ORDER, flow, leg)
        if decision.resync:
            self.counters.flow(Flow.RESYNC, flow)
        if decision.kind == ACCEPT:
            accepted = Accepted(flow, leg, decision.ext, decision.slot, descriptor.seq,
                                descriptor.timestamp, descriptor.arrival, descriptor.datagram,
                                decision.start, decision.resync)
            self.accepted.append(accepted)
            self._push(self.now + self.latencies.write, 0, "written", accepted)

    def _on_written(self, accepted):
        error = bool(self.write_error and self.write_error(accepted))
        if error:
            self.counters.glob(Global.WRITE_ERROR)
        self.playout.written(accepted.flow, accepted.ext, accepted.slot, len(accepted.datagram),
                             accepted.timestamp, accepted.arrival, accepted.start, accepted.resync,
                             error, self.now, accepted)
        accepted.deadline = self.playout.last_deadline
        self._drain_frees()
        self._take_releases()

    def _evaluate(self, flow):
        self.playout.evaluate(flow, self.now)
        self._take_releases()

    def _take_releases(self):
        while self.playout.releases:
            release = self.playout.releases.pop(0)
            accepted = release.tag
            length = self.params[release.flow].frame_length(release.length)
            packet = Packet(release.flow, length, release.time, accepted, release.ext, release.slot)
            self.shaper.release(packet, self.now)

    def _drain_frees(self):
        while self.playout.frees:
            flow, ext, slot, advance, _ = self.playout.frees.pop(0)
            self.merge.free(flow, ext, slot, advance)

    def _depart(self, departure):
        packet = departure.packet
        accepted = packet.tag
        if departure.overdue:
            self.counters.flow(Flow.OVERDUE, packet.flow)
        self._push(self.now + self.latencies.read, 0, "read_done", packet)
        if self.read_error and self.read_error(accepted):
            self.counters.glob(Global.READ_ERROR)
            self.read_failed.append(accepted)
            return
        frame = rewrite(accepted.datagram, self.params[packet.flow])
        self.sent.append(Sent(packet.flow, packet.ext_seq, packet.slot, departure.adt,
                              departure.entry, departure.due, departure.overdue, frame,
                              packet.release, accepted.deadline, departure.class_two,
                              departure.stamp))
        self.counters.flow(Flow.TX_PACKETS, packet.flow)
        self.counters.flow(Flow.TX_BYTES, packet.flow, len(frame))

    def _on_read_done(self, packet):
        self.merge.free(packet.flow, packet.ext_seq, packet.slot, True)
