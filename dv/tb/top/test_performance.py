# =============================================================================
# test_performance.py : write depth, stalls and single-flow rate at 480 MHz
# =============================================================================

import os
from pathlib import Path

import cocotb
from cocotb.triggers import FallingEdge

from env import CYCLES_PER_US, PERIOD_PS, ns_to_cycles, window_pattern
from scoreboard import check_all, run_schedule
from sps_model.counters import Flow, Group, Rx
from test_datapath import start
from traffic import make_flow, wire_cycles

BUILD = Path(os.environ.get("SPS_BUILD", "."))

# 124 bytes on the stream, 128 with the FCS that the MAC strips
FRAME_BYTES = 124
LATENCY_NS = 500
FLOWS_PER_LEG = 4

WRITES_NEEDED = 85
WRITES_LIMIT = 128
STALL_START_NS = 1_500
STALL_NS = 1_500
SINGLE_FLOW_MPPS = 32

# Deadlines move in the 100 ns steps of the flows' timestamps, so a port rate
# taken over the middle half is exact only to about 1 %
RATE_MARGIN = 0.99


# =============================================================================
# Helpers
# =============================================================================

class WriteWatch:
    """Write bursts issued on AW and not yet answered on B, cycle by cycle."""

    def __init__(self, dut):
        self.dut = dut
        self.level = 0
        self.peak = 0
        self.issued = 0
        cocotb.start_soon(self._watch())

    async def _watch(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk_i)
            if not int(dut.rst_ni.value):
                self.level = 0
                continue
            if int(dut.m_axi_awvalid_o.value) and int(dut.m_axi_awready_i.value):
                self.level += 1
                self.issued += 1
            if int(dut.m_axi_bvalid_i.value) and int(dut.m_axi_bready_o.value):
                self.level -= 1
            self.peak = max(self.peak, self.level)


def line_rate_flows(count, first=100, frame_bytes=FRAME_BYTES):
    """Flows of one frame size whose GCRA passes their share of one leg."""
    packet_rate = 1e3 / (wire_cycles(frame_bytes) * PERIOD_PS / 1000)
    share_bytes_per_ns = packet_rate / 1e3 / count * frame_bytes
    return [make_flow(first + index, payload=frame_bytes - 54, ring_log=9, ring_base=index * 512,
                      delay=4_000, rate_x=0.01, rate_t=0.7 / share_bytes_per_ns, tau=2_000)
            for index in range(count)]


def stamp(flow, cycle):
    """Next frame of a flow, its timestamp following the send cycle."""
    ns = cycle * PERIOD_PS // 1000
    frame = flow.frame(seq=flow.seq, timestamp=flow.timestamp + ns * flow.clock_hz // 10**9)
    flow.seq = (flow.seq + 1) & 0xFFFF
    return frame


def new_packets(legs, count, start_cycle, frame_bytes=FRAME_BYTES):
    """Line rate on both legs, each leg carrying its own flows round robin."""
    interval = wire_cycles(frame_bytes)
    schedule = []
    for number in range(count):
        for leg, flows in enumerate(legs):
            cycle = start_cycle + 2 * leg + int(number * interval)
            schedule.append((cycle, leg, stamp(flows[number % len(flows)], cycle), False))
    return schedule


def copies(flows, count, start_cycle, interval=None):
    """Frames on leg 0 at line rate or at interval, and the same two cycles later on leg 1."""
    interval = interval or wire_cycles(FRAME_BYTES)
    schedule = []
    for number in range(count):
        cycle = start_cycle + int(number * interval)
        frame = stamp(flows[number % len(flows)], cycle)
        schedule += [(cycle, 0, frame, False), (cycle + 2, 1, frame, False)]
    return schedule


async def check_no_pipeline_drop(registers, flows):
    drops = {}
    for leg in range(2):
        for reason in (Rx.BUF_OVERFLOW, Rx.DESC_OVERFLOW):
            drops[f"leg {leg} {reason.name}"] = await registers.counter(Group.LEG, reason, leg)
        # The warm-up frame of bring-up is the only frame not ready
        drops[f"leg {leg} NOT_READY extra"] = await registers.counter(Group.LEG, Rx.NOT_READY,
                                                                      leg) - 1
    for flow in flows:
        drops[f"flow {flow.flow} SKIPPED"] = await registers.counter(Group.FLOW, Flow.SKIPPED, 0,
                                                                     flow.flow)
    return {name: value for name, value in drops.items() if value}


def port_rate_mpps(env):
    """Frames per microsecond over the middle half of the transmitted frames."""
    firsts = [frame.first_cycle for frame in env.tx]
    low, high = len(firsts) // 4, 3 * len(firsts) // 4
    span_ns = (firsts[high] - firsts[low]) * PERIOD_PS / 1000
    return (high - low) / span_ns * 1e3


def record(dut, name, text):
    dut._log.info(text)
    (BUILD / name).write_text(text + "\n")


async def start_line_rate(dut, flows):
    env, registers, scoreboard = await start(dut, flows, egress_latency=0)
    env.read_latency = ns_to_cycles(LATENCY_NS)
    env.write_latency = ns_to_cycles(LATENCY_NS)
    return env, registers, scoreboard


# =============================================================================
# Writes outstanding
# =============================================================================

@cocotb.test()
async def writes_outstanding(dut):
    """New packets on both legs at 128-byte line rate against a 500 ns write response."""
    flows = line_rate_flows(2 * FLOWS_PER_LEG)
    env, registers, scoreboard = await start_line_rate(dut, flows)
    watch = WriteWatch(dut)

    count = int(6_000 * 1000 / PERIOD_PS / wire_cycles(FRAME_BYTES))
    schedule = new_packets([flows[:FLOWS_PER_LEG], flows[FLOWS_PER_LEG:]], count, env.cycle + 50)
    await run_schedule(env, schedule, drain_ns=14_000)

    drops = await check_no_pipeline_drop(registers, flows)
    summary = (f"{2 * count} new packets on two legs, write response {LATENCY_NS} ns: "
               f"largest writes outstanding {watch.peak} (needed {WRITES_NEEDED}, "
               f"limit {WRITES_LIMIT}), {watch.issued} writes, "
               f"pipeline drops {drops or 'none'}")
    record(dut, "writes_outstanding.txt", summary)
    assert not drops, summary
    assert watch.issued == 2 * count, summary
    assert WRITES_NEEDED <= watch.peak <= WRITES_LIMIT, summary
    await check_all(env, scoreboard, registers, conformance=False)
    assert len(env.tx) == 2 * count, f"{len(env.tx)} of {2 * count} packets transmitted"


# =============================================================================
# Leg buffer and descriptor queue
# =============================================================================

async def write_stall(dut, channel, new, name, frame_bytes=FRAME_BYTES):
    """Line rate on both legs across a 1.5 us write stall."""
    flows = line_rate_flows(2 * FLOWS_PER_LEG, frame_bytes=frame_bytes)
    env, registers, scoreboard = await start_line_rate(dut, flows)
    watch = WriteWatch(dut)

    count = int(5_000 * 1000 / PERIOD_PS / wire_cycles(frame_bytes))
    if new:
        schedule = new_packets([flows[:FLOWS_PER_LEG], flows[FLOWS_PER_LEG:]], count,
                               env.cycle + 50, frame_bytes)
    else:
        schedule = copies(flows, count, env.cycle + 50)
    stalled = getattr(env.memory.write_if, f"{channel}_channel")
    stalled.set_pause_generator(window_pattern(ns_to_cycles(STALL_START_NS), ns_to_cycles(STALL_NS)))
    await run_schedule(env, schedule, drain_ns=14_000 if new else 7_000)

    sent = 2 * count if new else count
    drops = await check_no_pipeline_drop(registers, flows)
    summary = (f"{count} frames of {frame_bytes + 4} bytes on each leg, "
               f"{'new packets' if new else 'copies'}, "
               f"{channel} channel held for {STALL_NS} ns: pipeline drops {drops or 'none'}, "
               f"largest writes outstanding {watch.peak}")
    record(dut, name, summary)
    assert not drops, summary
    await check_all(env, scoreboard, registers, conformance=False)
    assert len(env.tx) == sent, f"{len(env.tx)} of {sent} packets transmitted"


@cocotb.test()
async def awready_stall_copies(dut):
    """awready low for 1.5 us with copies on both legs: no drop."""
    await write_stall(dut, "aw", False, "awready_stall_copies.txt")


@cocotb.test()
async def awready_stall_new_packets(dut):
    """awready low for 1.5 us with new packets on both legs: no drop."""
    await write_stall(dut, "aw", True, "awready_stall_new_packets.txt")


@cocotb.test()
async def wready_stall_new_packets(dut):
    """wready low for 1.5 us with new packets on both legs: no drop."""
    await write_stall(dut, "w", True, "wready_stall_new_packets.txt")


@cocotb.test()
async def awready_stall_three_beat_datagrams(dut):
    """147-byte frames, whose 129-byte datagrams take three beats each: no drop."""
    await write_stall(dut, "aw", True, "awready_stall_147_byte_frames.txt", frame_bytes=143)


@cocotb.test()
async def awready_stall_largest_datagrams(dut):
    """Datagrams of 2,048 bytes, 32 beats each: no drop."""
    await write_stall(dut, "aw", True, "awready_stall_largest_datagrams.txt", frame_bytes=2062)


@cocotb.test()
async def bresp_stall_new_packets(dut):
    """Write responses held for 1.5 us with new packets on both legs: no drop."""
    await write_stall(dut, "b", True, "bresp_stall_new_packets.txt")


# =============================================================================
# Single flow
# =============================================================================

@cocotb.test()
async def single_flow_rate(dut):
    """One flow at 32 Mpps, copies on both legs: every packet sent, none skipped."""
    interval = CYCLES_PER_US // SINGLE_FLOW_MPPS
    offered = 1e6 / (interval * PERIOD_PS)
    share_bytes_per_ns = offered / 1e3 * FRAME_BYTES
    flow = make_flow(40, payload=FRAME_BYTES - 54, ring_log=9, ring_base=0, delay=4_000,
                     rate_x=0.01, rate_t=0.7 / share_bytes_per_ns, tau=2_000)
    env, registers, scoreboard = await start_line_rate(dut, [flow])

    count = int(12_000 * 1000 / PERIOD_PS / interval)
    schedule = copies([flow], count, env.cycle + 50, interval)
    await run_schedule(env, schedule, drain_ns=10_000)

    drops = await check_no_pipeline_drop(registers, [flow])
    rate = port_rate_mpps(env)
    summary = (f"one flow offered {offered:.2f} Mpps on both legs: port {rate:.2f} Mpps, "
               f"{len(env.tx)} of {count} packets sent, drops {drops or 'none'}")
    record(dut, "single_flow.txt", summary)
    assert not drops, summary
    assert len(env.tx) == count, summary
    assert rate >= RATE_MARGIN * SINGLE_FLOW_MPPS, summary
    await check_all(env, scoreboard, registers, conformance=False)
