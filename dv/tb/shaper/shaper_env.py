# =============================================================================
# shaper_env.py : sps_shaper driver, playout stand-in and checkers
# =============================================================================

import random
from collections import deque
from dataclasses import dataclass, field
from fractions import Fraction

import cocotb
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import ClockCycles, FallingEdge, Timer

from shaper_ref import (DUE_W, IDD_W, LAMBDA_NS, Conformance, FlowModel, FlowShape,
                        PortPacer, frame_length, to_rate)

# =============================================================================
# Packed structures, most significant field first
# =============================================================================

FLOW_PARAMS = [("ring_base", 14), ("ring_log", 4), ("tick", 56), ("delay", 30),
               ("class_two", 1), ("rate_x", 46), ("rate_t", 46), ("tau", 32),
               ("nominal_len", 12), ("dst_mac", 48), ("src_mac", 48), ("vlan_en", 1),
               ("vlan_pcp", 3), ("vlan_vid", 12), ("src_ip", 32), ("dst_ip", 32), ("dscp", 6),
               ("src_port", 16), ("dst_port", 16), ("ssrc", 32)]
GLOBAL_CFG = [("rx_enable", 1), ("buf_base", 48), ("port_rate", 46), ("port_overhead", 8),
              ("egress_latency", 16), ("resync_k", 4), ("stale_window", 32),
              ("leg_holdoff", 32), ("map_limit", 32)]
RELEASE = [("is_cmd", 1), ("cmd", 2), ("flow", 9), ("ext_seq", 32), ("slot", 14),
           ("length", 12), ("release_time", 64)]
DEPART = [("flow", 9), ("ext_seq", 32), ("slot", 14), ("length", 12), ("adt", 64)]
FREE = [("flow", 9), ("ext_seq", 32), ("slot", 14), ("word", 1), ("mask", 64), ("advance", 1)]
ENTRY = [("flow", 9), ("class_two", 1), ("key", DUE_W + IDD_W), ("ext_seq", 32), ("slot", 14),
         ("length", 12), ("period", 58), ("peak", 27), ("frame_len", 12)]

CMD_ENABLE = 1
CMD_DISABLE = 2
ENTRY_TO_OUTPUT = 2         # entry to entry_valid_o and the credit
ENTRY_TO_ROOT = 10          # EDD queue entry to the root
ENTRY_TO_BYPASS = 2         # bypass register entry to the first extraction
ENTRY_TO_EXTRACTABLE = 11   # EDD queue entry to the first extraction
POP_TO_OUTPUT = 2           # extraction to depart_valid_o
BYPASS_REGISTERS = 2


def pack(fields, **values):
    word = 0
    for name, width in fields:
        word = (word << width) | (values.get(name, 0) & ((1 << width) - 1))
    return word


def unpack(fields, word):
    out = {}
    for name, width in reversed(fields):
        out[name] = word & ((1 << width) - 1)
        word >>= width
    return out


# =============================================================================
# Records
# =============================================================================

@dataclass
class Packet:
    flow: int
    seq: int
    length: int
    arrival: int = 0          # earliest release, ns
    slot: int = 0
    release: int = None
    release_cycle: int = None
    entry: int = None
    entry_cycle: int = None
    due: int = None
    idd: int = None
    eligible: int = None
    first: bool = False
    g: int = None
    register: int = None
    hold: int = None
    after_queue: int = None
    adt: int = None
    pop_cycle: int = None
    overdue: bool = False
    freed: bool = False

    @property
    def scheduler_cycle(self):
        return self.entry_cycle - ENTRY_TO_OUTPUT

    @property
    def place(self):
        return "queue" if self.register is None else f"bypass {self.register}"

    def key(self, class_two):
        return (class_two, self.due, self.entry, self.flow)


@dataclass
class FlowState:
    shape: FlowShape
    model: FlowModel
    conformance: Conformance
    enabled: bool = False
    credit: bool = False
    waiting: deque = field(default_factory=deque)
    buffered: Packet = None
    scheduled: Packet = None
    departures: list = field(default_factory=list)
    seq: int = 0


class ShaperEnv:
    """Drives sps_shaper cycle by cycle and checks every departure."""

    def __init__(self, dut, seed=1, port_rate=None, overhead=24, steps=None, check_order=True):
        self.dut = dut
        self.rng = random.Random(seed)
        self.port_rate = to_rate(Fraction(1, 8)) if port_rate is None else port_rate
        self.overhead = overhead
        self.pacer = PortPacer(self.port_rate, overhead)
        self.steps = steps or ([2] * 11 + [3])
        self.step_index = 0
        self.check_order = check_order
        self.cycle = 0
        self.now = 0
        self.now_log = {}
        self.flows = {}
        self.flow_order = []
        self.params = deque()
        self.param_quiet = 0
        self.commands = deque()
        self.release_turn = 0
        self.release_order = deque()
        self.ready = 1
        self.ready_stall = 0
        self.stall_request = 0
        self.stall_rate = 0.0
        self.free_ready = 1
        self.entry_flow_this_cycle = None
        self.free_ready_rate = 1.0
        self.in_scheduler = {}
        self.registers = [None] * BYPASS_REGISTERS
        self.unplaced = deque()
        self.last_queue_entry = None
        self.departed = []
        self.frees = []
        self.credits = 0
        self.overdue_events = []
        self.disable_done = []
        self.skip = None
        self.errors = []
        self.lateness_log = []
        self.driven = {}

    # -------------------------------------------------------------------------
    # Start
    # -------------------------------------------------------------------------

    async def start(self, now=1000):
        dut = self.dut
        # Reset and clock are written before the first evaluation, so no
        # property sees the random state of the flops
        dut.rst_ni.value = Immediate(0)
        dut.clk_i.value = Immediate(0)
        self.now = now
        self._idle_inputs()
        await Timer(1, unit="ns")
        cocotb.start_soon(Clock(dut.clk_i, 2, unit="ns").start())
        await ClockCycles(dut.clk_i, 4)
        dut.rst_ni.value = 1
        await self.run_until(lambda env: int(env.dut.init_done_o.value) == 1, 2000)
        for _ in range(4):
            await self.step()

    def _idle_inputs(self):
        dut = self.dut
        self.driven = {}
        dut.now_i.value = self.now
        dut.cfg_i.value = pack(GLOBAL_CFG, port_rate=self.port_rate,
                               port_overhead=self.overhead)
        dut.param_valid_i.value = 0
        dut.param_flow_i.value = 0
        dut.param_i.value = 0
        dut.release_valid_i.value = 0
        dut.release_i.value = 0
        dut.depart_ready_i.value = 1
        dut.free_ready_i.value = 1

    async def reset(self, cycles=3):
        """Reset in mid-traffic; every valid output must be low meanwhile."""
        dut = self.dut
        dut.rst_ni.value = 0
        for _ in range(cycles):
            await FallingEdge(dut.clk_i)
            for name in ("credit_valid_o", "depart_valid_o", "free_valid_o", "cnt_valid_o",
                         "disable_done_valid_o", "init_done_o"):
                assert int(getattr(dut, name).value) == 0, f"{name} high in reset"
            assert int(dut.holding_o.value) == 0
        dut.rst_ni.value = 1
        self.flows = {}
        self.flow_order = []
        self.in_scheduler = {}
        self.registers = [None] * BYPASS_REGISTERS
        self.unplaced.clear()
        self.last_queue_entry = None
        self.pacer = PortPacer(self.port_rate, self.overhead)
        self.commands.clear()
        self.params.clear()
        self.ready = 1
        self.ready_stall = 0
        self.stall_request = 0
        await self.run_until(lambda env: int(env.dut.init_done_o.value) == 1, 2000)

    # -------------------------------------------------------------------------
    # Stimulus
    # -------------------------------------------------------------------------

    def configure(self, flow, shape):
        self.params.append((flow, shape))
        state = self.flows.get(flow)
        if state is None or not state.enabled:
            self.flows[flow] = FlowState(shape, FlowModel(shape), Conformance(shape))
            self.flow_order = sorted(self.flows)

    def enable(self, flow):
        self.commands.append((CMD_ENABLE, flow))

    def disable(self, flow):
        self.commands.append((CMD_DISABLE, flow))

    def offer(self, flow, length, arrival=0, slot=None):
        state = self.flows[flow]
        packet = Packet(flow, state.seq, length, arrival,
                        slot if slot is not None else (flow * 16 + state.seq) % 16384)
        state.seq += 1
        state.waiting.append(packet)
        return packet

    def backlog(self, flow, length, count):
        for _ in range(count):
            self.offer(flow, length)

    # -------------------------------------------------------------------------
    # Cycle
    # -------------------------------------------------------------------------

    async def step(self):
        dut = self.dut
        await FallingEdge(dut.clk_i)
        self._observe()
        self._drive()
        self.cycle += 1

    async def run(self, cycles):
        for _ in range(cycles):
            await self.step()

    async def run_until(self, done, limit):
        for _ in range(limit):
            await self.step()
            if done(self):
                return
        raise AssertionError(f"condition not met within {limit} cycles")

    def idle(self):
        if self.commands or self.params:
            return False
        for state in self.flows.values():
            if state.waiting or state.buffered or state.scheduled:
                return False
        return True

    async def drain(self, limit=200000):
        await self.run_until(lambda env: env.idle(), limit)
        await self.run(ENTRY_TO_ROOT + 7)

    def _advance_time(self):
        if self.skip is not None and self.skip > self.now:
            self.now = self.skip
        else:
            self.now += self.steps[self.step_index % len(self.steps)]
            self.step_index += 1
        self.skip = None

    def _set(self, name, value):
        """Write an input only when it changes; every access costs time."""
        if self.driven.get(name) != value:
            self.driven[name] = value
            getattr(self.dut, name).value = value

    def _drive(self):
        dut = self.dut
        self._advance_time()
        self.now_log[self.cycle] = self.now
        dut.now_i.value = self.now

        # Parameters; commands wait until the shaper has stored them
        self.param_quiet += 1
        if self.params:
            self.param_quiet = 0
            flow, shape = self.params.popleft()
            self._set("param_valid_i", 1)
            self._set("param_flow_i", flow)
            self._set("param_i", pack(FLOW_PARAMS, class_two=shape.class_two,
                                     rate_x=shape.rate_x, rate_t=shape.rate_t, tau=shape.tau,
                                      nominal_len=shape.nominal_len, vlan_en=shape.vlan_en))
        else:
            self._set("param_valid_i", 0)

        # Release stream: commands first, then one released packet
        release = 0
        if self.commands and self.param_quiet > 8:
            cmd, flow = self.commands.popleft()
            release = 1
            self._set("release_i", pack(RELEASE, is_cmd=1, cmd=cmd, flow=flow))
            self._command(cmd, flow)
        else:
            packet = self._pick_release()
            if packet is not None:
                release = 1
                self._set("release_i", pack(RELEASE, flow=packet.flow, ext_seq=packet.seq,
                                            slot=packet.slot, length=packet.length,
                                            release_time=self.now))
                packet.release = self.now
                packet.release_cycle = self.cycle
        self._set("release_valid_i", release)

        # Egress ready: low only for a while after an accepted departure
        if self.ready_stall > 0:
            self.ready = 0
            self.ready_stall -= 1
        else:
            self.ready = 1
        if self.stall_request:
            self.ready_stall = self.stall_request
            self.stall_request = 0
        self._set("depart_ready_i", self.ready)
        self._set("free_ready_i", self.free_ready)
        self.entry_flow_this_cycle = None

    def _command(self, cmd, flow):
        state = self.flows[flow]
        if cmd == CMD_ENABLE:
            # A flow enabled again is a new stream for GCRA
            state.enabled = True
            state.credit = True
            state.model.enable()
            state.conformance = Conformance(state.shape)
        else:
            state.enabled = False
            state.credit = False
            state.waiting.clear()

    def _pick_release(self):
        if self.release_order:
            state = self.flows[self.release_order[0]]
            if state.enabled and state.credit and state.waiting:
                self.release_order.popleft()
                packet = state.waiting.popleft()
                state.credit = False
                state.buffered = packet
                return packet
            return None
        flows = self.flow_order
        if not flows:
            return None
        count = len(flows)
        for offset in range(count):
            flow = flows[(self.release_turn + offset) % count]
            state = self.flows[flow]
            if (state.enabled and state.credit and state.waiting
                    and state.waiting[0].arrival <= self.now):
                self.release_turn = (self.release_turn + offset + 1) % count
                packet = state.waiting.popleft()
                state.credit = False
                state.buffered = packet
                return packet
        return None

    # -------------------------------------------------------------------------
    # Observation and checks
    # -------------------------------------------------------------------------

    def _observe(self):
        dut = self.dut
        if int(dut.u_regulator.entry_valid_o.value):
            self._entered(unpack(ENTRY, int(dut.u_regulator.entry_o.value)))
        if int(dut.credit_valid_o.value):
            self._credit(int(dut.credit_flow_o.value))
        # The egress keeps ready high until it accepts, so a shown departure
        # is accepted at the end of this cycle
        if int(dut.depart_valid_o.value):
            self._departed(unpack(DEPART, int(dut.depart_o.value)))
            if self.rng.random() < self.stall_rate:
                self.stall_request = self.rng.randrange(2, 40)
        self._place_entries()
        self.free_ready = int(self.rng.random() < self.free_ready_rate)
        if int(dut.free_valid_o.value) and self.free_ready:
            self._freed(unpack(FREE, int(dut.free_o.value)))
        if int(dut.cnt_valid_o.value):
            self.overdue_events.append((self.cycle, int(dut.cnt_o.value)))
        if int(dut.disable_done_valid_o.value):
            self.disable_done.append((self.cycle, int(dut.disable_done_flow_o.value)))

    def _credit(self, flow):
        state = self.flows[flow]
        if self.entry_flow_this_cycle != flow:
            self._error(f"credit of flow {flow} without an entry")
        self.credits += 1
        state.credit = True

    def _error(self, text):
        self.errors.append(f"cycle {self.cycle}: {text}")
        raise AssertionError(self.errors[-1])

    def _entered(self, entry):
        flow = entry["flow"]
        state = self.flows[flow]
        packet = state.buffered
        if packet is None or packet.seq != entry["ext_seq"]:
            self._error(f"flow {flow} entered seq {entry['ext_seq']} without a release")
        if state.scheduled is not None:
            self._error(f"flow {flow} has two packets in the scheduler")
        key = entry["key"]
        due48 = key >> IDD_W
        idd = (~key) & ((1 << IDD_W) - 1)
        entry48 = (due48 - idd) % (1 << DUE_W)
        entry_time = self.now - ((self.now - entry48) % (1 << DUE_W))
        check = state.model.enter(packet.release, entry_time)
        packet.entry = entry_time
        packet.entry_cycle = self.cycle
        packet.due = check.due
        packet.idd = idd
        packet.eligible = check.eligible
        packet.first = check.first
        packet.g = None if check.first else state.model.g
        if entry_time < check.eligible or entry_time < packet.release:
            self._error(f"flow {flow} entered at {entry_time} before its eligible time "
                        f"{check.eligible}")
        if due48 != check.due % (1 << DUE_W) or idd != check.idd:
            self._error(f"flow {flow} due {due48} idd {idd}, model due {check.due} "
                        f"idd {check.idd}")
        if entry["class_two"] != state.shape.class_two:
            self._error(f"flow {flow} entered with the wrong class")
        frame = frame_length(packet.length, state.shape.vlan_en)
        if entry["period"] != frame * state.shape.rate_t:
            self._error(f"flow {flow} period product {entry['period']}")
        if entry["frame_len"] != frame:
            self._error(f"flow {flow} frame length {entry['frame_len']}, expected {frame}")
        state.buffered = None
        state.scheduled = packet
        self.entry_flow_this_cycle = flow
        self.in_scheduler[flow] = packet
        self.unplaced.append(packet)

    def _place_entries(self):
        """Places of the entries seen so far, by the rule of Section 12.3.

        Neither the shaper's nor the scheduler's ports show the place, but an
        entry shows two cycles later, as does an extraction, so every
        extraction that frees a register for an entry is known by then.
        """
        while self.unplaced:
            packet = self.unplaced.popleft()
            cycle = packet.scheduler_cycle
            free = [index for index, held in enumerate(self.registers) if held is None]
            if free:
                packet.register = free[0]
                packet.hold = None if packet.first else packet.g + LAMBDA_NS
                if self.last_queue_entry is not None:
                    packet.after_queue = self.last_queue_entry + ENTRY_TO_EXTRACTABLE
                self.registers[free[0]] = packet
            else:
                packet.hold = packet.entry + LAMBDA_NS
                self.last_queue_entry = cycle

    def _departed(self, depart):
        flow = depart["flow"]
        state = self.flows.get(flow)
        packet = state.scheduled if state else None
        if packet is None:
            self._error(f"departure of flow {flow} with nothing scheduled")
        if (depart["ext_seq"], depart["slot"], depart["length"]) != (packet.seq, packet.slot,
                                                                    packet.length):
            self._error(f"flow {flow} departed {depart}, expected seq {packet.seq}")
        adt = depart["adt"]
        packet.adt = adt
        packet.pop_cycle = self.cycle - POP_TO_OUTPUT
        if self.now_log.get(packet.pop_cycle) != adt:
            self._error(f"ADT {adt} is not now at extraction "
                        f"({self.now_log.get(packet.pop_cycle)})")
        if packet.hold is not None and adt < packet.hold:
            self._error(f"flow {flow} left the {packet.place} at {adt}, before {packet.hold}")
        frame = frame_length(packet.length, state.shape.vlan_en)
        if not self.pacer.depart(adt, frame):
            self._error(f"departure at {adt} before the port pacer allows")
        if self.check_order:
            self._check_order(packet)
        del self.in_scheduler[flow]
        if packet.register is not None:
            self.registers[packet.register] = None
        state.scheduled = None
        state.model.depart(adt, frame)
        state.conformance.check(adt, frame)
        if state.conformance.violations:
            self._error(f"flow {flow} breaks GCRA: {state.conformance.violations[:2]}")
        packet.overdue = adt > packet.due
        state.departures.append(packet)
        self.departed.append(packet)

    def _candidate(self, packet, cycle):
        """Section 12.3; a queue packet counts from its first cycle at the root."""
        entered = packet.scheduler_cycle
        if packet.register is None:
            return cycle >= entered + ENTRY_TO_ROOT
        if cycle < entered + ENTRY_TO_BYPASS:
            return False
        if packet.hold is not None and self.now_log[cycle] < packet.hold:
            return False
        return packet.after_queue is None or cycle >= packet.after_queue

    def _check_order(self, packet):
        """No candidate, and no earlier entry that is not held, comes before the packet."""
        cycle = packet.pop_cycle
        key = packet.key(self.flows[packet.flow].shape.class_two)
        for other in self.in_scheduler.values():
            if other is packet:
                continue
            other_key = other.key(self.flows[other.flow].shape.class_two)
            if other_key > key:
                continue
            if self._candidate(other, cycle):
                self._error(f"flow {packet.flow} {key} left before flow {other.flow} {other_key} "
                            f"in the {other.place}")
            # A register packet whose hold has not ended is no candidate, so a
            # later entry may pass it
            held = other.register is not None and self.now_log[cycle] < (other.hold or 0)
            if other.scheduler_cycle < packet.scheduler_cycle and not held:
                self._error(f"flow {packet.flow} {key} left ahead of flow {other.flow} "
                            f"{other_key}, which entered the {other.place} before it")

    def _freed(self, free):
        flow = free["flow"]
        state = self.flows[flow]
        packet = state.buffered
        if packet is None or packet.seq != free["ext_seq"] or packet.slot != free["slot"]:
            self._error(f"unexpected FREE {free}")
        if free["advance"] or free["word"]:
            self._error(f"shaper FREE with advance or word set: {free}")
        packet.freed = True
        state.buffered = None
        self.frees.append(packet)

    # -------------------------------------------------------------------------
    # Results
    # -------------------------------------------------------------------------

    def final_checks(self):
        overdue = {(p.flow) for p in self.departed if p.overdue}
        counted = len(self.overdue_events)
        expected = sum(1 for p in self.departed if p.overdue)
        assert counted == expected, f"{counted} overdue events, {expected} overdue departures"
        for cycle, flow in self.overdue_events:
            assert flow in overdue
        assert not self.errors, self.errors[0]


def shape_for(rate_bps, frame, tau, peak_ratio=Fraction(1, 4), class_two=0, vlan_en=0,
              nominal=None):
    """Flow shape for a sustained rate in bit/s and a peak rate a multiple above it."""
    rate_t = to_rate(Fraction(8_000_000_000) / rate_bps)
    rate_x = to_rate(Fraction(8_000_000_000) / rate_bps * peak_ratio)
    return FlowShape(rate_x, rate_t, tau, nominal or frame, class_two, vlan_en)
