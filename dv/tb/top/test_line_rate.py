# =============================================================================
# test_line_rate.py : 128-byte frames at line rate on both legs
# =============================================================================

import os
from pathlib import Path

import cocotb

from env import ns_to_cycles, window_pattern
from port_lag import check_line_rate, drain, quiet
from test_datapath import start
from traffic import frame_slot_ns, line_rate, make_flow

BUILD = Path(os.environ.get("SPS_BUILD", "."))
LONG = os.environ.get("SPS_LONG", "") not in ("", "0")

# 124 bytes on the stream, 128 with the FCS that the MAC strips
FRAME_BYTES = 124
WEIGHTS = [8, 6, 4, 3, 2, 2, 1, 1]
COUNT = 60_000 if LONG else 12_000
TICK_NS = 100
DELAY_NS = 4_000
LATENCY_NS = 500
EGRESS_LATENCY_NS = 1_400
AW_STALL_NS = 400
READS_LIMIT = 64


@cocotb.test()
async def line_rate_128_byte_frames(dut):
    """128-byte frames on both legs at line rate, eight unequal flows, slow DRAM, an awready stall."""
    slot_ns = float(frame_slot_ns(FRAME_BYTES))
    total = sum(WEIGHTS)
    flows = []
    for index, weight in enumerate(WEIGHTS):
        share_bytes_per_ns = weight / total / slot_ns * FRAME_BYTES
        flows.append(make_flow(100 + index, payload=FRAME_BYTES - 54, ring_log=9,
                               ring_base=index * 512, delay=DELAY_NS, rate_x=0.01,
                               rate_t=0.7 / share_bytes_per_ns, tau=2_000,
                               clock_hz=10**9 // TICK_NS))

    # The launch hold makes the first beats on the port the scheduler's departures
    env, registers, scoreboard = await start(dut, flows, egress_latency=EGRESS_LATENCY_NS)
    env.read_latency = ns_to_cycles(LATENCY_NS)
    env.write_latency = ns_to_cycles(LATENCY_NS)
    quiet(env)

    # Copies on both legs, leg 1 two cycles behind, awready low halfway through
    schedule = line_rate(env, flows, WEIGHTS, COUNT, env.cycle + 50, legs=(0, 1))
    assert all(len(item[2]) == FRAME_BYTES for item in schedule)
    traffic_ns = int(COUNT * slot_ns)
    env.memory.write_if.aw_channel.set_pause_generator(
        window_pattern(ns_to_cycles(traffic_ns // 2), ns_to_cycles(AW_STALL_NS)))
    await env.play(schedule)
    await drain(env, COUNT, DELAY_NS + EGRESS_LATENCY_NS + 2 * LATENCY_NS + 2 * TICK_NS)

    outstanding = env.outstanding_reads()
    await check_line_rate(dut, env, registers, scoreboard, flows, (0, 1), COUNT, TICK_NS,
                          BUILD / "line_rate.txt",
                          [f"largest reads outstanding {outstanding} (limit {READS_LIMIT})"])
    assert outstanding <= READS_LIMIT, f"{outstanding} reads outstanding"
