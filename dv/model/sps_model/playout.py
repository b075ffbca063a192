# =============================================================================
# playout.py : RTP time map, play pointer, gap skipping and release
# =============================================================================

from dataclasses import dataclass, field

from .fixed import TICK_FRAC, ceil_shift, serial_lt, signed, wrap
from .params import REG_PLACES

JUMP_LIMIT = 1 << 24
ADVANCE_LIMIT = 1 << 20


# =============================================================================
# Time map
# =============================================================================

@dataclass
class TimeMap:
    anchored: bool = False
    anchor_ts: int = 0
    anchor_time: int = 0
    jumps: int = 0

    def anchor(self, timestamp, arrival):
        self.anchored = True
        self.anchor_ts = timestamp
        self.anchor_time = arrival << TICK_FRAC

    def map(self, timestamp, arrival, tick, map_limit, reanchor=False):
        """Mapped time of a packet in 40-fraction-bit ns; re-anchors as needed."""
        if reanchor or not self.anchored:
            self.anchor(timestamp, arrival)
            return self.anchor_time
        delta = signed(timestamp - self.anchor_ts, 32)
        if abs(delta) >= JUMP_LIMIT:
            self.anchor(timestamp, arrival)
            self.jumps += 1
            return self.anchor_time
        mapped = self.anchor_time + delta * tick
        if abs(mapped - (arrival << TICK_FRAC)) > map_limit << TICK_FRAC:
            self.anchor(timestamp, arrival)
            self.jumps += 1
            return self.anchor_time
        if abs(delta) >= ADVANCE_LIMIT:
            self.anchor_ts = wrap(timestamp, 32)
            self.anchor_time = mapped
        return mapped


def deadline(mapped, delay):
    return ceil_shift(mapped, TICK_FRAC) + delay


# =============================================================================
# Release engine
# =============================================================================

@dataclass
class Stored:
    ext: int
    slot: int
    length: int
    deadline: int
    tag: object = None


@dataclass
class FlowPlay:
    enabled: bool = False
    pointer: int = None
    credits: int = 0
    present: dict = field(default_factory=dict)
    timemap: TimeMap = field(default_factory=TimeMap)
    timer: int = None


@dataclass
class Release:
    flow: int
    ext: int
    slot: int
    length: int
    time: int
    skipped: int
    tag: object = None


class Playout:
    def __init__(self, config, params, counters, flows=512):
        self.config = config
        self.params = params
        self.counters = counters
        self.flows = [FlowPlay() for _ in range(flows)]
        self.frees = []
        self.releases = []
        self.last_deadline = None

    def enable(self, flow):
        self.flows[flow] = FlowPlay(enabled=True, credits=REG_PLACES)

    def disable(self, flow, now):
        from .counters import Flow
        state = self.flows[flow]
        state.enabled = False
        flushed = sorted(state.present.values(), key=lambda item: item.ext)
        for item in flushed:
            self.frees.append((flow, item.ext, item.slot, False, "flush"))
        if flushed:
            self.counters.flow(Flow.FLUSHED, flow, len(flushed))
        state.present.clear()
        state.timer = None
        return flushed

    def written(self, flow, ext, slot, length, timestamp, arrival, start, resync, error, now, tag=None):
        from .counters import Flow
        state = self.flows[flow]
        params = self.params[flow]

        # Time map of every packet without the error flag, discarded ones included
        mapped = None
        self.last_deadline = None
        if not error:
            jumps = state.timemap.jumps
            mapped = state.timemap.map(timestamp, arrival, params.tick, self.config.map_limit,
                                       reanchor=start or resync)
            if state.timemap.jumps != jumps:
                self.counters.flow(Flow.TS_JUMP, flow)
            self.last_deadline = deadline(mapped, params.delay)

        # Discards
        if not state.enabled:
            self.frees.append((flow, ext, slot, False, "disabled"))
            self.counters.flow(Flow.DISCARDED, flow)
            return None
        if start:
            state.pointer = ext
        if state.pointer is not None and serial_lt(ext, state.pointer):
            self.frees.append((flow, ext, slot, False, "late"))
            self.counters.flow(Flow.DISCARDED, flow)
            return None
        if error:
            self.frees.append((flow, ext, slot, False, "error"))
            self.counters.flow(Flow.DISCARDED, flow)
            return None

        item = Stored(ext, slot, length, self.last_deadline, tag)
        state.present[ext] = item
        self.evaluate(flow, now)
        return item

    def credit_return(self, flow, now):
        state = self.flows[flow]
        assert state.credits < REG_PLACES, f"flow {flow}: credit returned with all credits held"
        state.credits += 1
        self.evaluate(flow, now)

    def first_present(self, state, ring):
        if state.pointer is None or not state.present:
            return None
        candidates = [ext for ext in state.present
                      if not serial_lt(ext, state.pointer) and wrap(ext - state.pointer, 32) < ring]
        if not candidates:
            return None
        return min(candidates, key=lambda ext: wrap(ext - state.pointer, 32))

    def evaluate(self, flow, now):
        """Release while a credit is held and the first present packet is due."""
        released = None
        while True:
            release = self._evaluate_once(flow, now)
            if release is None:
                return released
            released = release

    def _evaluate_once(self, flow, now):
        from .counters import Flow
        state = self.flows[flow]
        if not state.enabled:
            return None
        ring = self.params[flow].ring_size
        first = self.first_present(state, ring)
        if first is None:
            state.timer = None
            return None
        item = state.present[first]
        if now < item.deadline:
            state.timer = item.deadline
            return None
        if not state.credits:
            state.timer = None
            return None
        skipped = wrap(first - state.pointer, 32)
        if skipped:
            self.counters.flow(Flow.SKIPPED, flow, skipped)
        del state.present[first]
        state.pointer = wrap(first + 1, 32)
        state.credits -= 1
        state.timer = None
        release = Release(flow, first, item.slot, item.length, now, skipped, item.tag)
        self.releases.append(release)
        return release

    def next_timer(self):
        timers = [(state.timer, flow) for flow, state in enumerate(self.flows) if state.timer is not None]
        return min(timers) if timers else None
