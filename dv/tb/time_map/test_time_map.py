# =============================================================================
# test_time_map.py : time map against exact rational arithmetic
# =============================================================================

import math
import os
import random
from collections import deque
from dataclasses import dataclass
from fractions import Fraction
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import ReadOnly, RisingEdge, Timer

from time_map_ref import ADVANCE_LIMIT, FRAC_BITS, JUMP_LIMIT, TS_MOD, TimeMapRef, quantize_tick

ROOT = Path(__file__).resolve().parents[3]
HERE = Path(__file__).resolve().parent

PAYLOAD_W = 32

# Watchdogs on waits for the design, in cycles. Initialization must finish
# within 16,384 cycles of reset (doc/interface.rst, Section 15).
INIT_CYCLES = 16_384
READY_CYCLES = 10_000

NS_PER_HOUR = 3_600_000_000_000
SYS_WRAP = 1 << 48


# =============================================================================
# Testbench
# =============================================================================

@dataclass
class Event:
    flow: int
    kind: str  # "map", "clear" or "pass"
    ts: int = 0
    arrival: int = 0
    anchor: bool = False
    tag: int = 0


class TimeMapBench:
    def __init__(self, dut, seed, ready_rate=1.0, idle_rate=0.0):
        self.dut = dut
        self.rng = random.Random(seed)
        self.ready_rate = ready_rate
        self.idle_rate = idle_rate
        self.ref = TimeMapRef()
        self.params = {}
        self.limit = 0
        self.expected = deque()
        self.received = 0
        self.jumps = 0
        self.tag = 0
        self.results = []

    async def start(self, limit):
        dut = self.dut
        self.limit = limit
        dut.rst_ni.set(Immediate(0))
        dut.clk_i.set(Immediate(0))
        dut.map_limit_i.value = limit
        dut.param_valid_i.value = 0
        dut.in_valid_i.value = 0
        dut.out_ready_i.value = 0
        await Timer(1, unit="ns")
        cocotb.start_soon(Clock(dut.clk_i, 2, unit="ns").start())
        for _ in range(4):
            await RisingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        for _ in range(INIT_CYCLES):
            if dut.init_done_o.value:
                break
            await RisingEdge(dut.clk_i)
        else:
            raise AssertionError(f"init_done_o not set within {INIT_CYCLES} cycles of reset")
        cocotb.start_soon(self._monitor())

    async def set_params(self, flow, tick_raw, delay):
        dut = self.dut
        self.params[flow] = (tick_raw, delay)
        dut.param_valid_i.value = 1
        dut.param_flow_i.value = flow
        dut.param_tick_i.value = tick_raw
        dut.param_delay_i.value = delay
        await RisingEdge(dut.clk_i)
        dut.param_valid_i.value = 0

    def expect(self, event):
        event.tag = self.tag
        self.tag = (self.tag + 1) % (1 << PAYLOAD_W)
        if event.kind == "map":
            tick_raw, delay = self.params[event.flow]
            deadline, jump, mapped = self.ref.map(event.flow, event.ts, event.arrival, tick_raw,
                                                  delay, self.limit, event.anchor)
            self.expected.append((event, deadline, jump, mapped))
        else:
            if event.kind == "clear":
                self.ref.clear(event.flow)
            self.expected.append((event, None, False, None))

    async def send(self, events):
        dut = self.dut
        for event in events:
            while self.rng.random() < self.idle_rate:
                dut.in_valid_i.value = 0
                await RisingEdge(dut.clk_i)
            self.expect(event)
            dut.in_valid_i.value = 1
            dut.in_flow_i.value = event.flow
            dut.in_map_i.value = int(event.kind == "map")
            dut.in_clear_i.value = int(event.kind == "clear")
            dut.in_anchor_i.value = int(event.anchor)
            dut.in_timestamp_i.value = event.ts % TS_MOD
            dut.in_arrival_i.value = event.arrival
            dut.in_payload_i.value = event.tag
            for _ in range(READY_CYCLES):
                await ReadOnly()
                ready = bool(dut.in_ready_o.value)
                await RisingEdge(dut.clk_i)
                if ready:
                    break
            else:
                raise AssertionError(f"in_ready_o low for {READY_CYCLES} cycles")
        dut.in_valid_i.value = 0

    async def _monitor(self):
        dut = self.dut
        while True:
            dut.out_ready_i.value = int(self.rng.random() < self.ready_rate)
            await ReadOnly()
            if dut.out_valid_o.value and dut.out_ready_i.value:
                self._check(int(dut.out_flow_o.value), int(dut.out_deadline_o.value),
                            bool(dut.out_jump_o.value), int(dut.out_payload_o.value))
            await RisingEdge(dut.clk_i)

    def _check(self, flow, deadline, jump, tag):
        assert self.expected, "output without input"
        event, want_deadline, want_jump, mapped = self.expected.popleft()
        assert tag == event.tag, f"order: tag {tag} expected {event.tag}"
        assert flow == event.flow, f"flow {flow} expected {event.flow}"
        if event.kind == "map":
            assert deadline == want_deadline, (
                f"flow {flow} ts {event.ts:#x} arrival {event.arrival}: deadline {deadline} "
                f"expected {want_deadline}")
            assert jump == want_jump, f"flow {flow} ts {event.ts:#x}: jump {jump} expected {want_jump}"
            self.results.append((event, deadline, mapped))
        else:
            assert not jump, "jump on an event that is not mapped"
        self.received += 1
        self.jumps += int(jump)

    async def drain(self):
        for _ in range(100000):
            if not self.expected:
                break
            await RisingEdge(self.dut.clk_i)
        assert not self.expected, f"{len(self.expected)} events never left"


# =============================================================================
# Traffic
# =============================================================================

def media_stream(rng, flow, rate, hours, start_arrival, start_ts, max_step_s, jitter_ns):
    """Packets of one flow spread over hours of media time at rate Hz."""
    tick = Fraction(10**9, rate)
    total = hours * 3600 * rate
    ticks = 0
    packets = []
    while ticks <= total:
        jitter = rng.randint(-jitter_ns, jitter_ns)
        arrival = start_arrival + math.floor(ticks * tick) + jitter
        packets.append((ticks, Event(flow, "map", (start_ts + ticks) % TS_MOD, arrival,
                                     anchor=not packets)))
        ticks += rng.randint(rate // 2, max_step_s * rate)
    return tick, packets


def interleave(rng, *streams):
    merged = []
    cursors = [0] * len(streams)
    while any(c < len(s) for c, s in zip(cursors, streams)):
        choices = [i for i, s in enumerate(streams) if cursors[i] < len(s)]
        pick = rng.choice(choices)
        merged.append(streams[pick][cursors[pick]])
        cursors[pick] += 1
    return merged


# =============================================================================
# Tests
# =============================================================================

@cocotb.test()
async def test_day_of_media(dut):
    """24 h at 90 kHz and 48 kHz across RTP wrap, anchor advances and the 48-bit system time wrap."""
    rng = random.Random(1)
    bench = TimeMapBench(dut, seed=2)
    await bench.start(limit=100_000_000)

    start_arrival = SYS_WRAP - 5 * NS_PER_HOUR
    streams = []
    ideal_ticks = {}
    for flow, rate, start_ts in ((3, 90000, TS_MOD - 90000 * 600), (300, 48000, TS_MOD - 48000 * 60)):
        tick, packets = media_stream(rng, flow, rate, 24, start_arrival + rng.randint(0, 10**6),
                                     start_ts, 12, 500_000)
        ideal_ticks[flow] = tick
        await bench.set_params(flow, quantize_tick(tick), 2_000_000)
        streams.append(packets)

    order = interleave(rng, *streams)
    await bench.send([event for _, event in order])
    await bench.drain()
    assert bench.jumps == 0

    # The deadline must be the ceiling of the exact mapping with the register's
    # tick. Against the ideal tick, the mapping drifts by the tick's rounding
    # and the deadline may land on the neighbouring integer.
    media = {id(event): ticks for ticks, event in order}
    first = {}
    summary = {}
    for event, deadline, mapped in bench.results:
        tick_raw, delay = bench.params[event.flow]
        ticks = media[id(event)]
        first.setdefault(event.flow, (ticks, event.arrival))
        ticks0, arrival0 = first[event.flow]
        ideal = arrival0 + (ticks - ticks0) * ideal_ticks[event.flow]
        error = deadline - delay - mapped
        drift = mapped - ideal
        step = deadline - delay - math.ceil(ideal)
        assert 0 <= error < 1, f"deadline off the exact mapping by {float(error)} ns"
        assert abs(drift) < Fraction(1, 100), f"mapping drifts {float(drift)} ns from the ideal tick"
        assert abs(step) <= 1, f"deadline {step} ns from the ideal deadline"
        packets, worst_error, worst_drift, moved = summary.get(event.flow, (0, 0, 0, 0))
        summary[event.flow] = (packets + 1, max(worst_error, error), max(worst_drift, abs(drift)),
                               moved + int(step != 0))
    for flow, (packets, worst_error, worst_drift, moved) in sorted(summary.items()):
        dut._log.info("flow %d: %d packets; deadline - (exact mapping + delay) at most %.6f ns; "
                      "mapping drift against the ideal tick at most %.6f ns; %d deadlines one ns "
                      "from ceil(ideal) + delay", flow, packets, float(worst_error),
                      float(worst_drift), moved)


@cocotb.test()
async def test_jump_limit(dut):
    """Re-anchor at |delta| = 2^24 and anchor advance at 2^20, both signs, across RTP wrap."""
    rng = random.Random(3)
    bench = TimeMapBench(dut, seed=4, idle_rate=0.3)
    await bench.start(limit=0xFFFF_FFFF)
    tick = Fraction(10**9, 90000)
    tick_raw = quantize_tick(tick)
    await bench.set_params(7, tick_raw, 1000)

    ts = TS_MOD - 5000
    arrival = 1 << 47
    events = [Event(7, "map", ts, arrival, anchor=True)]
    anchor_ts, anchor_time = ts, Fraction(arrival)
    deltas = [JUMP_LIMIT - 1, JUMP_LIMIT, -(JUMP_LIMIT - 1), -JUMP_LIMIT,
              ADVANCE_LIMIT - 1, ADVANCE_LIMIT, -(ADVANCE_LIMIT - 1), -ADVANCE_LIMIT, 1, -1, 0]
    for _ in range(300):
        delta = rng.choice(deltas + [rng.randint(-JUMP_LIMIT - 10, JUMP_LIMIT + 10)])
        mapped = anchor_time + delta * Fraction(tick_raw, 1 << FRAC_BITS)
        ts = (anchor_ts + delta) % TS_MOD
        arrival = math.floor(mapped) + rng.randint(-1000, 1000)
        events.append(Event(7, "map", ts, arrival))
        if abs(delta) >= JUMP_LIMIT:
            anchor_ts, anchor_time = ts, Fraction(arrival)
        elif abs(delta) >= ADVANCE_LIMIT:
            anchor_ts, anchor_time = ts, mapped
    await bench.send(events)
    await bench.drain()
    assert bench.received == len(events) and bench.jumps > 0


@cocotb.test()
async def test_map_limit(dut):
    """Re-anchor when the mapped time leaves arrival +/- MAP_LIMIT, at the fraction boundary."""
    rng = random.Random(5)
    limit = 1_000_000
    bench = TimeMapBench(dut, seed=6)
    await bench.start(limit=limit)
    flows = {1: quantize_tick(Fraction(10**9, 90000)), 2: quantize_tick(Fraction(10**9, 48000)),
             4: 1000 << FRAC_BITS}
    for flow, tick_raw in flows.items():
        await bench.set_params(flow, tick_raw, 5000)

    events = []
    state = {}
    for flow in flows:
        ts = rng.randrange(TS_MOD)
        arrival = (1 << 40) + rng.randrange(1 << 30)
        events.append(Event(flow, "map", ts, arrival, anchor=True))
        state[flow] = (ts, Fraction(arrival))
    for _ in range(600):
        flow = rng.choice(list(flows))
        anchor_ts, anchor_time = state[flow]
        delta = rng.randint(1, ADVANCE_LIMIT - 1) * rng.choice((1, -1))
        mapped = anchor_time + delta * Fraction(flows[flow], 1 << FRAC_BITS)
        base = rng.choice((math.floor(mapped), math.ceil(mapped)))
        offset = rng.choice((limit - 1, limit, limit + 1, rng.randint(0, 2 * limit)))
        arrival = base + offset * rng.choice((1, -1))
        ts = (anchor_ts + delta) % TS_MOD
        events.append(Event(flow, "map", ts, arrival))
        if abs(mapped - arrival) > limit:
            state[flow] = (ts, Fraction(arrival))
    await bench.send(events)
    await bench.drain()


@cocotb.test()
async def test_random_flows(dut):
    """Many flows, back-to-back packets of one flow, clears, resyncs, pass-through and backpressure."""
    rng = random.Random(7)
    bench = TimeMapBench(dut, seed=8, ready_rate=0.6, idle_rate=0.1)
    await bench.start(limit=20_000_000)
    flows = [0, 1, 2, 5, 511, 256, 100, 37]
    clock = {}
    for flow in flows:
        rate = rng.choice((90000, 48000, 44100, 32000, 16000))
        await bench.set_params(flow, quantize_tick(Fraction(10**9, rate)), rng.randrange(1 << 30))
        clock[flow] = [rng.randrange(TS_MOD), (1 << 45) + rng.randrange(1 << 40), Fraction(10**9, rate)]

    events = []
    for _ in range(4000):
        flow = rng.choice(flows[:3]) if rng.random() < 0.5 else rng.choice(flows)
        kind = rng.choices(("map", "clear", "pass"), weights=(90, 3, 7))[0]
        ts, time, tick = clock[flow]
        step = rng.choice((0, 0, 1, rng.randint(1, 5000), rng.randint(-3000, 3000),
                           rng.randint(ADVANCE_LIMIT - 100, ADVANCE_LIMIT + 100),
                           rng.randint(JUMP_LIMIT - 50, JUMP_LIMIT + 50)))
        time = time + step * tick
        ts = (ts + step) % TS_MOD
        jitter = rng.choice((0, rng.randint(-10**6, 10**6), rng.randint(-3 * 10**7, 3 * 10**7)))
        clock[flow] = [ts, time, tick]
        events.append(Event(flow, kind, ts, max(0, math.floor(time) + jitter),
                            anchor=rng.random() < 0.03))
        # Runs of one flow test the forwarding at every distance
        if rng.random() < 0.05:
            for _ in range(rng.randint(2, 12)):
                step = rng.randint(0, 3000)
                ts = (ts + step) % TS_MOD
                time = time + step * tick
                events.append(Event(flow, "map", ts, math.floor(time) + rng.randint(-10**5, 10**5)))
            clock[flow] = [ts, time, tick]
    await bench.send(events)
    await bench.drain()
    assert bench.received == len(events)


# =============================================================================
# Runner
# =============================================================================

def test_time_map():
    from cocotb_tools.runner import get_runner

    import sim_options
    build_dir = Path(os.environ.get("PLAYOUT_BUILD_DIR", sim_options.build_root() / "playout")) / "time_map"
    sources = [ROOT / "rtl" / "pkg" / "sps_pkg.sv",
               ROOT / "rtl" / "common" / "sps_ram_1r1w.sv",
               ROOT / "rtl" / "common" / "sps_fifo.sv",
               ROOT / "rtl" / "playout" / "sps_time_map.sv"]
    runner = get_runner(os.environ.get("SIM", "verilator"))
    runner.build(sources=sources,
                 includes=[ROOT / "rtl" / "common"],
                 hdl_toplevel="sps_time_map",
                 parameters={"PAYLOAD_W": PAYLOAD_W},
                 build_args=sim_options.build_args("-Wno-fatal", "-Wno-lint", "-Wno-style"),
                 build_dir=build_dir,
                 always=True)
    runner.test(hdl_toplevel="sps_time_map",
                test_module="test_time_map",
                test_dir=HERE,
                build_dir=build_dir,
                seed=sim_options.seed(),
                plusargs=sim_options.plusargs("time_map"),
                results_xml=str(build_dir / "results.xml"))


if __name__ == "__main__":
    test_time_map()
