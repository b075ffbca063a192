# =============================================================================
# test_port_lag.py : port lag at 128-byte line rate, unequal shares
# =============================================================================

import os
from dataclasses import dataclass
from pathlib import Path

import cocotb

from env import ns_to_cycles
from port_lag import check_line_rate, drain, quiet
from test_datapath import start
from traffic import frame_slot_ns, line_rate, make_flow, ring_log_for

BUILD = Path(os.environ.get("SPS_BUILD", "."))

# A fixed bound over ten thousand packets resolves a shortfall of about 0.2 %
# of the port, and the long variant five times less
LONG = os.environ.get("SPS_LONG", "") not in ("", "0")
LENGTH = 5 if LONG else 1

# 124 bytes on the stream, 128 with the FCS
FRAME_BYTES = 124
LATENCY_NS = 500
EGRESS_LATENCY_NS = 1_400
DELAY_NS = 3_000
FIRST_FLOW = 100


@dataclass
class Case:
    shares: list
    tick_ns: int
    count: int
    rate_t: float = 0.0     # multiple of the flow's own rate, 0 for RATE_T zero
    rate_x: float = 0.0
    tau: int = 0


def case_flows(case):
    """One flow per share, each ring the smallest that the rule of Section 4.3 allows."""
    packets_per_ns = 1 / float(frame_slot_ns(FRAME_BYTES))
    total = sum(case.shares)
    rates = [packets_per_ns * share / total for share in case.shares]
    ring_logs = [ring_log_for(rate, DELAY_NS, 0, 2 * LATENCY_NS) for rate in rates]

    # Largest rings first keeps every base a multiple of its ring size
    bases = {}
    base = 0
    for index in sorted(range(len(rates)), key=lambda index: -ring_logs[index]):
        bases[index] = base
        base += 1 << ring_logs[index]

    flows = []
    for index, rate in enumerate(rates):
        bytes_per_ns = rate * FRAME_BYTES
        rate_t = 1 / (case.rate_t * bytes_per_ns) if case.rate_t else 0
        rate_x = 1 / (case.rate_x * bytes_per_ns) if case.rate_x else 0
        flows.append(make_flow(FIRST_FLOW + index, payload=FRAME_BYTES - 54,
                               ring_log=ring_logs[index], ring_base=bases[index], delay=DELAY_NS,
                               rate_x=rate_x, rate_t=rate_t, tau=case.tau,
                               clock_hz=10**9 // case.tick_ns))
    return flows


async def run_case(dut, name, case):
    flows = case_flows(case)
    env, registers, scoreboard = await start(dut, flows, egress_latency=EGRESS_LATENCY_NS)
    env.read_latency = ns_to_cycles(LATENCY_NS)
    env.write_latency = ns_to_cycles(LATENCY_NS)
    dut._log.info("%s: rings %s", name, [flow.params.ring_size for flow in flows])
    quiet(env)

    count = case.count * LENGTH
    schedule = line_rate(env, flows, case.shares, count, env.cycle + 50)
    await env.play(schedule)
    await drain(env, count, DELAY_NS + EGRESS_LATENCY_NS + 2 * LATENCY_NS + 2 * case.tick_ns)
    await check_line_rate(dut, env, registers, scoreboard, flows, (0,), count, case.tick_ns,
                          BUILD / f"{name}.txt")


@cocotb.test()
async def three_flows_shared_deadlines(dut):
    """Shares of 36, 32 and 32 %, about three packets of a flow due together."""
    await run_case(dut, "three_flows_shared_deadlines", Case([36, 32, 32], 100, 10_000))


@cocotb.test()
async def three_flows_distinct_deadlines(dut):
    """Shares of 34, 33 and 33 % on a 1 ns tick, no two packets due together."""
    await run_case(dut, "three_flows_distinct_deadlines", Case([34, 33, 33], 1, 10_000))


@cocotb.test()
async def eight_flows_paced(dut):
    """Eight flows from 30 % down to 5 %, paced at 1.5 and 3 times their rates."""
    await run_case(dut, "eight_flows_paced", Case([30, 20, 15, 10, 10, 5, 5, 5], 100, 12_000,
                                                  rate_t=1.5, rate_x=3.0, tau=20_000))
