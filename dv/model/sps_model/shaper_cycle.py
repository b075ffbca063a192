# =============================================================================
# shaper_cycle.py : cycle-accurate mode of the shaper
# =============================================================================

from collections import deque
from dataclasses import dataclass, field

from .fixed import RATE_FRAC, ceil_shift, signed
from .params import FlowParams
from .shaper import FlowShaping

# =============================================================================
# Shaper constants
# =============================================================================

LAMBDA_NS            = 20
PACER_SLACK_NS       = 4
EXTRACT_CYCLES       = 4
RELEASE_TO_TEST      = 10
ENTRY_TO_ROOT        = 10
ENTRY_TO_EXTRACTABLE = 11
ENTRY_TO_BYPASS      = 2
POP_TO_ROOT          = 4
BYPASS_REGISTERS     = 2
DEPART_TO_TEST       = 4
DEPART_TO_CREDIT     = 6
ENTRY_TO_CREDIT      = 2
DUE_W                = 48
IDD_W                = 33

# =============================================================================
# Assumed timing
# =============================================================================

# depart_valid_o of an extraction in cycle c is shown in c + EXTRACT_TO_DEPART.
EXTRACT_TO_DEPART = 2

# The overdue count event of an extraction in cycle c is shown in
# c + EXTRACT_TO_COUNT.
EXTRACT_TO_COUNT = 1

# The FREE of a packet discarded by DISABLE is offered from the next cycle.
DISABLE_TO_FREE = 1

CMD_ENABLE = 1
CMD_DISABLE = 2


# =============================================================================
# Records
# =============================================================================

@dataclass
class Release:
    flow: int
    ext_seq: int
    slot: int
    length: int
    release_time: int
    accepted: int = None


@dataclass
class Command:
    flow: int
    cmd: int


@dataclass
class Entry:
    flow: int
    packet: Release
    class_two: int
    due: int
    idd: int
    eligible: int
    earliest: int
    cycle: int
    path: str
    register: int = None
    hold: int = None
    after_queue: int = None

    @property
    def shown(self):
        return self.cycle + ENTRY_TO_ROOT

    @property
    def extractable(self):
        if self.register is None:
            return self.cycle + ENTRY_TO_EXTRACTABLE
        return self.cycle + ENTRY_TO_BYPASS

    @property
    def place(self):
        return "queue" if self.register is None else f"bypass {self.register}"


@dataclass
class Departure:
    flow: int
    ext_seq: int
    slot: int
    length: int
    adt: int
    cycle: int
    extract_cycle: int
    entry: Entry
    overdue: bool
    tdt_reset: bool


@dataclass
class Free:
    flow: int
    ext_seq: int
    slot: int
    word: int = 0
    mask: int = 0
    advance: int = 0


@dataclass
class Inputs:
    now: int
    release: object = None
    depart_ready: int = 1
    free_ready: int = 1
    param: tuple = None
    port_rate: int = 0
    port_overhead: int = 0


@dataclass
class Outputs:
    cycle: int
    depart: Departure = None
    credit: int = None
    free: Free = None
    overdue: int = None
    disable_done: int = None


@dataclass
class TimerWait:
    flow: int
    eligible: int
    failed: int


@dataclass
class _Flow:
    shaping: FlowShaping = field(default_factory=FlowShaping)
    vlan_en: int = 0
    enabled: bool = False
    first: bool = True
    tdt: int = 0
    g: int = 0
    buffered: Release = None
    waiting: str = None
    failed: int = 0
    entry: Entry = None
    extracted: int = None


def earliest_timer(cycle, now, candidates):
    """Enter the waiting flow with the earliest eligible time at once.

    The datasheet leaves the order in which waiting packets of different flows
    enter free (Section 12.3), so any eligible candidate is a valid choice.
    """
    return min(candidates, key=lambda wait: (wait.eligible, wait.flow)).flow


# =============================================================================
# Shaper
# =============================================================================

class ShaperCycle:
    """Shaper stepped once per clock cycle.

    The regulator tests one flow per cycle (Section 12.5). The regulator timer
    has no fixed latency, so a packet whose test finds now below
    max{release time, G} enters when timer_policy picks it. The policy sees
    the eligible flows in each cycle that no departure test takes, and the
    default enters the earliest at once.

    Entry order follows Section 12.3: a packet eligible at the test of its
    RELEASE enters in that test, so such packets enter in the order in which
    their RELEASEs were accepted, whatever their flow numbers, while the order
    of packets that waited is the policy's, which the datasheet leaves free.

    The root is the first in key order of the queue's shown packets, even
    when that packet is not yet extractable, and such a root counts as held.
    A register packet is left out of the comparison until now reaches G +
    lambda and until the last queue entry before it can be extracted. Entries
    of a cycle follow its extraction, so a register freed in cycle e takes an
    entry of cycle e.
    """

    def __init__(self, flows=512, timer_policy=None):
        self.flows = [_Flow() for _ in range(flows)]
        self.timer_policy = timer_policy or earliest_timer
        self.cycle = 0
        self.now = 0
        self.pacer = 0
        self.last_extract = None
        self.last_pop = None
        self.last_root = None
        self.last_queue_entry = None
        self.events = deque()
        self.feedback = {}
        self.edd = {}
        self.bypass = [None] * BYPASS_REGISTERS
        self.credits = {}
        self.departs = {}
        self.overdue = {}
        self.frees = deque()
        self.done = deque()
        self.entries = []
        self.departures = []
        self.stage = {}
        self.buffered = set()
        self.timer = set()
        self.last_release_entry = -1

    # =========================================================================
    # Queries
    # =========================================================================

    def holding(self, flow):
        state = self.flows[flow]
        return state.buffered is not None or state.entry is not None

    def scheduled(self):
        """Packets in the scheduler, in the EDD queue and in the bypass registers."""
        return list(self.edd.values()) + [entry for entry in self.bypass if entry is not None]

    def idle(self):
        return (not self.events and not self.scheduled() and not self.feedback and not self.frees
                and not self.done and not self.buffered and not self.credits
                and not self.departs and not self.overdue)

    def timer_waits(self):
        return [TimerWait(flow, self._eligible_time(self.flows[flow]), self.flows[flow].failed)
                for flow in sorted(self.timer)]

    def frame_length(self, flow, length):
        return length + (18 if self.flows[flow].vlan_en else 14)

    # =========================================================================
    # Cycle
    # =========================================================================

    def step(self, inputs):
        cycle = self.cycle
        self.now = inputs.now
        out = Outputs(cycle)

        if inputs.param is not None:
            self._write(*inputs.param)

        if inputs.release is not None:
            if isinstance(inputs.release, Release):
                inputs.release.accepted = cycle
            self.events.append((cycle + RELEASE_TO_TEST, inputs.release))

        self._extract(cycle, inputs)
        self._test(cycle)

        out.credit = self.credits.pop(cycle, None)
        out.depart = self.departs.pop(cycle, None)
        out.overdue = self.overdue.pop(cycle, None)
        if self.frees and self.frees[0][0] <= cycle:
            out.free = self.frees[0][1]
            if inputs.free_ready:
                self.frees.popleft()
        if not self.frees and self.done and self.done[0][0] <= cycle:
            out.disable_done = self.done.popleft()[1]

        self.cycle += 1
        return out

    # =========================================================================
    # Parameters
    # =========================================================================

    def _write(self, flow, params: FlowParams):
        state = self.flows[flow]
        state.shaping = FlowShaping(params.class_two, params.rate_x, params.rate_t, params.tau,
                                    params.delta())
        state.vlan_en = params.vlan_en

    # =========================================================================
    # Eligibility test
    # =========================================================================

    def _eligible_time(self, state):
        release = state.buffered.release_time
        return release if state.first else max(release, state.g)

    def _test(self, cycle):
        # Departure test, taken even when the flow has nothing buffered
        feedback = self.feedback.pop(cycle, None)
        if feedback is not None:
            self.stage[cycle] = ("feedback", feedback)
            state = self.flows[feedback]
            if state.waiting == "departure":
                self._try(feedback, state, cycle, "feedback")
            return

        # Timer entry
        candidates = [wait for wait in self.timer_waits()
                      if wait.failed < cycle and wait.eligible <= self.now]
        flow = self.timer_policy(cycle, self.now, candidates) if candidates else None
        if flow is not None:
            assert any(wait.flow == flow for wait in candidates), f"flow {flow} not eligible"
            self._enter(flow, self.flows[flow], cycle, "timer")
            return

        # Head of the event queue
        if self.events and self.events[0][0] <= cycle:
            event = self.events.popleft()[1]
            if isinstance(event, Command):
                self.stage[cycle] = ("command", event.flow)
                self._command(event, cycle)
            elif not self._release(event, cycle):
                self.stage[cycle] = ("test", event.flow)

    def _pending(self, state, cycle):
        """The flow's packet is in the scheduler or its departure test is still ahead."""
        ahead = state.extracted is not None and cycle < state.extracted + DEPART_TO_TEST
        return state.entry is not None or ahead

    def _release(self, packet, cycle):
        state = self.flows[packet.flow]
        assert state.buffered is None, f"regulator buffer of flow {packet.flow} is full"
        state.buffered = packet
        self.buffered.add(packet.flow)
        if self._pending(state, cycle):
            state.waiting = "departure"
            return False
        return self._try(packet.flow, state, cycle, "release")

    def _try(self, flow, state, cycle, path):
        if self.now >= self._eligible_time(state):
            self._enter(flow, state, cycle, path)
            return True
        state.waiting = "timer"
        state.failed = cycle
        self.timer.add(flow)
        return False

    def _enter(self, flow, state, cycle, path):
        packet = state.buffered
        if path == "release":
            # Section 12.3: packets that enter at their RELEASE test enter in
            # the order of acceptance
            assert packet.accepted > self.last_release_entry, \
                f"flow {flow}: RELEASE of cycle {packet.accepted} entered out of acceptance order"
            self.last_release_entry = packet.accepted
        shaping = state.shaping
        earliest = self._eligible_time(state)
        eligible = self.now
        register = next((index for index, held in enumerate(self.bypass) if held is None), None)
        after_queue = None
        if register is None:
            hold = eligible + LAMBDA_NS
        else:
            hold = None if state.first else state.g + LAMBDA_NS
            if self.last_queue_entry is not None:
                after_queue = self.last_queue_entry + ENTRY_TO_EXTRACTABLE
        if state.first:
            state.first = False
            state.tdt = eligible << RATE_FRAC
            due = eligible + shaping.delta
        else:
            due = max(ceil_shift(state.tdt, RATE_FRAC), eligible + shaping.delta)
        entry = Entry(flow, packet, shaping.class_two, due, due - eligible, eligible, earliest,
                      cycle, path, register, hold, after_queue)
        state.buffered = None
        state.waiting = None
        self.buffered.discard(flow)
        self.timer.discard(flow)
        state.entry = entry
        if register is None:
            self.edd[flow] = entry
            self.last_queue_entry = cycle
        else:
            self.bypass[register] = entry
        self.entries.append(entry)
        self.stage[cycle] = (path, flow)
        assert cycle + ENTRY_TO_CREDIT not in self.credits
        self.credits[cycle + ENTRY_TO_CREDIT] = flow

    # =========================================================================
    # Commands
    # =========================================================================

    def _command(self, command, cycle):
        state = self.flows[command.flow]
        if command.cmd == CMD_ENABLE:
            state.enabled = True
            state.first = True
            state.tdt = 0
            state.g = 0
            state.extracted = None
        elif command.cmd == CMD_DISABLE:
            state.enabled = False
            packet = state.buffered
            if packet is not None:
                state.buffered = None
                state.waiting = None
                self.buffered.discard(command.flow)
                self.timer.discard(command.flow)
                self.frees.append((cycle + DISABLE_TO_FREE,
                                   Free(command.flow, packet.ext_seq, packet.slot)))
            self.done.append((cycle + DISABLE_TO_FREE, command.flow))

    # =========================================================================
    # Scheduler and port pacer
    # =========================================================================

    def _order(self, entry, reference):
        offset = signed(entry.due - reference, DUE_W)
        idd = entry.idd & ((1 << IDD_W) - 1)
        return (entry.class_two, offset, -idd, entry.flow)

    def _first(self, entries):
        reference = entries[0].due
        return min(entries, key=lambda entry: self._order(entry, reference))

    def _root(self, cycle):
        if self.last_pop is not None and cycle < self.last_pop + POP_TO_ROOT:
            return None
        shown = [entry for entry in self.edd.values() if entry.shown <= cycle]
        return self._first(shown) if shown else None

    def _held(self, root, cycle):
        return cycle < root.extractable or self.now < root.hold

    def _candidate(self, entry, cycle):
        if cycle < entry.extractable:
            return False
        if entry.hold is not None and self.now < entry.hold:
            return False
        return entry.after_queue is None or cycle >= entry.after_queue

    def _extract(self, cycle, inputs):
        root = self._root(cycle)
        previous_root, self.last_root = self.last_root, root
        if not inputs.depart_ready:
            return
        if self.last_extract is not None and cycle < self.last_extract + EXTRACT_CYCLES:
            return
        if (self.now << RATE_FRAC) < self.pacer:
            return

        # A register entry of cycle t - 2 was ordered against the root of t - 1,
        # so a root shown anew in t stops this extraction, even when that
        # register packet is no candidate yet
        registers = [entry for entry in self.bypass if entry is not None]
        entered = any(entry.cycle == cycle - ENTRY_TO_BYPASS for entry in registers)
        if entered and root is not None and root is not previous_root:
            return

        candidates = [entry for entry in registers if self._candidate(entry, cycle)]
        if root is not None:
            candidates.append(root)
        if not candidates:
            return
        head = self._first(candidates)
        if head is root and self._held(root, cycle):
            return

        flow = head.flow
        state = self.flows[flow]
        packet = head.packet
        if head.register is None:
            del self.edd[flow]
            self.last_pop = cycle
        else:
            self.bypass[head.register] = None
        state.entry = None
        state.extracted = cycle
        self.last_extract = cycle
        adt = self.now
        frame = self.frame_length(flow, packet.length)

        # Departure feedback
        shaping = state.shaping
        tdt_reset = (adt << RATE_FRAC) > state.tdt
        state.tdt = max(adt << RATE_FRAC, state.tdt) + frame * shaping.rate_t
        peak = ceil_shift(frame * shaping.rate_x, RATE_FRAC)
        burst = ceil_shift(state.tdt - (shaping.tau << RATE_FRAC), RATE_FRAC)
        state.g = max(adt + peak, burst) - LAMBDA_NS
        self.feedback[cycle + DEPART_TO_TEST] = flow

        # Port pacer, with PORT_RATE and PORT_OVERHEAD of the extraction cycle
        port_time = (frame + inputs.port_overhead) * inputs.port_rate
        self.pacer = max(self.pacer, (adt - PACER_SLACK_NS) << RATE_FRAC) + port_time

        overdue = adt > head.due
        departure = Departure(flow, packet.ext_seq, packet.slot, packet.length, adt,
                              cycle + EXTRACT_TO_DEPART, cycle, head, overdue, tdt_reset)
        self.departs[cycle + EXTRACT_TO_DEPART] = departure
        if overdue:
            self.overdue[cycle + EXTRACT_TO_COUNT] = flow
        self.departures.append(departure)
