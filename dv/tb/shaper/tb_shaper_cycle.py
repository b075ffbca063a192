# =============================================================================
# tb_shaper_cycle.py : sps_shaper against the cycle model of the shaper
# =============================================================================

import functools
import math
import os
import random
import sys
from collections import deque
from dataclasses import dataclass, field, fields
from fractions import Fraction
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.simtime import get_sim_time
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, Timer

MODEL_DIR = Path(__file__).resolve().parents[2] / "model"
if str(MODEL_DIR) not in sys.path:
    sys.path.insert(0, str(MODEL_DIR))

from sps_model.fixed import RATE_FRAC  # noqa: E402
from sps_model.params import FlowParams  # noqa: E402
from sps_model.shaper import GcraChecker  # noqa: E402
from sps_model.shaper_cycle import (CMD_DISABLE, CMD_ENABLE, ENTRY_TO_CREDIT,  # noqa: E402
                                    ENTRY_TO_ROOT, LAMBDA_NS, RELEASE_TO_TEST, Command, Inputs,
                                    Release, ShaperCycle)
from shaper_env import DEPART, FLOW_PARAMS, FREE, GLOBAL_CFG, RELEASE, pack, unpack  # noqa: E402

ONE = 1 << RATE_FRAC
REALISTIC_STEPS = [2] * 11 + [3]
GRANULARITY_NS = 33
LONG_RUN = os.environ.get("SPS_LONG", "") not in ("", "0")

# Environments of the running test
OPENED = []


def rate(ns_per_byte):
    """Nearest 14.32 value of a rate in ns per byte."""
    return math.floor(Fraction(ns_per_byte) * ONE + Fraction(1, 2))


def rate_for_bps(bits_per_second):
    return rate(Fraction(8_000_000_000, bits_per_second))


def shaping(period_ns, frame, tau, peak=Fraction(1, 4), class_two=0, vlan_en=0, nominal=None):
    """Flow parameters for a period per frame of the given length."""
    rate_t = rate(Fraction(period_ns) / frame)
    rate_x = rate(Fraction(period_ns) * peak / frame)
    return FlowParams(class_two=class_two, vlan_en=vlan_en, rate_x=rate_x, rate_t=rate_t,
                      tau=tau, nominal_len=nominal or frame)


def datagram(frame, params):
    return frame - (18 if params.vlan_en else 14)


def datasheet_delta(params):
    """delta = max{0, min{floor(L_nom x RATE_T) - ceil(L_nom x RATE_X) + 1, TAU}}."""
    period = Fraction(params.nominal_len * params.rate_t, ONE)
    peak = Fraction(params.nominal_len * params.rate_x, ONE)
    return max(0, min(math.floor(period) - math.ceil(peak) + 1, params.tau))


# =============================================================================
# Playout stand-in
# =============================================================================

@dataclass
class Offer:
    length: int
    arrival: int


@dataclass
class Source:
    params: FlowParams
    offers: deque = field(default_factory=deque)
    enabled: bool = False
    credit_at: int = None
    seq: int = 0
    credit_seen: int = None
    scheduled: bool = False
    departed_seen: int = None


@dataclass
class Seen:
    depart: tuple = None
    credit: int = None
    free: tuple = None
    count: int = None
    done: int = None


# =============================================================================
# Environment
# =============================================================================

class CycleEnv:
    """Drives sps_shaper and the cycle model with the same inputs."""

    def __init__(self, dut, seed=1, port_rate=None, overhead=24, steps=None):
        self.dut = dut
        self.rng = random.Random(seed)
        self.port_rate = rate(Fraction(1, 8)) if port_rate is None else port_rate
        self.overhead = overhead
        self.steps = steps or REALISTIC_STEPS
        self.step_index = 0
        self.now = 0
        self.skip = None
        self.cycle = 0
        self.sources = {}
        self.params = deque()
        self.commands = deque()
        self.script = {}
        self.quiet = 0
        self.turn = 0
        self.playout_delay = (1, 6)
        self.after_departure = 0.0
        self.skip_idle = False
        self.ready = 1
        self.stall_left = 0
        self.stall_rate = 0.0
        self.stall_cycles = (2, 40)
        self.hold_until = None
        self.free_ready_rate = 1.0
        self.free_ready = 1
        self.inputs = []
        self.seen = []
        self.driven = {}
        self.model = ShaperCycle(timer_policy=self._timer_choice)
        self.model_frees = []
        self.seen_frees = []
        self.model_done = []
        self.seen_done = []
        self.checkers = {}
        self.departures = []
        self.failure = None
        self.timer_first = {}
        self.timer_delays = []
        OPENED.append(self)

    # -------------------------------------------------------------------------
    # Start
    # -------------------------------------------------------------------------

    async def start(self, now=1000, clock=True):
        dut = self.dut
        # Reset and clock are written before the first evaluation, so no
        # property sees the random state of the flops. A later start leaves
        # the read-only phase of the previous run first.
        if get_sim_time("step") > 0:
            await Timer(1, unit="ns")
        dut.rst_ni.value = Immediate(0)
        dut.clk_i.value = Immediate(0)
        self.now = now
        dut.now_i.value = now
        dut.cfg_i.value = self._cfg()
        self.driven["cfg_i"] = self.cfg_word
        dut.param_valid_i.value = 0
        dut.param_flow_i.value = 0
        dut.param_i.value = 0
        dut.release_valid_i.value = 0
        dut.release_i.value = 0
        dut.depart_ready_i.value = 1
        dut.free_ready_i.value = 1
        await Timer(1, unit="ns")
        if clock:
            cocotb.start_soon(Clock(dut.clk_i, 2, unit="ns").start())
        await ClockCycles(dut.clk_i, 4)
        dut.rst_ni.value = 1
        for _ in range(20000):
            await FallingEdge(dut.clk_i)
            if int(dut.init_done_o.value):
                break
        assert int(dut.init_done_o.value), "init_done_o never rose"

    def _cfg(self):
        key = (self.port_rate, self.overhead)
        if self.driven.get("cfg") != key:
            self.driven["cfg"] = key
            self.cfg_word = pack(GLOBAL_CFG, port_rate=self.port_rate, port_overhead=self.overhead)
        return self.cfg_word

    # -------------------------------------------------------------------------
    # Stimulus
    # -------------------------------------------------------------------------

    def configure(self, flow, params):
        self.params.append((flow, params))
        self.sources[flow] = Source(params)

    def enable(self, flow):
        self.commands.append(Command(flow, CMD_ENABLE))

    def disable(self, flow):
        self.commands.append(Command(flow, CMD_DISABLE))

    def offer(self, flow, length, arrival=0):
        self.sources[flow].offers.append(Offer(length, arrival))

    def release_at(self, cycle, flow, length, seq=None, release_time=None):
        """A RELEASE in a given cycle, outside the playout stand-in.

        Its release time is now in that cycle unless one is given.
        """
        source = self.sources[flow]
        if seq is None:
            seq = source.seq
            source.seq += 1
        self.script[cycle] = Release(flow, seq, self._slot(flow, seq), length, release_time)

    def _slot(self, flow, seq):
        return (flow * 32 + seq) % 16384

    def set_port(self, port_rate=None, overhead=None):
        if port_rate is not None:
            self.port_rate = port_rate
        if overhead is not None:
            self.overhead = overhead

    def _idle_until(self):
        """Time of the next release or timer entry while nothing else is under way."""
        model = self.model
        if (model.scheduled() or model.events or model.feedback or model.credits or model.departs
                or self.params or self.commands or self.script
                or any(inputs.release is not None for inputs in self.inputs[model.cycle:])):
            return None
        times = [wait.eligible for wait in model.timer_waits()]
        for source in self.sources.values():
            if source.enabled and source.offers and source.credit_at is not None:
                times.append(source.offers[0].arrival)
        return min(times) if times else None

    def _advance_time(self):
        if self.skip_idle:
            until = self._idle_until()
            if until is not None and until - self.now > 400:
                self.skip = until - 200
        if self.skip is not None and self.skip > self.now:
            self.now = self.skip
        else:
            self.now += self.steps[self.step_index % len(self.steps)]
            self.step_index += 1
        self.skip = None

    def _pick_release(self):
        item = self.script.pop(self.cycle, None)
        if item is not None:
            return item
        self.quiet += 1
        if self.commands and self.quiet > 8:
            command = self.commands.popleft()
            source = self.sources[command.flow]
            if command.cmd == CMD_ENABLE:
                source.enabled = True
                source.credit_at = self.cycle + 1
            else:
                source.enabled = False
                source.credit_at = None
                source.offers.clear()
            return command
        flows = sorted(self.sources)
        for offset in range(len(flows)):
            flow = flows[(self.turn + offset) % len(flows)]
            source = self.sources[flow]
            if (source.enabled and source.credit_at is not None and source.credit_at <= self.cycle
                    and source.offers and source.offers[0].arrival <= self.now):
                self.turn = (self.turn + offset + 1) % len(flows)
                offer = source.offers.popleft()
                source.credit_at = None
                seq = source.seq
                source.seq += 1
                return Release(flow, seq, self._slot(flow, seq), offer.length, None)
        return None

    def _pick_ready(self):
        if self.hold_until is not None:
            self.ready = int(self.cycle >= self.hold_until)
            return
        if self.stall_left > 0:
            self.stall_left -= 1
            self.ready = 0
        else:
            self.ready = 1

    # -------------------------------------------------------------------------
    # Cycle
    # -------------------------------------------------------------------------

    def _drive(self, name, value):
        """Write an input only when it changes, because every access costs time."""
        if self.driven.get(name) != value:
            self.driven[name] = value
            getattr(self.dut, name).value = value

    async def step(self):
        dut = self.dut
        await FallingEdge(dut.clk_i)
        self._advance_time()
        dut.now_i.value = self.now
        self._drive("cfg_i", self._cfg())

        param = None
        if self.params:
            self.quiet = 0
            param = self.params.popleft()
            flow, params = param
            self._drive("param_valid_i", 1)
            self._drive("param_flow_i", flow)
            self._drive("param_i", pack(FLOW_PARAMS, **{f.name: getattr(params, f.name)
                                                       for f in fields(params)}))
        else:
            self._drive("param_valid_i", 0)

        release = self._pick_release()
        if isinstance(release, Release):
            if release.release_time is None:
                release.release_time = self.now
            self._drive("release_i", pack(RELEASE, flow=release.flow, ext_seq=release.ext_seq,
                                          slot=release.slot, length=release.length,
                                          release_time=release.release_time))
        elif isinstance(release, Command):
            self._drive("release_i", pack(RELEASE, is_cmd=1, cmd=release.cmd, flow=release.flow))
        self._drive("release_valid_i", int(release is not None))

        self._pick_ready()
        self._drive("depart_ready_i", self.ready)
        self._drive("free_ready_i", self.free_ready)

        await ReadOnly()
        seen = self._sample()
        self.inputs.append(Inputs(self.now, release, self.ready, self.free_ready, param,
                                  self.port_rate, self.overhead))
        self.seen.append(seen)
        self._react(seen)
        self.cycle += 1
        self._run_model()
        if self.failure is not None and self.cycle >= self.failure[0]:
            self.check()

    def check(self):
        """Raise the first mismatch at once, without waiting for its report cycle."""
        if self.failure is not None:
            raise AssertionError(self.failure[1] + self._design_credits())

    def _sample(self):
        dut = self.dut
        seen = Seen()
        if int(dut.depart_valid_o.value):
            depart = unpack(DEPART, int(dut.depart_o.value))
            seen.depart = (depart["flow"], depart["ext_seq"], depart["slot"], depart["length"],
                           depart["adt"])
        if int(dut.credit_valid_o.value):
            seen.credit = int(dut.credit_flow_o.value)
        if int(dut.free_valid_o.value):
            free = unpack(FREE, int(dut.free_o.value))
            seen.free = (free["flow"], free["ext_seq"], free["slot"], free["word"], free["advance"])
        if int(dut.cnt_valid_o.value):
            seen.count = int(dut.cnt_o.value)
        if int(dut.disable_done_valid_o.value):
            seen.done = int(dut.disable_done_flow_o.value)
        return seen

    def _react(self, seen):
        if seen.credit is not None and seen.credit in self.sources:
            source = self.sources[seen.credit]
            source.credit_seen = self.cycle
            source.scheduled = True
            if source.enabled:
                source.credit_at = self.cycle + self.rng.randint(*self.playout_delay)
        if seen.depart is not None and seen.depart[0] in self.sources:
            source = self.sources[seen.depart[0]]
            source.scheduled = False
            source.departed_seen = self.cycle
            # A pending release moved to just after the departure
            if (source.credit_at is not None and source.credit_at > self.cycle
                    and self.rng.random() < self.after_departure):
                source.credit_at = self.cycle + self.rng.randint(1, 14)
        # The egress keeps ready high until it accepts, so a shown departure
        # is accepted in this cycle and ready may fall in the next
        if seen.depart is not None and self.rng.random() < self.stall_rate:
            self.stall_left = self.rng.randint(*self.stall_cycles)
        if seen.free is not None and self.free_ready:
            self.seen_frees.append(seen.free)
        if seen.done is not None:
            self.seen_done.append(seen.done)
        self.free_ready = int(self.rng.random() < self.free_ready_rate)

    # -------------------------------------------------------------------------
    # Model and comparison
    # -------------------------------------------------------------------------

    def _timer_choice(self, cycle, now, candidates):
        """The timer latency is not fixed, so the entry the design made is taken."""
        for wait in candidates:
            self.timer_first.setdefault((wait.flow, wait.failed), cycle)
        credit = self.seen[cycle + ENTRY_TO_CREDIT].credit
        for wait in candidates:
            if wait.flow == credit:
                self.timer_delays.append(cycle - self.timer_first.pop((wait.flow, wait.failed)))
                return credit
        return None

    def _run_model(self):
        while self.model.cycle + ENTRY_TO_CREDIT < self.cycle:
            index = self.model.cycle
            try:
                expected = self.model.step(self.inputs[index])
            except AssertionError:
                # A design that went another way can overrun the model's own
                # checks, so the mismatch that caused it is raised first
                self.check()
                raise
            self._compare(index, expected, self.seen[index], self.inputs[index])

    def _compare(self, index, expected, seen, inputs):
        problems = []
        depart = None
        if expected.depart is not None:
            d = expected.depart
            depart = (d.flow, d.ext_seq, d.slot, d.length, d.adt)
        if depart != seen.depart:
            problems.append(f"departure expected {self._depart_text(depart)}, "
                            f"seen {self._depart_text(seen.depart)}")
        if expected.credit != seen.credit:
            problems.append(f"credit expected {expected.credit}, seen {seen.credit}")
        if expected.overdue != seen.count:
            problems.append(f"overdue count expected {expected.overdue}, seen {seen.count}")
        if expected.free is not None and inputs.free_ready:
            f = expected.free
            self.model_frees.append((f.flow, f.ext_seq, f.slot, f.word, f.advance))
        if expected.disable_done is not None:
            self.model_done.append(expected.disable_done)
        common = min(len(self.model_frees), len(self.seen_frees))
        if self.model_frees[:common] != self.seen_frees[:common]:
            problems.append(f"FREEs expected {self.model_frees}, seen {self.seen_frees}")
        common = min(len(self.model_done), len(self.seen_done))
        if self.model_done[:common] != self.seen_done[:common]:
            problems.append(f"disable completions expected {self.model_done}, "
                            f"seen {self.seen_done}")
        if problems and self.failure is None:
            # Report a few cycles later, so the message shows what the design did next
            self.failure = (self.cycle + 150, f"cycle {index} (now {inputs.now}): "
                            + "; ".join(problems) + self._context(expected, seen))
        if expected.depart is not None:
            self._check_departure(expected.depart)

    def _design_credits(self):
        start = self.failure_cycle - 4
        credits = [(cycle, self.seen[cycle].credit) for cycle in range(start, len(self.seen))
                   if self.seen[cycle].credit is not None]
        departs = [(cycle, f"{self.seen[cycle].depart[0]}/{self.seen[cycle].depart[1]} "
                           f"ADT {self.seen[cycle].depart[4]}")
                   for cycle in range(start, len(self.seen)) if self.seen[cycle].depart]
        return (f"\n  design credits (cycle, flow) from cycle {start}: {credits}"
                f"\n  design departures (cycle, flow/seq) from cycle {start}: {departs}"
                + self.timeline(self.failure_cycle - 24, self.failure_cycle + 4))

    def timeline(self, start, end):
        """Releases, model tests and extractions, design credits and departures by cycle."""
        lines = ["\n  cycle  release       model test     model extract  "
                 "design credit  design depart"]
        extracts = {d.extract_cycle: d.flow for d in self.model.departures}
        for cycle in range(max(start, 0), min(end, len(self.seen))):
            release = self.inputs[cycle].release
            text = "-"
            if isinstance(release, Release):
                text = f"{release.flow}/{release.ext_seq}"
            elif isinstance(release, Command):
                text = f"cmd {release.cmd} {release.flow}"
            use = self.model.stage.get(cycle)
            entry = f"{use[1]} {use[0]}" if use else "-"
            seen = self.seen[cycle]
            depart = f"{seen.depart[0]}/{seen.depart[1]}" if seen.depart else "-"
            lines.append(f"\n  {cycle:<6} {text:<13} {entry:<14} {extracts.get(cycle, '-')!s:<14} "
                         f"{seen.credit if seen.credit is not None else '-'!s:<14} {depart}")
        return "".join(lines)

    def _depart_text(self, depart):
        if depart is None:
            return "none"
        flow, seq, slot, length, adt = depart
        return f"flow {flow} seq {seq} ADT {adt}"

    def _context(self, expected, seen):
        flows = {expected.credit, seen.credit, expected.overdue, seen.count}
        if expected.depart is not None:
            flows.add(expected.depart.flow)
        if seen.depart is not None:
            flows.add(seen.depart[0])
        lines = []
        test = self.model.cycle - 1 - ENTRY_TO_CREDIT
        self.failure_cycle = test
        places = ", ".join(f"{entry.flow} in the {entry.place} from cycle {entry.cycle} due "
                           f"{entry.due}" for entry in self.model.scheduled())
        root = self.model.last_root
        lines.append(f"\n  model scheduler after cycle {self.model.cycle - 1}: "
                     f"{places or 'empty'}, root {root.flow if root else 'none'}")
        use = self.model.stage.get(test)
        lines.append(f"\n  model test cycle {test}: "
                     + (f"{use[0]} of flow {use[1]}" if use else "free"))
        for flow in sorted(f for f in flows if f is not None):
            entries = [e for e in self.model.entries if e.flow == flow][-2:]
            departs = [d for d in self.model.departures if d.flow == flow][-2:]
            lines.append(f"\n  flow {flow}: model entries "
                         + ", ".join(f"seq {e.packet.ext_seq} cycle {e.cycle} by {e.path} "
                                     f"into the {e.place} ET {e.eligible} due {e.due}"
                                     for e in entries)
                         + "; extractions "
                         + ", ".join(f"seq {d.ext_seq} cycle {d.extract_cycle}" for d in departs))
            state = self.model.flows[flow]
            if state.buffered is not None:
                lines.append(f"; seq {state.buffered.ext_seq} released at "
                             f"{state.buffered.release_time} waits for the {state.waiting}, "
                             f"max{{release, G}} = {self.model._eligible_time(state)}")
            queued = [event for _, event in self.model.events if event.flow == flow]
            if queued:
                lines.append(f"; queued events {queued}")
        return "".join(lines)

    def _check_departure(self, departure):
        params = self.sources[departure.flow].params
        frame = self.model.frame_length(departure.flow, departure.length)
        peak, sustained = self.checkers.setdefault(
            departure.flow, (GcraChecker(params.rate_x, 0), GcraChecker(params.rate_t, params.tau)))
        peak.check(departure.adt, frame)
        sustained.check(departure.adt, frame)
        assert not peak.violations and not sustained.violations, \
            f"flow {departure.flow} breaks GCRA at {departure.adt}"
        # A queue packet leaves from ET + lambda, a register packet after G + lambda
        hold = departure.entry.hold
        assert hold is None or departure.adt >= hold, \
            f"flow {departure.flow} left at {departure.adt} before {hold}"
        self.departures.append(departure)

    # -------------------------------------------------------------------------
    # Running
    # -------------------------------------------------------------------------

    async def run(self, cycles):
        for _ in range(cycles):
            await self.step()

    def busy(self):
        if self.params or self.commands or self.script:
            return True
        if any(source.offers for source in self.sources.values() if source.enabled):
            return True
        if any(inputs.release is not None for inputs in self.inputs[self.model.cycle:]):
            return True
        return not self.model.idle()

    async def drain(self, limit=400000):
        for _ in range(limit):
            await self.step()
            if not self.busy():
                break
        else:
            raise AssertionError(f"traffic not drained within {limit} cycles")
        await self.run(40)
        self.check()
        assert self.model_frees == self.seen_frees, (self.model_frees, self.seen_frees)
        assert self.model_done == self.seen_done, (self.model_done, self.seen_done)

    def flow_departures(self, flow):
        return [d for d in self.departures if d.flow == flow]


def report(dut, text):
    dut._log.info(text)


async def started(dut, **options):
    env = CycleEnv(dut, **options)
    await env.start()
    return env


async def setup_flows(env, flows):
    for flow, params in flows.items():
        env.configure(flow, params)
        env.enable(flow)
    await env.run(12 + len(flows))


def cycle_test(function):
    """A cocotb test that also fails on a mismatch still waiting for its report cycle."""
    @functools.wraps(function)
    async def checked(dut):
        OPENED.clear()
        await function(dut)
        for env in OPENED:
            env.check()
    return cocotb.test(checked)


# =============================================================================
# Entry, due dates and order
# =============================================================================


@cycle_test
async def first_packets_and_delta(dut):
    """First packets and packets after an idle gap get due = ET + delta."""
    env = await started(dut, seed=31)
    flows = {
        0: shaping(10 * 1000, 1000, 100000, peak=Fraction(1, 5)),
        1: shaping(10 * 1000, 1000, 500, peak=Fraction(1, 5)),
        2: shaping(10 * 1000, 1000, 5000, peak=Fraction(6, 5)),
        3: shaping(Fraction(7, 5) * 200, 200, 3000, peak=Fraction(1, 4), class_two=1, vlan_en=1),
    }
    await setup_flows(env, flows)
    for flow in flows:
        env.offer(flow, 1000)
    await env.drain()
    env.skip = env.now + 50000
    for flow in flows:
        env.offer(flow, 600)
    await env.drain()
    for flow, params in flows.items():
        for departure in env.flow_departures(flow):
            entry = departure.entry
            assert entry.idd == datasheet_delta(params), (flow, entry.idd)
    assert [datasheet_delta(params) for params in flows.values()][:3] == [8001, 500, 0]


@cycle_test
async def equal_due_dates(dut):
    """Equal due dates leave in entry order, whatever the flow numbers."""
    env = await started(dut, seed=32, steps=[2])
    order = [9, 4, 7, 1]
    flows = {flow: shaping(100 * 1000, 1000, 400 - 2 * index)
             for index, flow in enumerate(order)}
    await setup_flows(env, flows)
    base = env.cycle + 5
    env.hold_until = base + 40
    for index, flow in enumerate(order):
        env.release_at(base + index, flow, 986)
    await env.drain()
    dues = [env.flow_departures(flow)[0].entry.due for flow in order]
    report(dut, f"due dates {dues}, departure order {[d.flow for d in env.departures]}")
    assert len(set(dues)) == 1, dues
    assert [d.flow for d in env.departures] == order


@cycle_test
async def same_release_time(dut):
    """Packets of four flows with one release time: entry order, then equal deltas by entry."""
    env = await started(dut, seed=53, steps=[2])
    order = [9, 4, 7, 1]
    flows = {flow: shaping(100 * 1000, 1000, 400) for flow in order}
    await setup_flows(env, flows)
    seen = {}
    for ahead in (40, 300):
        # Idle long enough that G and TDT lie before the release time
        env.skip = env.now + 400_000
        await env.run(2)
        base = env.cycle + 2
        release_time = env.now + 2 * (2 + 10) + ahead
        # The egress holds until every packet has entered
        env.hold_until = base + 12 + (2 * 12 + ahead) // 2 + 40
        for index, flow in enumerate(order):
            env.release_at(base + index, flow, 986, release_time=release_time)
        await env.drain()
        entries = sorted((env.flow_departures(flow)[-1].entry for flow in order),
                         key=lambda entry: entry.cycle)
        departed = [d.flow for d in env.departures[-len(order):]]
        seen[ahead] = [entry.flow for entry in entries]
        report(dut, f"release time {ahead} ns after the tests: entered in flow order "
                    f"{seen[ahead]} at {[entry.eligible - release_time for entry in entries]} ns "
                    f"after the release time by {[entry.path for entry in entries]}, "
                    f"departed {departed}")
        # Section 12.1: no entry before the release time. Section 12.3: equal
        # deltas give due dates in entry order, so they leave in that order.
        assert all(entry.eligible >= release_time for entry in entries), entries
        assert all(entry.idd == datasheet_delta(flows[entry.flow]) for entry in entries), entries
        assert departed == seen[ahead], (departed, seen[ahead])
    # The datasheet leaves the order of waiting packets free; the test shows
    # that neither the release order nor the flow order is kept in general
    report(dut, f"entry orders {seen}; release order {order}")


@cycle_test
async def delta_case_tie_break(dut):
    """An idle flow's packet with due = ET + delta against due dates 1 ns apart."""
    env = await started(dut, seed=33, steps=[2])
    idle = shaping(2000, 500, 300)
    flows = {20: idle}
    for offset, flow in zip((-1, 0, 1), (21, 22, 23)):
        # Released one cycle after flow 20, so ET is 2 ns later
        flows[flow] = shaping(100 * 1000, 500, datasheet_delta(idle) - 2 + offset)
    await setup_flows(env, flows)
    env.release_at(env.cycle + 2, 20, 486)
    await env.drain()
    for offset, flow in zip((-1, 0, 1), (21, 22, 23)):
        # Idle long enough that TDT lies before the next eligible time
        env.skip = env.now + 20000
        env.hold_until = env.cycle + 60
        base = env.cycle + 4
        env.release_at(base, 20, 486)
        env.release_at(base + 1, flow, 486)
        await env.drain()
        first, second = env.departures[-2:]
        entry = env.flow_departures(20)[-1].entry
        other = env.flow_departures(flow)[-1].entry
        assert entry.idd == datasheet_delta(idle) and entry.path == "release", entry
        assert other.due - entry.due == offset, (other.due, entry.due)
        expected = [flow, 20] if offset < 0 else [20, flow]
        assert [first.flow, second.flow] == expected, (offset, first.flow, second.flow)


@cycle_test
async def class_one_first(dut):
    """Class I leaves before class II even with a later due date."""
    env = await started(dut, seed=34)
    flows = {
        2: shaping(100 * 1000, 1000, 50, class_two=1),
        3: shaping(100 * 1000, 1000, 5000),
        4: shaping(100 * 1000, 1000, 60, class_two=1),
    }
    await setup_flows(env, flows)
    base = env.cycle + 4
    env.hold_until = base + 40
    for index, flow in enumerate(flows):
        env.release_at(base + index, flow, 986)
    await env.drain()
    dues = {d.flow: d.entry.due for d in env.departures}
    assert dues[2] < dues[3] and dues[4] < dues[3]
    assert [d.flow for d in env.departures] == [3, 2, 4]


# =============================================================================
# Departure feedback
# =============================================================================


@cycle_test
async def release_after_departure(dut):
    """The next packet released at every offset around its predecessor's extraction."""
    env = await started(dut, seed=35, port_rate=rate(Fraction(1, 64)), steps=[2])
    flows = {flow: shaping(Fraction(1, 2) * 100, 100, 100000, peak=Fraction(1, 2))
             for flow in range(40, 64)}
    await setup_flows(env, flows)
    for index, flow in enumerate(flows):
        # The first packet leaves in the cycle ready rises, c = start + 40
        start = env.cycle + 2
        extract = start + 40
        env.hold_until = extract
        env.release_at(start, flow, 86)
        env.release_at(extract - 16 + index, flow, 86)
        await env.drain()
        first, second = env.flow_departures(flow)
        report(dut, f"second release at c{extract - 16 + index - first.extract_cycle:+d}: "
                    f"entry at c{second.entry.cycle - first.extract_cycle:+d} "
                    f"by {second.entry.path}, extraction at "
                    f"c{second.extract_cycle - first.extract_cycle:+d}")


@cycle_test
async def backlogged_flow_spacing(dut):
    """A backlogged flow whose packets are eligible at once: one per 13 cycles."""
    env = await started(dut, seed=36, port_rate=rate(Fraction(1, 64)), overhead=0)
    flows = {5: shaping(Fraction(1, 5), 100, 100000, peak=Fraction(1, 2))}
    await setup_flows(env, flows)
    for _ in range(60):
        env.offer(5, 86)
    env.playout_delay = (1, 1)
    await env.drain()
    spacing = [b.extract_cycle - a.extract_cycle
               for a, b in zip(env.departures[4:], env.departures[5:])]
    report(dut, f"extraction spacing of one flow: {sorted(set(spacing))} cycles")
    # Entry, credit 2 cycles later, RELEASE one cycle after that and its
    # test 10 cycles later, each packet leaving 2 cycles after its entry
    assert set(spacing) == {13}


@cycle_test
async def release_after_timer_entry(dut):
    """A release tested just after a timer entry, behind a release that waits for G."""
    env = await started(dut, seed=52, steps=[2])
    offsets = range(-3, 4)
    flows = {}
    for index in range(len(offsets)):
        flows[100 + 3 * index] = shaping(1000, 1000, 0)
        flows[101 + 3 * index] = shaping(100 * 1000, 1000, 0)
        flows[102 + 3 * index] = shaping(1000, 1000, 100000)
    await setup_flows(env, flows)
    for index, offset in enumerate(offsets):
        timed, waiting, fresh = 100 + 3 * index, 101 + 3 * index, 102 + 3 * index
        env.release_at(env.cycle + 2, timed, 986)
        env.release_at(env.cycle + 3, waiting, 986)
        await env.drain()

        # The timed flow's next packet enters from the timer near the first
        # cycle with now >= G, and the waiting flow's next one fails its test
        # there
        env.release_at(env.cycle + 1, timed, 986)
        g = env.model.flows[timed].g
        timer_cycle = env.cycle + (g - env.now) // 2
        env.release_at(timer_cycle - 10 + offset, waiting, 986)
        env.release_at(timer_cycle - 9 + offset, fresh, 986)
        await env.run(timer_cycle + 30 - env.cycle)
        env.disable(waiting)
        await env.drain()
        timer_entry = env.flow_departures(timed)[-1].entry
        fresh_entry = env.flow_departures(fresh)[-1].entry
        report(dut, f"timer entry in cycle {timer_entry.cycle}, fresh release tested in "
                    f"{timer_cycle + 1 + offset}, entered in {fresh_entry.cycle}")


# =============================================================================
# Bypass registers
# =============================================================================


# 4 ns for a 1,000-byte frame, so the pacer never holds an extraction
FAST_PORT = rate(Fraction(1, 256))


async def settled(env):
    """Run until every command has been tested, so a RELEASE is tested 10 cycles on."""
    while env.commands or env.model.events or any(
            inputs.release is not None for inputs in env.inputs[env.model.cycle:]):
        await env.step()


async def entered_together(env, flows, ready_after, frozen=None):
    """First packets of the flows, released in successive cycles with the egress held.

    The egress is ready from ready_after cycles after the first entry. When
    frozen is given, now does not advance into the entry cycle of that index.
    """
    await settled(env)
    base = env.cycle + 2
    for index, flow in enumerate(flows):
        env.release_at(base + index, flow, 986)
    first_entry = base + RELEASE_TO_TEST
    env.hold_until = first_entry + ready_after
    if frozen is not None:
        await env.run(first_entry + frozen - env.cycle)
        steps = env.steps
        env.steps = [0]
        await env.step()
        env.steps = steps
    await env.drain()
    entries = [env.flow_departures(flow)[-1].entry for flow in flows]
    assert [entry.cycle for entry in entries] == [first_entry + index
                                                  for index in range(len(flows))], entries
    return entries


def departure_order(env, flows):
    departures = sorted((d for d in env.departures if d.flow in flows),
                        key=lambda departure: departure.extract_cycle)
    return [d.flow for d in departures], [d.extract_cycle for d in departures]


@cycle_test
async def buffered_pair_spacing(dut):
    """The two buffered packets of a flow leave 6 cycles apart at 128-byte frames."""
    env = await started(dut, seed=61, port_rate=rate(Fraction(8, 100)), overhead=24)
    flow = 5
    await setup_flows(env, {flow: shaping(5, 128, 100000)})
    await settled(env)
    base = env.cycle + 2
    env.release_at(base, flow, datagram(128, env.sources[flow].params))
    env.release_at(base + 1, flow, datagram(128, env.sources[flow].params))
    env.hold_until = base + 30
    await env.drain()
    first, second = env.flow_departures(flow)
    report(dut, f"entries into {first.entry.place} and {second.entry.place} by "
                f"{second.entry.path}, extractions {second.extract_cycle - first.extract_cycle} "
                f"cycles and {second.adt - first.adt} ns apart")
    assert first.entry.register == 0 and second.entry.register == 0
    assert second.entry.path == "feedback"
    assert second.extract_cycle - first.extract_cycle == 6


@cycle_test
async def registers_full(dut):
    """Two registers taken, so two more packets enter the queue; the root after a pop leaves."""
    env = await started(dut, seed=62, port_rate=FAST_PORT, overhead=0, steps=[2])
    flows = {10: 3000, 11: 4000, 12: 1000, 13: 2000}
    await setup_flows(env, {flow: shaping(100 * 1000, 1000, tau) for flow, tau in flows.items()})
    entries = await entered_together(env, list(flows), 30)
    order, cycles = departure_order(env, flows)
    report(dut, f"places {[entry.place for entry in entries]}, departures {order} in cycles "
                f"{cycles}")
    assert [entry.register for entry in entries] == [0, 1, None, None]
    assert order == [12, 13, 10, 11]
    # Flow 13 is shown 4 cycles after the pop of flow 12 and leaves in that cycle
    assert [b - a for a, b in zip(cycles, cycles[1:])] == [4, 4, 4]


@cycle_test
async def bypass_due_against_root(dut):
    """A register packet due after the root's, then one due before it."""
    env = await started(dut, seed=63, steps=[2])
    rounds = [({20: 3000, 21: 4000, 22: 1000}, [22, 20, 21]),
              ({23: 500, 24: 4000, 25: 1000}, [23, 25, 24])]
    await setup_flows(env, {flow: shaping(100 * 1000, 1000, tau)
                            for flows, _ in rounds for flow, tau in flows.items()})
    for flows, expected in rounds:
        entries = await entered_together(env, list(flows), 30)
        order, cycles = departure_order(env, flows)
        report(dut, f"places {[entry.place for entry in entries]}, dues "
                    f"{[entry.due for entry in entries]}, departures {order}")
        assert [entry.register for entry in entries] == [0, 1, None]
        assert order == expected


@cycle_test
async def bypass_peak_hold(dut):
    """A register packet held until now reaches G + lambda of RATE_X."""
    env = await started(dut, seed=64, port_rate=rate(Fraction(1, 64)), overhead=0, steps=[2])
    flow = 30
    params = shaping(48, 128, 100000, peak=Fraction(1, 2))
    await setup_flows(env, {flow: params})
    await settled(env)
    base = env.cycle + 2
    env.release_at(base, flow, datagram(128, params))
    env.release_at(base + 1, flow, datagram(128, params))
    env.hold_until = base + 30
    await env.drain()
    first, second = env.flow_departures(flow)
    peak = math.ceil(Fraction(128 * params.rate_x, ONE))
    report(dut, f"second packet entered {second.entry.cycle - first.extract_cycle} cycles after "
                f"the first extraction into {second.entry.place}, left "
                f"{second.extract_cycle - first.extract_cycle} cycles and "
                f"{second.adt - first.adt} ns after it, peak spacing {peak} ns")
    assert peak == 24
    assert second.entry.register == 0 and second.entry.path == "feedback"
    assert second.entry.hold == first.adt + peak
    # now of cycle c + 12 reaches G + lambda, and the extraction falls in that cycle
    assert second.extract_cycle - first.extract_cycle == 12
    assert second.adt - first.adt == peak


@cycle_test
async def root_change(dut):
    """A register packet leaves in the cycle a new root is first shown."""
    env = await started(dut, seed=65, port_rate=FAST_PORT, overhead=0, steps=[2])
    # A root where none was shown, then a root in place of another
    rounds = [{40: 3000, 41: 500, 42: 1000}, {43: 3000, 44: 500, 45: 2000, 46: 1000}]
    await setup_flows(env, {flow: shaping(100 * 1000, 1000, tau)
                            for flows in rounds for flow, tau in flows.items()})
    for flows in rounds:
        last = list(flows)[-1]
        # The egress turns ready in the cycle that shows the last queue packet
        entries = await entered_together(env, list(flows), len(flows) - 1 + ENTRY_TO_ROOT)
        order, cycles = departure_order(env, flows)
        shown = entries[-1].shown
        report(dut, f"flow {last} shown at the root in cycle {shown}, departures {order} in "
                    f"cycles {cycles}")
        assert entries[1].register == 1 and entries[-1].register is None
        assert order[:2] == [list(flows)[1], last]
        assert cycles[0] == shown


@cycle_test
async def class_two_in_register(dut):
    """Class II packets in the registers leave after a class I root due later."""
    env = await started(dut, seed=66, steps=[2])
    flows = {50: (100, 1), 51: (200, 1), 52: (5000, 0)}
    await setup_flows(env, {flow: shaping(100 * 1000, 1000, tau, class_two=klass)
                            for flow, (tau, klass) in flows.items()})
    entries = await entered_together(env, list(flows), 30)
    order, _ = departure_order(env, flows)
    report(dut, f"dues {[entry.due for entry in entries]}, departures {order}")
    assert [entry.register for entry in entries] == [0, 1, None]
    assert order == [52, 50, 51]


@cycle_test
async def equal_keys_register_and_root(dut):
    """Equal keys in a register and at the root leave in flow order."""
    env = await started(dut, seed=67, steps=[2])
    # The second and third entries see the same now, so due and IDD are equal
    rounds = [({60: 6000, 67: 1000, 62: 1000}, [62, 67, 60]),
              ({63: 6000, 64: 1000, 69: 1000}, [64, 69, 63])]
    await setup_flows(env, {flow: shaping(100 * 1000, 1000, tau)
                            for flows, _ in rounds for flow, tau in flows.items()})
    for flows, expected in rounds:
        entries = await entered_together(env, list(flows), 30, frozen=2)
        order, _ = departure_order(env, flows)
        report(dut, f"places {[entry.place for entry in entries]}, keys "
                    f"{[(entry.due, entry.idd) for entry in entries]}, departures {order}")
        assert [entry.register for entry in entries] == [0, 1, None]
        assert (entries[1].due, entries[1].idd) == (entries[2].due, entries[2].idd)
        assert order == expected


async def released(env, releases, ready_after):
    """RELEASEs at cycle offsets, the egress held until ready_after cycles past the first test.

    Returns the cycle in which the first RELEASE is tested.
    """
    await settled(env)
    base = env.cycle + 2
    for offset, flow, length in releases:
        env.release_at(base + offset, flow, length)
    first_test = base + RELEASE_TO_TEST
    env.hold_until = first_test + ready_after
    return first_test


def extractions(env, flows, first_test):
    order, cycles = departure_order(env, flows)
    return list(zip(order, [cycle - first_test for cycle in cycles]))


@cycle_test
async def held_register_passed(dut):
    """A register packet held for G + lambda lets the root and the other register go."""
    env = await started(dut, seed=68, port_rate=FAST_PORT, overhead=0, steps=[2])
    held, other, root = 70, 71, 72
    flows = {held: FlowParams(rate_x=rate(Fraction(26, 1024)), rate_t=rate(Fraction(100, 1024)),
                              tau=100000, nominal_len=1024),
             other: shaping(100 * 1000, 1000, 6000), root: shaping(100 * 1000, 1000, 5000)}
    await setup_flows(env, flows)
    first_test = await released(env, [(0, held, 1010), (1, held, 1010), (2, other, 986),
                                      (3, root, 986)], 30)

    # The egress takes the first departure and is then not ready until two
    # cycles after the flow's second packet has entered register 0
    ready = first_test + 30
    await env.run(ready + 3 - env.cycle)
    env.hold_until = ready + 6
    await env.drain()
    first, second = env.flow_departures(held)
    seen = extractions(env, flows, first_test)
    report(dut, f"held packet in {second.entry.place} until ADT + {second.entry.hold - first.adt} "
                f"ns, extractions (flow, cycle) {seen}")
    assert second.entry.register == 0 and second.entry.path == "feedback"
    assert second.entry.hold == first.adt + 26
    assert second.entry.due < min(env.flow_departures(flow)[0].entry.due for flow in (other, root))
    assert seen == [(held, 30), (root, 36), (other, 40), (held, 44)]


@cycle_test
async def register_waits_for_queue(dut):
    """A register packet that entered after a queue entry waits for q + 11."""
    env = await started(dut, seed=69, port_rate=FAST_PORT, overhead=0, steps=[2])
    # Flow 83 takes register 0, freed by flow 80 in its own entry cycle, one
    # cycle after flow 82 entered the queue. It comes first, but only from q + 11.
    flows = {80: 1000, 81: 3000, 82: 2000, 83: 500}
    await setup_flows(env, {flow: shaping(100 * 1000, 1000, tau) for flow, tau in flows.items()})
    entries = await entered_together(env, list(flows), 3)
    first_test = entries[0].cycle
    seen = extractions(env, flows, first_test)
    report(dut, f"places {[entry.place for entry in entries]}, extractions (flow, cycle) {seen}")
    assert [entry.register for entry in entries] == [0, 1, None, 0]
    assert seen == [(80, 3), (81, 7), (83, 13), (82, 17)]


@cycle_test
async def bypass_exact_hold(dut):
    """The hold of a buffered pair ends with now of the extraction cycle at G + lambda."""
    env = await started(dut, seed=70, port_rate=rate(Fraction(8, 100)), overhead=24, steps=[2])
    # ceil(L x RATE_X) of 11 and 12 ns at 128-byte frames, reached by now of
    # the sixth cycle after the first extraction (ADT + 12)
    peaks = {90: Fraction(21, 256), 91: Fraction(24, 256)}
    flows = {flow: FlowParams(rate_x=rate(peak), rate_t=rate(Fraction(48, 256)), tau=100000,
                              nominal_len=128) for flow, peak in peaks.items()}
    await setup_flows(env, flows)
    for flow, params in flows.items():
        length = datagram(128, params)
        await released(env, [(0, flow, length), (1, flow, length)], 20)
        await env.drain()
        first, second = env.flow_departures(flow)
        peak = math.ceil(128 * peaks[flow])
        report(dut, f"G + lambda = ADT + {peak} ns: second packet "
                    f"{second.extract_cycle - first.extract_cycle} cycles and "
                    f"{second.adt - first.adt} ns after the first")
        assert second.entry.register == 0 and second.entry.path == "feedback"
        assert second.entry.hold == first.adt + peak
        assert second.extract_cycle - first.extract_cycle == 6


@cycle_test
async def register_entry_guard(dut):
    """No extraction two cycles after a register entry when the root changed in between."""
    env = await started(dut, seed=71, port_rate=FAST_PORT, overhead=0, steps=[2])
    # Root hidden after a pop, then shown: flow 104 enters in 26 and is a
    # candidate that comes first in 28, where flow 103 is shown again.
    # Root replaced: flow 108, due before flow 107, is shown in 13, and flow
    # 109, which entered in 11, is no candidate before q + 11 = 14.
    rounds = [({100: 1000, 101: 6000, 102: 2000, 103: 3000, 104: 500}, 26, 20,
               [(100, 20), (102, 24), (104, 29), (103, 33), (101, 37)]),
              ({105: 1000, 106: 2000, 107: 4000, 108: 3000, 109: 500}, 11, 9,
               [(105, 9), (109, 14), (106, 18), (108, 22), (107, 26)])]
    await setup_flows(env, {flow: shaping(100 * 1000, 1000, tau)
                            for flows, *_ in rounds for flow, tau in flows.items()})
    for flows, late, ready_after, expected in rounds:
        order = list(flows)
        releases = [(index, flow, 986) for index, flow in enumerate(order[:-1])]
        releases.append((late, order[-1], 986))
        first_test = await released(env, releases, ready_after)
        await env.drain()
        entry = env.flow_departures(order[-1])[0].entry
        seen = extractions(env, flows, first_test)
        report(dut, f"flow {order[-1]} entered {entry.place} in {entry.cycle - first_test}, "
                    f"extractions (flow, cycle) {seen}")
        assert entry.cycle == first_test + late and entry.register == 0
        assert seen == expected


# =============================================================================
# Traffic
# =============================================================================


def entry_paths(env):
    paths = {}
    for entry in env.model.entries:
        paths[entry.path] = paths.get(entry.path, 0) + 1
    return paths


def random_params(rng, class_two=None):
    frame = rng.randrange(100, 1500)
    period = Fraction(rng.randrange(40, 3000))
    tau = rng.choice([0, 5, 40, 300, 2000, 20000])
    klass = rng.randrange(2) if class_two is None else class_two
    return shaping(period, frame, tau, peak=Fraction(rng.randrange(10, 100), 100),
                   class_two=klass, vlan_en=rng.randrange(2))


async def random_run(dut, seed, flows=24, packets=30, stall_rate=0.2, free_rate=0.7, now=1000):
    env = CycleEnv(dut, seed=seed)
    env.skip_idle = True
    env.stall_rate = stall_rate
    env.free_ready_rate = free_rate
    await env.start(now=now)
    rng = env.rng
    chosen = rng.sample(range(512), flows)
    await setup_flows(env, {flow: random_params(rng) for flow in chosen})
    for _ in range(packets):
        for flow in chosen:
            env.offer(flow, rng.randrange(40, 2049), arrival=env.now + rng.randrange(0, 40000))
    await env.drain()
    assert len(env.departures) == flows * packets
    paths = entry_paths(env)
    overdue = sum(d.overdue for d in env.departures)
    delays = env.timer_delays
    report(dut, f"seed {seed}: {len(env.departures)} departures, entries by path {paths}, "
                f"{overdue} overdue, timer entries up to {max(delays)} cycles (mean "
                f"{sum(delays) / len(delays):.1f}) after the first cycle they could enter")
    return env


@cycle_test
async def random_traffic_1(dut):
    """Random flows, lengths and arrivals with egress and FREE backpressure."""
    await random_run(dut, 41, packets=30 if LONG_RUN else 10)


@cycle_test
async def random_traffic_2(dut):
    """Random traffic across the 48-bit wrap of the time keys."""
    # Arrivals spread over 40 us, so the run crosses the wrap
    env = await random_run(dut, 42, packets=30 if LONG_RUN else 10, now=(1 << 48) - 30_000)
    assert env.now > 1 << 48, "the run ended before the wrap"


@cycle_test
async def random_traffic_3(dut):
    """Random traffic of many flows without egress stalls."""
    await random_run(dut, 43, flows=64, packets=10 if LONG_RUN else 4, stall_rate=0.0,
                     free_rate=1.0)


@cycle_test
async def backlogged_with_stalls(dut):
    """Every flow always has a packet waiting while the egress stalls."""
    env = await started(dut, seed=44, port_rate=rate(Fraction(1, 16)), overhead=20)
    env.stall_rate = 0.3
    rng = env.rng
    flows = {flow: random_params(rng) for flow in range(0, 512, 37)}
    await setup_flows(env, flows)
    for flow in flows:
        for _ in range(30):
            env.offer(flow, rng.randrange(40, 300))
    await env.drain()
    assert len(env.departures) == 30 * len(flows)
    report(dut, f"{len(env.departures)} departures, entries by path {entry_paths(env)}")


@cycle_test
async def disable_under_traffic(dut):
    """Flows disabled in mid-traffic while the merge holds FREEs back."""
    env = await started(dut, seed=45)
    env.free_ready_rate = 0.3
    env.stall_rate = 0.1
    rng = env.rng
    chosen = rng.sample(range(512), 12)
    flows = {flow: random_params(rng) for flow in chosen}
    for flow in chosen[:6]:
        flows[flow] = shaping(rng.randrange(2000, 6000), 1000, rng.choice([0, 500]))
    await setup_flows(env, flows)
    for flow in chosen:
        # The flows to be disabled are backlogged, so DISABLE finds a packet waiting for G
        spread = 0 if flow in chosen[:6] else 20000
        for _ in range(30):
            env.offer(flow, rng.randrange(40, 1500), arrival=env.now + rng.randrange(0, spread + 1))
    for flow in chosen[:6]:
        await env.run(rng.randrange(200, 1500))
        env.disable(flow)
    await env.drain()
    assert sorted(env.seen_done) == sorted(chosen[:6])
    assert len(env.seen_frees) >= 3
    report(dut, f"{len(env.seen_frees)} buffered packets freed by disables")


# =============================================================================
# Mixed random traffic
# =============================================================================

PORT_CHOICES = [(Fraction(1, 8), 24), (Fraction(1, 16), 20), (Fraction(1, 12), 0),
                (Fraction(3, 16), 8), (Fraction(1, 4), 24)]
RELEASE_OFFSETS = range(-10, 16)
ROUND_NS = 6000


def mixed_flows(rng, count):
    """Half of equal rates, a quarter of small even TAU for tied due dates, a quarter random."""
    chosen = rng.sample(range(512), count)
    shared = (rng.randrange(300, 2000), rng.randrange(200, 1400), rng.choice([40, 300, 5000]))
    flows = {}
    for index, flow in enumerate(chosen):
        klass = rng.randrange(2)
        if index % 2 == 0:
            period, frame, tau = shared
            flows[flow] = shaping(period, frame, tau, class_two=klass)
        elif index % 4 == 1:
            # An idle flow enters at due = ET + TAU, so entries a cycle apart can tie
            flows[flow] = shaping(rng.randrange(1000, 2500), 1000, 2 * rng.randrange(7),
                                  class_two=klass, vlan_en=rng.randrange(2))
        else:
            flows[flow] = random_params(rng, class_two=klass)
    return flows


def release_offsets(env):
    """Release cycle of each packet less the extraction cycle of the flow's previous packet."""
    extracted = {(d.flow, d.ext_seq): d.extract_cycle for d in env.model.departures}
    offsets = []
    for cycle, inputs in enumerate(env.inputs):
        release = inputs.release
        if isinstance(release, Release):
            previous = extracted.get((release.flow, release.ext_seq - 1))
            if previous is not None:
                offsets.append(cycle - previous)
    return offsets


def tied_due_dates(env):
    """Pairs of one class whose equal due dates sat in the scheduler together."""
    stays = {}
    for departure in env.model.departures:
        entry = departure.entry
        key = (entry.class_two, entry.due)
        stays.setdefault(key, []).append((entry.cycle, departure.extract_cycle))
    pairs = 0
    for spans in stays.values():
        spans.sort()
        for index, (_, leave) in enumerate(spans):
            pairs += sum(1 for enter, _ in spans[index + 1:] if enter < leave)
    return pairs


@cycle_test
async def random_mixed(dut):
    """Both classes, equal and tied rates, releases all around the loop, port changes."""
    # The short run needs 20 rounds to place a release at every offset
    rounds = 40 if LONG_RUN else 20
    env = CycleEnv(dut, seed=51, port_rate=rate(Fraction(1, 8)), overhead=24)
    env.playout_delay = (1, 26)
    env.after_departure = 0.5
    env.stall_rate = 0.05
    env.free_ready_rate = 0.8
    await env.start()
    rng = env.rng
    flows = mixed_flows(rng, 30)
    await setup_flows(env, flows)

    # Equal rates are backlogged, so their releases follow the credits and fall
    # all around the departure loop. Tied flows arrive together once a round.
    group = {flow: (0, 1, 0, 2)[index % 4] for index, flow in enumerate(flows)}
    start = env.now
    offered = 0
    for round_index in range(rounds):
        burst = start + ROUND_NS * (round_index + 1)
        for flow in flows:
            arrival = (start, burst, burst - rng.randrange(ROUND_NS))[group[flow]]
            for _ in range(2 if group[flow] == 0 else 1):
                env.offer(flow, rng.randrange(40, 1500), arrival=arrival)
                offered += 1

    # PORT_RATE and PORT_OVERHEAD writes while traffic runs
    writes = 0
    while env.busy():
        await env.run(rng.randrange(150, 700))
        port_rate, overhead = rng.choice(PORT_CHOICES)
        env.set_port(port_rate=rate(port_rate), overhead=overhead)
        writes += 1
    await env.drain()

    assert len(env.departures) == offered
    classes = {d.entry.class_two for d in env.departures}
    offsets = release_offsets(env)
    missing = [offset for offset in RELEASE_OFFSETS if offset not in offsets]
    pairs = tied_due_dates(env)
    report(dut, f"{len(env.departures)} departures of classes {sorted(classes)}, "
                f"{pairs} tied due dates in the scheduler, {writes} port writes, "
                f"releases {min(offsets)} to {max(offsets)} cycles after the previous "
                f"extraction (missing {missing}), entries by path {entry_paths(env)}")
    assert classes == {0, 1}
    assert pairs > 0, "no equal due dates met in the scheduler"
    assert not missing, f"no release {missing} cycles after the previous extraction"


# =============================================================================
# Port pacer
# =============================================================================


@cycle_test
async def saturated_port(dut):
    """Backlogged 128-byte frames fill the port at its full rate."""
    env = await started(dut, seed=46, port_rate=rate(Fraction(8, 100)), overhead=24)
    env.playout_delay = (1, 1)
    flows = {flow: shaping(Fraction(5, 2), 124, 100000) for flow in range(16)}
    await setup_flows(env, flows)
    env.hold_until = env.cycle + 80
    for flow in flows:
        for _ in range(40):
            env.offer(flow, 110)
    await env.drain()
    busy = env.departures[40:-40]
    span = busy[-1].adt - busy[0].adt
    used = sum(Fraction(env.port_rate * (124 + 24), ONE) for _ in busy[:-1])
    gaps = [b.adt - a.adt for a, b in zip(busy, busy[1:])]
    frame_time = float(Fraction(env.port_rate * 148, ONE))
    report(dut, f"port busy {float(used / span) * 100:.3f} % between departures, gaps "
                f"{min(gaps)} to {max(gaps)} ns for {frame_time:.2f} ns per frame, entries by "
                f"path {entry_paths(env)}")
    assert used / span >= Fraction(99, 100)


@cycle_test
async def port_rate_change(dut):
    """A PORT_RATE and PORT_OVERHEAD change applies from the next departure."""
    env = await started(dut, seed=49, port_rate=rate(1), overhead=24, steps=[2])
    flows = {flow: shaping(20000, 500, 100000) for flow in (1, 2, 3)}
    await setup_flows(env, flows)
    start = env.cycle + 2
    env.hold_until = start + 60
    for index, flow in enumerate(flows):
        env.release_at(start + index, flow, 486)
    # Every packet is in the scheduler when the port changes, 30 cycles before
    # the first extraction
    await env.run(30)
    env.set_port(port_rate=rate(Fraction(1, 2)), overhead=40)
    await env.drain()
    gaps = [b.adt - a.adt for a, b in zip(env.departures, env.departures[1:])]
    report(dut, f"departure gaps {gaps} ns")


# =============================================================================
# Regulator timer and long-run rate
# =============================================================================


async def lone_flow(env, flow, params, frame, count, skip=True):
    """count backlogged packets of one flow; time jumps to shortly before each G."""
    env.configure(flow, params)
    env.enable(flow)
    for _ in range(count):
        env.offer(flow, datagram(frame, params))
    while env.busy():
        await env.step()
        waits = [w for w in env.model.timer_waits() if w.flow == flow]
        if skip and waits and waits[0].eligible - env.now > 400:
            env.skip = waits[0].eligible - 200
    await env.run(40)
    return env.flow_departures(flow)


@cycle_test
async def timer_granularity(dut):
    """A lone flow that waits for G departs less than 33 ns after G + lambda."""
    worst = 0
    for pattern in ("realistic", "random"):
        env = CycleEnv(dut, seed=47, port_rate=rate(Fraction(1, 64)), overhead=0)
        if pattern == "random":
            rng = random.Random(7)
            env.steps = [rng.choice([2, 2, 2, 3]) for _ in range(997)]
        await env.start(clock=pattern == "realistic")
        flow = 40
        for period in range(31, 160, 3 if LONG_RUN else 9):
            params = shaping(Fraction(period) + Fraction(1, 7), 500, 60, peak=Fraction(1, 4))
            departures = await lone_flow(env, flow, params, 500, 12, skip=False)
            for departure in departures[1:]:
                entry = departure.entry
                if entry.path == "timer":
                    late = departure.adt - entry.earliest - LAMBDA_NS
                    worst = max(worst, late)
                    assert late < GRANULARITY_NS, (flow, entry.earliest, departure.adt)
            env.disable(flow)
            await env.run(40)
            flow += 1
    report(dut, f"packets that waited for G leave at most {worst} ns after G + lambda")


RATES = [1_000_000, 10_000_000, 100_000_000, 1_000_000_000, 10_000_000_000, 100_000_000_000]
TARGET_PPM = Fraction(1, 100)
RATE_FRAME = 1250
RATE_TAU = 34
RATE_FILE = "long_run_rate.txt"


def rate_text(bits):
    for scale, unit in ((10**9, "Gb/s"), (10**6, "Mb/s")):
        if bits >= scale:
            return f"{bits // scale} {unit}"
    return f"{bits} b/s"


def ppm(value):
    return float(value * 10**6)


def schedule_band(departures, period):
    """Departure less the exact schedule from the first departure, over each half of the run."""
    first = departures[0].adt
    offsets = [d.adt - first - index * period for index, d in enumerate(departures)]
    half = len(offsets) // 2
    return [(min(part), max(part)) for part in (offsets[:half], offsets[half:])]


@cycle_test
async def long_run_rate(dut):
    """A lone backlogged flow keeps a fixed offset to its exact schedule, 1 Mb/s to 100 Gb/s."""
    count = 2000 if LONG_RUN else 200
    env = await started(dut, seed=48, port_rate=rate(Fraction(1, 32)), overhead=24)
    lines = [f"Long-run rate of one uncontended flow, {RATE_FRAME}-byte frames, TAU {RATE_TAU} ns",
             f"{'Rate':<10} {'Departures':>10} {'Span (s)':>12} {'Band (ns)':>24} "
             f"{'Drift (ppm)':>12} {'Resolution (ppm)':>17} {'14.32 error (ppm)':>18}"]
    failures = []
    for index, bits in enumerate(RATES):
        flow = 100 + index
        params = FlowParams(rate_x=rate_for_bps(bits * 4), rate_t=rate_for_bps(bits),
                            tau=RATE_TAU, nominal_len=RATE_FRAME)
        departures = await lone_flow(env, flow, params, RATE_FRAME, count)
        env.disable(flow)
        await env.run(40)

        # The first departure starts the recursion, so the schedule starts at the second
        settled = departures[1:]
        requested = Fraction(8_000_000_000, bits)
        configured = Fraction(params.rate_t, ONE)
        period = RATE_FRAME * configured
        span = settled[-1].adt - settled[0].adt
        (low_first, high_first), (low_second, high_second) = schedule_band(settled, period)
        half_time = (len(settled) // 2) * period
        drift = (low_second + high_second - low_first - high_first) / 2 / half_time
        # Departures fall on whole ns, so a smaller shift of the band cannot show
        resolution = 1 / half_time
        quantization = requested / configured - 1
        resets = sum(d.tdt_reset for d in settled)
        low, high = min(low_first, low_second), max(high_first, high_second)
        lines.append(f"{rate_text(bits):<10} {len(settled):>10} {span / 1e9:>12.6f} "
                     f"{f'{float(low):+.6f} to {float(high):+.6f}':>24} "
                     f"{ppm(drift):>+12.6f} {ppm(resolution):>17.6f} {ppm(quantization):>+18.6f}")
        report(dut, f"{rate_text(bits)}: band {float(low_first):+.6f} to {float(high_first):+.6f} "
                    f"ns, then {float(low_second):+.6f} to {float(high_second):+.6f} ns, drift "
                    f"{ppm(drift):+.6f} ppm over {span / 1e9:.6f} s, 14.32 error "
                    f"{ppm(quantization):+.6f} ppm, TDT resets {resets}")
        if resets:
            failures.append(f"{rate_text(bits)}: {resets} TDT resets")
        if high - low >= GRANULARITY_NS:
            failures.append(f"{rate_text(bits)}: band {float(high - low):.3f} ns wide")
        if abs(drift) > TARGET_PPM / 10**6:
            failures.append(f"{rate_text(bits)}: drift {ppm(drift):+.6f} ppm")
        if abs(quantization) > TARGET_PPM / 10**6:
            failures.append(f"{rate_text(bits)}: 14.32 error {ppm(quantization):+.6f} ppm")

    Path(RATE_FILE).write_text("\n".join(lines) + "\n")
    assert not failures, "; ".join(failures)
