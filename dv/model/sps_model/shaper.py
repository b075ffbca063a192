# =============================================================================
# shaper.py : GCRA regulator, two-class EDD scheduler and port pacer
# =============================================================================

from collections import deque
from dataclasses import dataclass, field

from .fixed import RATE_FRAC, ceil_shift
from .params import LAMBDA_NS, PACER_SLACK_NS, REG_PLACES

ONE = 1 << RATE_FRAC
BYPASS_REGISTERS = 2


@dataclass
class ShaperTiming:
    """Cycle constants of the shaper, counted from the cycle of the cause."""

    lam: int = LAMBDA_NS          # time subtracted from G, in time units
    release_to_check: int = 0     # RELEASE accepted to first eligibility test
    timer_to_entry: int = 0       # now reaches the eligible time to entry
    entry_to_visible: int = 1     # entry to the first cycle it is compared
    extract_interval: int = 1     # cycles between extractions
    depart_to_entry: int = 0      # departure to the next entry of the same flow
    tie: str = "entry"            # order of equal keys: entry or flow
    bypass: int = BYPASS_REGISTERS  # registers beside the EDD queue

    @classmethod
    def slotted(cls):
        return cls(lam=1, bypass=0)


@dataclass
class FlowShaping:
    class_two: int = 0
    rate_x: int = 0
    rate_t: int = 0
    tau: int = 0
    delta: int = 0                # whole ns


@dataclass
class Packet:
    flow: int
    length: int
    release: int
    tag: object = None
    ext_seq: int = 0
    slot: int = 0


@dataclass
class Departure:
    flow: int
    packet: Packet
    adt: int
    entry: int
    due: int
    overdue: bool
    cycle: int = 0
    class_two: int = 0
    stamp: int = 0
    register: int = None

    @property
    def idd(self):
        return self.due - self.entry


@dataclass(eq=False)
class _Scheduled:
    key: tuple
    visible: int
    flow: int
    packet: Packet
    entry: int
    due: int
    register: int = None
    hold: int = None
    after: tuple = None


@dataclass
class _FlowState:
    params: FlowShaping = field(default_factory=FlowShaping)
    enabled: bool = False
    first: bool = True
    tdt: int = 0
    g: int = 0
    buffered: deque = field(default_factory=deque)
    check_cycle: int = 0
    in_edd: bool = False
    waiting: bool = False
    fire_cycle: int = None


class Shaper:
    """Cycle-stepped shaper; with zero latencies it is the event model.

    Times are integers in the unit of the caller (ns for the block, slots for
    the reference setup). Lengths are transmit frame bytes.

    A packet takes a free bypass register, or the EDD queue when none is
    free. Queue packets are compared from lam after their entry. A register
    packet is compared from entry_to_visible after its entry, once now
    reaches G + lam and once the last queue packet that entered before it is
    compared. Until then it holds back no other packet. The root held in its
    first cycle, the hidden root after a pop and the root guard of a register
    entry are left to the cycle model.
    """

    def __init__(self, flows=512, timing=None, port_rate=0, port_overhead=0, places=REG_PLACES):
        self.timing = timing or ShaperTiming()
        self.places = places
        self.flows = [_FlowState() for _ in range(flows)]
        self.port_rate = port_rate
        self.port_overhead = port_overhead
        self.pacer_next = 0
        self.edd = []
        self.bypass = [None] * self.timing.bypass
        self.last_queue = None
        self.stamp = 0
        self.last_extract = None
        self.time = 0
        self.departures = []
        self.discarded = []
        self.pending = set()
        self.entered = []

    # =========================================================================
    # Configuration and commands
    # =========================================================================

    def configure(self, flow, shaping):
        self.flows[flow].params = shaping

    def configure_from(self, flow, params):
        self.configure(flow, FlowShaping(params.class_two, params.rate_x, params.rate_t,
                                         params.tau, params.delta()))

    def enable(self, flow):
        state = self.flows[flow]
        state.enabled = True
        state.first = True
        state.g = 0
        state.tdt = 0

    def disable(self, flow):
        """Discard the flow's regulator buffer; return its packets, older first."""
        state = self.flows[flow]
        state.enabled = False
        dropped = list(state.buffered)
        state.buffered.clear()
        state.waiting = False
        state.fire_cycle = None
        self.pending.discard(flow)
        self.discarded.extend(dropped)
        return dropped

    def holding(self, flow):
        state = self.flows[flow]
        return bool(state.buffered) or state.in_edd

    def room(self, flow):
        return len(self.flows[flow].buffered) < self.places

    # =========================================================================
    # Stepping
    # =========================================================================

    def release(self, packet, cycle):
        state = self.flows[packet.flow]
        assert len(state.buffered) < self.places, f"regulator buffer of flow {packet.flow} is full"
        state.buffered.append(packet)
        self.pending.add(packet.flow)
        if len(state.buffered) == 1:
            state.waiting = False
            state.fire_cycle = None
            state.check_cycle = max(state.check_cycle, cycle + self.timing.release_to_check)

    def _enter(self, flow, state, now, cycle):
        packet = state.buffered.popleft()
        params = state.params
        entry = now
        first = state.first
        if state.first:
            state.tdt = entry << RATE_FRAC
            state.first = False
            due = entry + params.delta
        else:
            due = max(ceil_shift(state.tdt, RATE_FRAC), entry + params.delta)
        order = self.stamp if self.timing.tie == "entry" else flow
        self.stamp += 1
        key = (params.class_two, due, order)
        visible = cycle + self.timing.entry_to_visible
        item = _Scheduled(key, visible, flow, packet, entry, due)
        register = next((index for index, held in enumerate(self.bypass) if held is None), None)
        if register is None:
            self.edd.append(item)
            self.last_queue = (visible, entry + self.timing.lam)
        else:
            item.register = register
            item.hold = None if first else state.g + self.timing.lam
            item.after = self.last_queue
            self.bypass[register] = item
        state.in_edd = True
        self.entered.append(flow)

    def _eligible(self, state, now, cycle):
        if not state.buffered or state.in_edd or cycle < state.check_cycle:
            return False
        eligible = max(state.buffered[0].release, state.g)
        if now < eligible:
            state.waiting = True
            return False
        if state.waiting and self.timing.timer_to_entry:
            if state.fire_cycle is None:
                state.fire_cycle = cycle + self.timing.timer_to_entry
            if cycle < state.fire_cycle:
                return False
        state.waiting = False
        state.fire_cycle = None
        return True

    def step(self, now, cycle, depart_ready=True):
        """Advance one cycle at time now; return the departure, if any."""
        departure = None
        self.time = now
        interval_ok = (self.last_extract is None
                       or cycle - self.last_extract >= self.timing.extract_interval)
        if depart_ready and interval_ok and (now << RATE_FRAC) >= self.pacer_next:
            departure = self._extract(now, cycle)

        self.step_entries(now, cycle)
        return departure

    def step_entries(self, now, cycle):
        for flow in sorted(self.pending):
            state = self.flows[flow]
            if self._eligible(state, now, cycle):
                self._enter(flow, state, now, cycle)
                if not state.buffered:
                    self.pending.discard(flow)

    def next_extract_time(self):
        """Earliest time of a possible extraction in the event mode, cycles counted in time."""
        registers = [item for item in self.bypass if item is not None]
        if not self.edd and not registers:
            return None
        start = max(self.time, -(-self.pacer_next >> RATE_FRAC))
        if self.last_extract is not None:
            start = max(start, self.last_extract + self.timing.extract_interval)
        times = set()
        for item in self.edd:
            times.update((item.visible, item.entry + self.timing.lam))
        for item in registers:
            times.add(item.visible)
            if item.hold is not None:
                times.add(item.hold)
            if item.after is not None:
                times.update(item.after)
        for time in sorted({start} | {time for time in times if time > start}):
            if self._first(time, time) is not None:
                return time
        return None

    def next_event_time(self):
        """Earliest time at which a buffered packet can become eligible."""
        times = [max(self.flows[flow].buffered[0].release, self.flows[flow].g)
                 for flow in self.pending if not self.flows[flow].in_edd]
        return min(times) if times else None

    def _compared(self, item, now, cycle):
        return item.visible <= cycle and item.entry + self.timing.lam <= now

    def _candidate(self, item, now, cycle):
        if item.visible > cycle:
            return False
        if item.hold is not None and now < item.hold:
            return False
        if item.after is not None:
            visible, time = item.after
            return visible <= cycle and time <= now
        return True

    def _first(self, now, cycle):
        """The first candidate, or None when there is none."""
        candidates = [item for item in self.edd if self._compared(item, now, cycle)]
        candidates += [item for item in self.bypass
                       if item is not None and self._candidate(item, now, cycle)]
        return min(candidates, key=lambda item: item.key) if candidates else None

    def _extract(self, now, cycle):
        item = self._first(now, cycle)
        if item is None:
            return None
        if item.register is None:
            self.edd.remove(item)
        else:
            self.bypass[item.register] = None
        flow, packet = item.flow, item.packet
        state = self.flows[flow]
        state.in_edd = False
        params = state.params
        adt = now

        # Departure feedback
        state.tdt = max(adt << RATE_FRAC, state.tdt) + packet.length * params.rate_t
        peak = ceil_shift(packet.length * params.rate_x, RATE_FRAC)
        burst = ceil_shift(state.tdt - (params.tau << RATE_FRAC), RATE_FRAC)
        state.g = max(adt + peak, burst) - self.timing.lam
        state.check_cycle = max(state.check_cycle, cycle + self.timing.depart_to_entry)

        # Port pacer
        port_time = (packet.length + self.port_overhead) * self.port_rate
        self.pacer_next = max(self.pacer_next, max(adt - PACER_SLACK_NS, 0) << RATE_FRAC) + port_time
        self.last_extract = cycle

        departure = Departure(flow, packet, adt, item.entry, item.due, adt > item.due, cycle,
                              item.key[0], item.key[2], item.register)
        self.departures.append(departure)
        return departure


# =============================================================================
# Conformance at departures
# =============================================================================

class GcraChecker:
    """Byte-based virtual scheduling test of one flow's departure times."""

    def __init__(self, rate, tau):
        self.rate = rate
        self.tau = tau
        self.tat = None
        self.last = None
        self.violations = []

    def check(self, time, length):
        time_fx = time << RATE_FRAC
        if self.tat is not None and time_fx < self.tat - (self.tau << RATE_FRAC):
            self.violations.append((time, self.tat))
        base = time_fx if self.tat is None else max(time_fx, self.tat)
        self.tat = base + length * self.rate
        self.last = time
        return not self.violations


def conformance(departures, rate_x, rate_t, tau):
    """Violations of GCRA(X,0) and GCRA(T,tau) in a list of (time, length)."""
    peak = GcraChecker(rate_x, 0)
    sustained = GcraChecker(rate_t, tau)
    for time, length in departures:
        peak.check(time, length)
        sustained.check(time, length)
    return peak.violations, sustained.violations
