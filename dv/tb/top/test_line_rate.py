# =============================================================================
# test_line_rate.py : 128-byte frames at line rate on both legs
# =============================================================================

import os
from pathlib import Path

import cocotb

from env import PERIOD_PS, ns_to_cycles, window_pattern
from scoreboard import check_all, run_schedule
from sps_model.counters import Flow, Group, Rx
from test_datapath import start
from traffic import make_flow, wire_cycles

BUILD = Path(os.environ.get("SPS_BUILD", "."))

# 124 bytes on the stream, 128 with the FCS that the MAC strips
FRAME_BYTES = 124
WEIGHTS = [8, 6, 4, 3, 2, 2, 1, 1]
TRAFFIC_NS = 24_000
LATENCY_NS = 500
AW_STALL_NS = 400


def weighted_order(weights, count):
    """Smooth weighted round robin over the flows, count picks."""
    credit = [0] * len(weights)
    total = sum(weights)
    order = []
    for _ in range(count):
        for index, weight in enumerate(weights):
            credit[index] += weight
        pick = max(range(len(weights)), key=lambda index: credit[index])
        credit[pick] -= total
        order.append(pick)
    return order


@cocotb.test()
async def line_rate_128_byte_frames(dut):
    """128-byte frames on both legs at line rate, eight unequal flows, slow DRAM, an awready stall."""
    interval = wire_cycles(FRAME_BYTES)
    packet_rate = 1e3 / (interval * PERIOD_PS / 1000)
    total = sum(WEIGHTS)
    flows = []
    for index, weight in enumerate(WEIGHTS):
        share_bytes_per_ns = packet_rate / 1e3 * weight / total * FRAME_BYTES
        flows.append(make_flow(100 + index, payload=FRAME_BYTES - 54, ring_log=9,
                               ring_base=index * 512, delay=4_000, rate_x=0.01,
                               rate_t=0.7 / share_bytes_per_ns, tau=2_000))
    env, registers, scoreboard = await start(dut, flows, egress_latency=0)
    env.read_latency = ns_to_cycles(LATENCY_NS)
    env.write_latency = ns_to_cycles(LATENCY_NS)

    # Copies on both legs, leg 1 two cycles behind
    count = int(TRAFFIC_NS * 1000 / PERIOD_PS / interval)
    start_cycle = env.cycle + 50
    schedule = []
    for number, pick in enumerate(weighted_order(WEIGHTS, count)):
        flow = flows[pick]
        cycle = start_cycle + int(number * interval)
        ns = cycle * PERIOD_PS // 1000
        frame = flow.frame(seq=flow.seq, timestamp=flow.timestamp + ns * flow.clock_hz // 10**9)
        flow.seq = (flow.seq + 1) & 0xFFFF
        schedule += [(cycle, 0, frame, False), (cycle + 2, 1, frame, False)]
    assert all(len(item[2]) == FRAME_BYTES for item in schedule)

    stall_start = ns_to_cycles(TRAFFIC_NS // 2)
    env.memory.write_if.aw_channel.set_pause_generator(
        window_pattern(stall_start, ns_to_cycles(AW_STALL_NS)))
    await run_schedule(env, schedule, drain_ns=12_000)
    await check_all(env, scoreboard, registers, conformance=False)

    # No drop inside the block
    for leg in range(2):
        for reason in (Rx.BUF_OVERFLOW, Rx.DESC_OVERFLOW, Rx.NOT_READY):
            value = await registers.counter(Group.LEG, reason, leg)
            expect = 1 if reason == Rx.NOT_READY else 0
            assert value == expect, f"leg {leg} {reason.name} {value}"
    for flow in flows:
        assert await registers.counter(Group.FLOW, Flow.SKIPPED, 0, flow.flow) == 0
    assert len(env.tx) == count, f"{len(env.tx)} of {count} packets transmitted"

    # Port rate over the middle half of the transmitted frames
    firsts = [frame.first_cycle for frame in env.tx]
    low, high = len(firsts) // 4, 3 * len(firsts) // 4
    span_ns = (firsts[high] - firsts[low]) * PERIOD_PS / 1000
    port_rate = (high - low) / span_ns * 1e3
    outstanding = env.outstanding_reads()
    report = (f"offered {packet_rate:.1f} Mpps per leg, port {port_rate:.1f} Mpps, "
              f"{count} packets, largest reads outstanding {outstanding}")
    dut._log.info(report)
    (BUILD / "line_rate.txt").write_text(report + "\n")
    assert port_rate >= 0.99 * packet_rate, report
    assert outstanding <= 64, report
