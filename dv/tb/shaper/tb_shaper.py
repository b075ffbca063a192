# =============================================================================
# tb_shaper.py : directed and random tests of sps_shaper
# =============================================================================

import math
import os
import random
import sys
from dataclasses import dataclass
from fractions import Fraction
from pathlib import Path

import cocotb

MODEL_DIR = Path(__file__).resolve().parents[2] / "model"
if str(MODEL_DIR) not in sys.path:
    sys.path.insert(0, str(MODEL_DIR))

from sps_model.gcra_bound import Descriptor, admissible, admit, delay_bound  # noqa: E402
from shaper_env import ShaperEnv, shape_for  # noqa: E402
from shaper_ref import (LAMBDA_NS, FlowShape, jitter_source, rate_value,  # noqa: E402
                        reference_arrivals, to_rate)

MTU_LENGTH = 1486            # 1500-byte frames without a tag
LONG_RUN = os.environ.get("SPS_LONG", "") not in ("", "0")


def report(dut, text):
    dut._log.info(text)


# =============================================================================
# Entry and due dates
# =============================================================================


@cocotb.test()
async def first_packet_delta(dut):
    """First packets enter at their arrival and get due = ET + delta."""
    env = ShaperEnv(dut, seed=11)
    await env.start()
    cases = [
        # delta = T - ceil(X) + 1
        FlowShape(to_rate(Fraction(2)), to_rate(Fraction(10)), 100000, 1000),
        # delta = tau
        FlowShape(to_rate(Fraction(2)), to_rate(Fraction(10)), 500, 1000),
        # delta clamps at zero
        FlowShape(to_rate(Fraction(12)), to_rate(Fraction(10)), 5000, 1000),
        # nominal length differs from the packets, tagged frames
        FlowShape(to_rate(Fraction(1, 3)), to_rate(Fraction(7, 5)), 3000, 200, 1, 1),
    ]
    for flow, shape in enumerate(cases):
        env.configure(flow, shape)
        env.enable(flow)
        env.offer(flow, 1000)
    await env.drain()
    for flow, shape in enumerate(cases):
        packet = env.flows[flow].departures[0]
        assert packet.idd == shape.delta, (flow, packet.idd, shape.delta)
        assert packet.eligible == packet.release
        # The eligible time equals the arrival, apart from the pipeline
        assert packet.entry - packet.release < 40, packet.entry - packet.release
    assert [shape.delta for shape in cases] == [8001, 500, 0, 213]
    env.final_checks()


@cocotb.test()
async def idle_flow_delta(dut):
    """After an idle gap the eligible time is the arrival and due = ET + delta."""
    env = ShaperEnv(dut, seed=12)
    await env.start()
    shape = FlowShape(to_rate(Fraction(1)), to_rate(Fraction(4)), 2000, 500)
    env.configure(3, shape)
    env.enable(3)
    env.offer(3, 500)
    await env.drain()
    for _ in range(3):
        # Nothing is in the shaper, so time can jump over most of the gap
        env.offer(3, 500, arrival=env.now + 20000)
        env.skip = env.now + 19900
        await env.drain()
    for packet in env.flows[3].departures[1:]:
        assert packet.eligible == packet.release
        assert packet.idd == shape.delta
    env.final_checks()


@cocotb.test()
async def equal_due_dates(dut):
    """Equal due dates leave in entry order, whatever the flow numbers."""
    env = ShaperEnv(dut, seed=13, steps=[2])
    await env.start()
    # Releases one cycle apart enter 2 ns apart, so delta steps down by 2 ns
    flows = [9, 4, 7, 1]
    for index, flow in enumerate(flows):
        shape = FlowShape(to_rate(Fraction(1)), to_rate(Fraction(100)), 400 - 2 * index, 1000)
        env.configure(flow, shape)
        env.enable(flow)
    await env.run(10)
    env.ready_stall = 40
    for flow in flows:
        env.offer(flow, 1000)
        env.release_order.append(flow)
    await env.drain()
    dues = [env.flows[flow].departures[0].due for flow in flows]
    order = [p.flow for p in env.departed]
    report(dut, f"due dates {dues}, departure order {order}")
    assert len(set(dues)) == 1, dues
    assert order == flows, order
    env.final_checks()


@cocotb.test()
async def class_one_first(dut):
    """Class I leaves before class II even with a later due date."""
    env = ShaperEnv(dut, seed=14)
    await env.start()
    env.configure(2, FlowShape(to_rate(Fraction(1)), to_rate(Fraction(100)), 50, 1000, 1))
    env.configure(3, FlowShape(to_rate(Fraction(1)), to_rate(Fraction(100)), 5000, 1000, 0))
    env.configure(4, FlowShape(to_rate(Fraction(1)), to_rate(Fraction(100)), 60, 1000, 1))
    for flow in (2, 3, 4):
        env.enable(flow)
    await env.run(10)
    env.ready_stall = 40
    for flow in (2, 3, 4):
        env.offer(flow, 1000)
    await env.drain()
    order = [p.flow for p in env.departed]
    assert env.flows[2].departures[0].due < env.flows[3].departures[0].due
    assert order == [3, 2, 4], order
    env.final_checks()


# =============================================================================
# Conformance
# =============================================================================


def random_shape(rng, class_two=None):
    frame_ns = rng.choice([Fraction(1, 10), Fraction(1, 2), Fraction(2), Fraction(7, 3)])
    rate_t = to_rate(frame_ns * Fraction(rng.randrange(100, 400), 100))
    rate_x = to_rate(rate_value(rate_t) * Fraction(rng.randrange(10, 100), 100))
    tau = rng.choice([0, 5, 40, 300, 2000, 20000])
    nominal = rng.randrange(100, 1500)
    klass = rng.randrange(2) if class_two is None else class_two
    return FlowShape(rate_x, rate_t, tau, nominal, klass, rng.randrange(2))


@cocotb.test()
async def random_conformance(dut):
    """Random flows, lengths and egress stalls; every departure is checked."""
    env = ShaperEnv(dut, seed=15)
    env.stall_rate = 0.2
    env.free_ready_rate = 0.7
    await env.start()
    rng = env.rng
    flows = rng.sample(range(512), 24)
    packets = 30 if LONG_RUN else 10
    for flow in flows:
        env.configure(flow, random_shape(rng))
        env.enable(flow)
    for _ in range(packets):
        for flow in flows:
            env.offer(flow, rng.randrange(40, 2049), arrival=env.now + rng.randrange(0, 30000))
    await env.drain(400000)
    total = sum(len(env.flows[f].departures) for f in flows)
    assert total == packets * len(flows)
    env.final_checks()


@cocotb.test()
async def backlogged_conformance(dut):
    """Every flow always has a packet waiting, at full port load."""
    env = ShaperEnv(dut, seed=16, port_rate=to_rate(Fraction(1, 16)), overhead=20)
    await env.start()
    rng = env.rng
    flows = list(range(0, 512, 37))
    for flow in flows:
        env.configure(flow, random_shape(rng))
        env.enable(flow)
    for flow in flows:
        for _ in range(40):
            env.offer(flow, rng.randrange(40, 300))
    await env.drain(400000)
    env.final_checks()


# =============================================================================
# Disable, reset
# =============================================================================


@cocotb.test()
async def disable_and_enable(dut):
    """DISABLE frees a buffered packet, lets a scheduled one depart, then ENABLE."""
    env = ShaperEnv(dut, seed=17)
    await env.start()
    shape = FlowShape(to_rate(Fraction(4)), to_rate(Fraction(8)), 0, 1000)
    env.configure(6, shape)
    env.enable(6)
    env.offer(6, 1000)
    env.offer(6, 1000)
    env.offer(6, 1000)
    await env.run_until(lambda e: len(e.flows[6].departures) == 1, 20000)
    # Packet 1 waits about 8 us for G and enters a bypass register, where it
    # can leave at G + lambda, before its DISABLE is tested. The egress is
    # therefore held from the first departure until the FREE.
    env.ready_stall = 1_000_000
    await env.run_until(lambda e: e.flows[6].scheduled is not None
                        and e.flows[6].buffered is not None, 40000)
    assert (int(dut.holding_o.value) >> 6) & 1
    env.disable(6)
    await env.run_until(lambda e: e.disable_done, 100)
    await env.run_until(lambda e: e.frees, 200)
    assert (int(dut.holding_o.value) >> 6) & 1, "packet in the scheduler still held"
    env.ready_stall = 0
    await env.run_until(lambda e: e.flows[6].scheduled is None, 40000)
    await env.run(10)
    assert not (int(dut.holding_o.value) >> 6) & 1
    assert env.disable_done[0][1] == 6
    assert [p.seq for p in env.frees] == [2]
    # The flow starts afresh
    env.enable(6)
    env.offer(6, 1000)
    await env.drain()
    assert env.flows[6].departures[-1].idd == shape.delta
    env.final_checks()


@cocotb.test()
async def disable_under_traffic(dut):
    """Flows disabled in mid-traffic while the merge holds FREEs back."""
    env = ShaperEnv(dut, seed=25)
    env.free_ready_rate = 0.2
    env.stall_rate = 0.1
    await env.start()
    rng = env.rng
    flows = rng.sample(range(512), 12)
    for flow in flows:
        env.configure(flow, random_shape(rng))
        env.enable(flow)
        for _ in range(30):
            env.offer(flow, rng.randrange(40, 1500))
    victims = flows[:6]
    for flow in victims:
        await env.run(rng.randrange(200, 1500))
        env.disable(flow)
    await env.drain(400000)
    done = [flow for _, flow in env.disable_done]
    assert sorted(done) == sorted(victims), done
    released = [p for f in flows for p in env.flows[f].departures] + env.frees
    assert all(p.freed != (p.adt is not None) for p in released)
    assert int(dut.holding_o.value) == 0
    assert len(env.frees) >= 3
    report(dut, f"{len(env.frees)} buffered packets freed by disables")
    env.final_checks()


@cocotb.test()
async def reset_under_traffic(dut):
    """Reset in mid-traffic, then traffic again from the first cycle after init."""
    env = ShaperEnv(dut, seed=18)
    await env.start()
    rng = env.rng
    for flow in range(8):
        env.configure(flow, random_shape(rng))
        env.enable(flow)
        for _ in range(10):
            env.offer(flow, rng.randrange(40, 1500))
    await env.run(600)
    await env.reset()
    for flow in range(8):
        env.configure(flow, random_shape(rng))
        env.enable(flow)
        for _ in range(10):
            env.offer(flow, rng.randrange(40, 1500))
    await env.drain()
    env.final_checks()


# =============================================================================
# Loop latency, granularity and long-run rate
# =============================================================================


@cocotb.test()
async def loop_latency(dut):
    """Extraction to the next entry of a backlogged flow whose packets are eligible at once."""
    env = ShaperEnv(dut, seed=19, port_rate=to_rate(Fraction(1, 64)), overhead=0)
    await env.start()
    shape = FlowShape(to_rate(Fraction(1, 1000)), to_rate(Fraction(1, 500)), 100000, 100)
    env.configure(5, shape)
    env.enable(5)
    env.backlog(5, 100, 60)
    await env.drain()
    packets = env.flows[5].departures
    loops = [b.entry_cycle - a.pop_cycle for a, b in zip(packets, packets[1:])]
    spacing = [b.pop_cycle - a.pop_cycle for a, b in zip(packets[5:], packets[6:])]
    report(dut, f"extraction to next entry: {sorted(set(loops))} cycles, "
                f"extraction spacing of one flow: {sorted(set(spacing))} cycles")
    # A packet entered in cycle e takes a free bypass register and leaves in
    # e + 2. Its credit in e + 2 releases the next packet, which is tested in
    # e + 12, finds the flow idle and enters, and its credit shows in e + 14.
    assert set(loops[5:]) == {12}
    assert set(spacing) == {12}
    env.final_checks()


async def lateness_of(env, flow, shape, frame, count, skip=False):
    """Run count backlogged packets of one flow.

    Returns, for every packet after the first whose G lay at least 12 ns past
    the previous departure, the time it left past max{release, G} + lambda.
    """
    env.configure(flow, shape)
    env.enable(flow)
    env.backlog(flow, frame - (18 if shape.vlan_en else 14), count)
    state = env.flows[flow]
    seen = 0
    skip_at = None
    while len(state.departures) < count:
        await env.step()
        if len(state.departures) != seen:
            seen = len(state.departures)
            skip_at = env.cycle + 16
        # The timer is armed and shown by now, so time can jump close to G
        if skip and skip_at == env.cycle and state.buffered is not None:
            wake = max(state.model.g, env.now)
            if wake - env.now > 200:
                env.skip = wake - 60
    await env.drain()
    packets = state.departures
    late = []
    for previous, packet in zip(packets, packets[1:]):
        env.lateness_log.append((packet.entry - packet.eligible,
                                 packet.adt - packet.entry - LAMBDA_NS))
        if packet.eligible >= previous.adt + 12:
            late.append(packet.adt - packet.eligible - LAMBDA_NS)
    return late


@cocotb.test()
async def departure_granularity(dut):
    """Lateness of an uncontended flow over many periods and both step patterns."""
    worst = 0
    for pattern in ("fixed", "random"):
        env = ShaperEnv(dut, seed=20, port_rate=to_rate(Fraction(1, 64)), overhead=0)
        if pattern == "random":
            rng = random.Random(7)
            env.steps = [rng.choice([2, 2, 2, 3]) for _ in range(997)]
        await env.start()
        flow = 40
        for period_ns in range(31, 160, 3 if LONG_RUN else 9):
            frame = 500
            shape = FlowShape(to_rate(Fraction(period_ns, 4 * frame)),
                              to_rate(Fraction(period_ns, frame) + Fraction(1, 7 * frame)),
                              60, frame)
            late = await lateness_of(env, flow, shape, frame, 12)
            worst = max([worst] + late)
            env.disable(flow)
            await env.run(40)
            flow += 1
        entry = max(a for a, b in env.lateness_log)
        excess = max(b for a, b in env.lateness_log)
        report(dut, f"{pattern} steps: entry up to {entry} ns past max{{release, G}}, "
                    f"sojourn up to {excess} ns past lambda")
        env.final_checks()
    report(dut, f"departure granularity: {worst} ns past max{{release, G}} + lambda")
    assert worst <= 33


RATES = [1_000_000, 10_000_000, 100_000_000, 1_000_000_000, 10_000_000_000, 100_000_000_000]


@cocotb.test()
async def long_run_rate(dut):
    """An uncontended flow keeps its TDT and holds the configured rate."""
    env = ShaperEnv(dut, seed=21, port_rate=to_rate(Fraction(1, 32)), overhead=24)
    await env.start()
    tau = 34
    frame = 1500
    for index, rate in enumerate(RATES):
        flow = 100 + index
        count = {1_000_000: 300, 10_000_000: 3000}.get(rate, 600) if LONG_RUN else 100
        shape = shape_for(rate, frame, tau)
        await lateness_of(env, flow, shape, frame, count, skip=True)
        model = env.flows[flow].model
        packets = env.flows[flow].departures
        settled = packets[4:]
        span = settled[-1].adt - settled[0].adt
        owed = sum(shape.period(frame) for _ in settled[:-1])
        error = (span - owed) / owed
        configured = rate_value(shape.rate_t)
        requested = Fraction(8_000_000_000, rate)
        quantization = abs(configured - requested) / requested
        # Departures stay within [TDT - tau, TDT], so the long-run rate is exact
        bound = Fraction(tau + 1) / owed
        report(dut, f"{rate / 1e6:>9.0f} Mb/s: {len(packets)} departures over {span / 1e9:.6f} s, "
                    f"measured {float(error) * 1e6:+.6f} ppm (resolution "
                    f"{float(bound) * 1e6:.6f} ppm), fixed point {float(quantization) * 1e6:.6f} ppm, "
                    f"TDT resets {model.resets}")
        assert model.resets <= 1, f"TDT reset {model.resets} times"
        assert abs(error) <= bound
        assert quantization < Fraction(1, 10**8)
        if bound < Fraction(1, 10**8):
            assert abs(error) + quantization < Fraction(1, 10**8)
        env.disable(flow)
        await env.run(40)
    env.final_checks()


# =============================================================================
# Time wrap and idle
# =============================================================================


@cocotb.test()
async def time_wrap_and_idle(dut):
    """Traffic across the 48-bit wrap of system time, then after a 2^48 ns idle."""
    env = ShaperEnv(dut, seed=22)
    await env.start(now=(1 << 48) - 60_000)
    rng = env.rng
    flows = [3, 77, 200, 511]
    for flow in flows:
        env.configure(flow, random_shape(rng))
        env.enable(flow)
    for _ in range(16):
        for flow in flows:
            env.offer(flow, rng.randrange(40, 2049), arrival=env.now + rng.randrange(0, 120_000))
    await env.drain(400000)
    assert env.now > (1 << 48) + 30_000
    # A long idle: stored times are far behind now
    env.skip = env.now + (1 << 48) + 123_456_789
    await env.run(2)
    start = env.now
    for _ in range(8):
        for flow in flows:
            env.offer(flow, rng.randrange(40, 2049))
    await env.drain(200000)
    first = min(p.adt for p in env.departed if p.release >= start)
    assert first - start < 1000, "departures stalled after the idle"
    env.final_checks()


# =============================================================================
# Reference setup
# =============================================================================

SLOT_NS = 64                 # one packet time: (488 + 24) bytes at 1/8 ns per byte
REF_FRAME = 488
REF_OUTPUT = (Fraction(20), Fraction("86.2323"), Fraction(800))
REF_INPUT = (Fraction(3), Fraction("86.2323"), Fraction(1600))
REF_RATIO = 0.99
REF_PACKETS = 30 if LONG_RUN else 8
# Measured delays may exceed the slotted bound because each packet time can
# stretch by the 2 ns step of now, and a packet becomes visible to extraction
# up to 33 ns after its entry.
SERVICE_SCALE = Fraction(SLOT_NS + 3, SLOT_NS)
VISIBLE_MARGIN = Fraction(36, SLOT_NS)


@dataclass(frozen=True)
class ShaperDescriptor(Descriptor):
    """Descriptor in slots whose delta is the one the shaper computes in ns."""

    shaper_delta: Fraction = Fraction(0)

    @property
    def delta(self):
        return self.shaper_delta


def reference_shape(class_two):
    x, t, tau = REF_OUTPUT
    return FlowShape(to_rate(x * SLOT_NS / REF_FRAME), to_rate(t * SLOT_NS / REF_FRAME),
                     int(tau * SLOT_NS), REF_FRAME, class_two)


def descriptor(shape):
    return ShaperDescriptor(shape.peak(REF_FRAME) / SLOT_NS, shape.period(REF_FRAME) / SLOT_NS,
                            Fraction(shape.tau, SLOT_NS), shape.class_two,
                            Fraction(shape.delta, SLOT_NS))


@cocotb.test()
async def reference_setup(dut):
    """Admitted set of the reference setup: no packet overdue, delays within the bound."""
    env = ShaperEnv(dut, seed=23, port_rate=to_rate(Fraction(1, 8)), overhead=24)
    await env.start()
    requests = [descriptor(reference_shape(index % 2)) for index in range(100)]
    admitted = admit(requests)
    count = len(admitted)
    assert count >= 4, "nothing admitted"
    for class_two in (0, 1):
        assert not admissible(admitted + [descriptor(reference_shape(class_two))])
    shapes = [reference_shape(connection.class_two) for connection in admitted]
    bounds = {}

    def bound_ns(shape, idd):
        y = math.ceil(Fraction(idd, SLOT_NS))
        key = (shape.class_two, y)
        if key not in bounds:
            slots = delay_bound(admitted, descriptor(shape), y)
            bounds[key] = slots * SERVICE_SCALE * SLOT_NS + VISIBLE_MARGIN * SLOT_NS
        return bounds[key]

    rng = jitter_source(5)
    base = env.now + 2000
    flows = list(range(count))
    for flow in flows:
        env.configure(flow, shapes[flow])
        env.enable(flow)
        start = Fraction(rng.randrange(0, 400))
        for slot in reference_arrivals(*REF_INPUT, REF_PACKETS, REF_RATIO, rng, start):
            env.offer(flow, REF_FRAME - 14, arrival=base + slot * SLOT_NS)
    await env.drain(400000)

    worst = {0: (0, 0), 1: (0, 0)}
    for packet in env.departed:
        shape = shapes[packet.flow]
        delay = packet.adt - packet.entry
        limit = bound_ns(shape, packet.idd)
        assert not packet.overdue, f"flow {packet.flow} overdue by {packet.adt - packet.due} ns"
        assert delay <= limit, f"flow {packet.flow} waited {delay} ns, bound {float(limit)} ns"
        if delay > worst[shape.class_two][0]:
            worst[shape.class_two] = (delay, float(limit))
    assert not env.overdue_events
    first_bound = [float(delay_bound(admitted, admitted[k])) for k in (0, 1)]
    report(dut, f"{count} connections admitted by Policy 2, d(delta) = {first_bound} slots "
                f"against delta = {float(requests[0].delta):.4f} slots")
    report(dut, f"largest scheduler delay, class I: {worst[0][0]} ns "
                f"(bound {worst[0][1]:.0f} ns), class II: {worst[1][0]} ns "
                f"(bound {worst[1][1]:.0f} ns), {len(env.departed)} departures")
    env.final_checks()


# =============================================================================
# Port pacer
# =============================================================================


@cocotb.test()
async def saturated_port(dut):
    """Backlogged flows of 128-byte frames fill the port as far as the pacer lets them."""
    env = ShaperEnv(dut, seed=24, port_rate=to_rate(Fraction(8, 100)), overhead=24)
    await env.start()
    flows = list(range(16))
    for flow in flows:
        env.configure(flow, FlowShape(to_rate(Fraction(1, 100)), to_rate(Fraction(1, 50)),
                                      100000, 124))
        env.enable(flow)
        env.backlog(flow, 110, 40)
    await env.drain()
    packets = sorted(env.departed, key=lambda p: p.adt)[40:-40]
    span = packets[-1].adt - packets[0].adt
    busy = sum(rate_value(env.port_rate) * (124 + 24) for _ in packets[:-1])
    gaps = [b.adt - a.adt for a, b in zip(packets, packets[1:])]
    report(dut, f"port busy {float(busy / span) * 100:.2f} % of the time between departures, "
                f"gaps {min(gaps)} to {max(gaps)} ns for {float(rate_value(env.port_rate) * 148):.2f} ns "
                f"per frame")
    assert busy / span >= Fraction(99, 100)
    env.final_checks()


# =============================================================================
# Extraction rate
# =============================================================================

CLOCK_MHZ = 480
EXTRACT_TARGET = 120         # M/s, one extraction in 4 cycles


@cocotb.test()
async def extraction_rate(dut):
    """Many eligible flows and the egress always ready: extractions per cycle."""
    env = ShaperEnv(dut, seed=26, port_rate=to_rate(Fraction(1, 1000)), overhead=0)
    await env.start()
    flows = list(range(3, 512, 8))
    count = 60 if LONG_RUN else 30
    shape = FlowShape(to_rate(Fraction(1, 1000)), to_rate(Fraction(1, 500)), 100000, 100)
    for flow in flows:
        env.configure(flow, shape)
        env.enable(flow)
        env.backlog(flow, 100, count)
    await env.drain(400000)
    assert len(env.departed) == count * len(flows)

    # Every interval counts for the smallest, the middle half for the average
    pops = sorted(packet.pop_cycle for packet in env.departed)
    intervals = [b - a for a, b in zip(pops, pops[1:])]
    middle = pops[len(pops) // 4:3 * len(pops) // 4]
    average = (middle[-1] - middle[0]) / (len(middle) - 1)
    rate = CLOCK_MHZ / average
    summary = (f"{len(pops)} extractions of {len(flows)} backlogged flows: smallest interval "
               f"{min(intervals)} cycles, average {average:.3f} cycles over the middle half, "
               f"{rate:.1f} M/s at {CLOCK_MHZ} MHz")
    report(dut, summary)
    Path("extraction_rate.txt").write_text(summary + "\n")
    assert rate >= EXTRACT_TARGET, summary
    env.final_checks()
