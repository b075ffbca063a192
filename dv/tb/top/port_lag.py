# =============================================================================
# port_lag.py : departures against an ideal port, pipeline drops
# =============================================================================

import logging
import math
from dataclasses import dataclass

from cocotb.triggers import ClockCycles

from env import ns_to_cycles
from sps_model.counters import Flow, FlowLeg, Group, Rx
from sps_model.fixed import RATE_FRAC
from sps_model.params import PACER_SLACK_NS

from scoreboard import check_all

CYCLE_NS = 25 / 12
NOW_STEP_NS = 3
CREDIT_ROUND_TRIP_CYCLES = 24
RELEASE_TO_TEST_CYCLES = 10
DEPARTURE_GRANULARITY_NS = 33
WINDOW = 1_000

# =============================================================================
# Lag bound
# =============================================================================
#
# Offered load equals the port rate, so a port that keeps up loses no slot for
# good while packets wait. Its departures can trail the ideal port (the first
# departure plus one port slot per frame) only by what delays a busy period's
# first packet against the first departure of the run. Each term below is a
# figure of the datasheet, not of a run.
#
#   deadline phase     TICK                  a flow's anchor puts its deadlines up
#                                            to one TICK after its arrivals (11.1)
#   entry of a batch   2 x batch cycles      one regulator test per packet due
#                                            together and one per departure (12.5),
#                                            batch = ceil(TICK / slot)
#   third packet       24 + 10 cycles        a flow's two buffered packets leave
#                                            together, and its third waits for the
#                                            credit round trip (12.4) and the test
#                                            of its RELEASE (12.5)
#   granularity        33 ns                 departure granularity (12.4)
#   pacer and launch   4 ns + 3 ns           pacer slack (12.3) and the step of now
#                                            at the launch (13.3)
#
# The pacer never lets the port run ahead of the ideal port by more than its
# slack, so the lag must not fall below -(4 + 3) ns either.


def lag_bound_ns(tick_ns, slot_ns):
    batch = math.ceil(tick_ns / slot_ns)
    return (tick_ns
            + 2 * batch * CYCLE_NS
            + (CREDIT_ROUND_TRIP_CYCLES + RELEASE_TO_TEST_CYCLES) * CYCLE_NS
            + DEPARTURE_GRANULARITY_NS
            + PACER_SLACK_NS + NOW_STEP_NS)


LAG_FLOOR_NS = -(PACER_SLACK_NS + NOW_STEP_NS)


# =============================================================================
# Measurement
# =============================================================================

@dataclass
class PortLag:
    departures: int
    mpps: float
    window_low: float
    window_high: float
    least: float
    worst: float
    worst_at: int
    growth: float

    def text(self):
        return (f"port {self.mpps:.2f} Mpps over the first {self.departures} departures "
                f"({self.window_low:.2f} to {self.window_high:.2f} Mpps per {WINDOW}), "
                f"lag {self.least:.1f} to {self.worst:.1f} ns (worst at departure "
                f"{self.worst_at}), growth {self.growth:.1f} ns per {WINDOW}")


def port_slot_ns(config, length):
    return (length + config.port_overhead) * config.port_rate / (1 << RATE_FRAC)


def measure(env, config, until):
    """Lag of each first beat behind the first one plus the port slots of the frames before.

    The worst lag is taken over every departure. The rates and the growth are
    taken over the departures up to until, the launch of the last packet
    offered, because the backlog of a port that fell behind drains after it
    at the rate of the flows left.
    """
    frames = env.tx
    if len(frames) < 2:
        return None
    start = frames[0].now
    ideal = 0.0
    lags = []
    for frame in frames:
        lags.append(frame.now - start - ideal)
        ideal += port_slot_ns(config, len(frame.data))
    worst = max(range(len(lags)), key=lambda k: lags[k])

    count = max(2, sum(1 for frame in frames if frame.now <= until))
    span = frames[count - 1].now - start
    windows = [WINDOW / (frames[index + WINDOW].now - frames[index].now) * 1e3
               for index in range(0, count - WINDOW, WINDOW)] or [(count - 1) / span * 1e3]

    # Least-squares slope of the lag over the departure number
    mean_k = (count - 1) / 2
    mean_lag = sum(lags[:count]) / count
    slope = (sum((k - mean_k) * (lag - mean_lag) for k, lag in enumerate(lags[:count]))
             / sum((k - mean_k) ** 2 for k in range(count)))
    return PortLag(count, (count - 1) / span * 1e3, min(windows), max(windows), min(lags),
                   lags[worst], worst, slope * WINDOW)


def quiet(env):
    """Silence the per-frame log lines of the stream models, which slow long runs.

    The models log to the logger of the design itself, so each gets one of its
    own rather than a level on the shared one.
    """
    streams = logging.getLogger(f"{env.dut._log.name}.streams")
    streams.setLevel(logging.WARNING)
    for model in env.rx_source + [env.tx_sink]:
        model.log = streams


async def drain(env, expected, settle_ns, quiet_ns=3_000, step_ns=500):
    """Wait for the port to send expected frames, or to stay quiet once settle_ns has passed."""
    step = ns_to_cycles(step_ns)
    waited = 0
    last_count, last_change = len(env.tx), 0
    while len(env.tx) < expected:
        await ClockCycles(env.dut.clk_i, step)
        waited += step_ns
        if len(env.tx) != last_count:
            last_count, last_change = len(env.tx), waited
        elif waited >= settle_ns and waited - last_change >= quiet_ns:
            break
    await ClockCycles(env.dut.clk_i, ns_to_cycles(1_000))


# =============================================================================
# Drops
# =============================================================================

async def pipeline_drops(registers, flows, legs):
    """Counters that must stay zero at line rate, by name and place, where they are not."""
    counts = {}
    for leg in (0, 1):
        for reason in (Rx.BUF_OVERFLOW, Rx.DESC_OVERFLOW):
            counts[f"RXC_{reason.name} leg {leg}"] = await registers.counter(Group.LEG, reason, leg)
        # The frame treated as in progress at reset is the only one not ready
        not_ready = await registers.counter(Group.LEG, Rx.NOT_READY, leg)
        counts[f"RXC_NOT_READY leg {leg}"] = not_ready - 1
    for flow in flows:
        for leg in legs:
            for reason in (FlowLeg.LATE, FlowLeg.TOO_FAR, FlowLeg.OVERRUN, FlowLeg.STALE):
                counts[f"FLC_{reason.name} flow {flow.flow} leg {leg}"] = await registers.counter(
                    Group.FLOW_LEG, reason, leg, flow.flow)
        for reason in (Flow.SKIPPED, Flow.DISCARDED, Flow.LATE_LAUNCH):
            counts[f"FC_{reason.name} flow {flow.flow}"] = await registers.counter(
                Group.FLOW, reason, 0, flow.flow)
    return {name: value for name, value in counts.items() if value}


def totals(drops):
    result = {}
    for name, value in drops.items():
        counter = name.split()[0]
        result[counter] = result.get(counter, 0) + value
    return result


# =============================================================================
# Verdict
# =============================================================================

async def check_line_rate(dut, env, registers, scoreboard, flows, legs, offered, tick_ns, report,
                          figures=()):
    """Every packet sent, the lag within its bound, no drop, then the scoreboard.

    Writes the figures, and any given with them, to the file report in any
    case, and fails with every problem found, the lag first.
    """
    config = scoreboard.config
    slot = port_slot_ns(config, len(env.tx[0].data)) if env.tx else 0
    bound = lag_bound_ns(tick_ns, slot) if env.tx else 0
    last_arrival = max(frame.arrival for frame in env.rx)
    delay = max(flow.params.delay for flow in flows)
    lag = measure(env, config, last_arrival + delay + tick_ns + config.egress_latency)
    drops = await pipeline_drops(registers, flows, legs)

    summary = ", ".join([f"{len(env.tx)} of {offered} packets sent",
                         lag.text() if lag else "no lag measured",
                         f"lag bound {LAG_FLOOR_NS} to {bound:.1f} ns",
                         f"drops {totals(drops) or 'none'}", *figures])
    dut._log.info(summary)
    report.write_text(summary + "\n")
    with report.with_suffix(".csv").open("w") as table:
        table.write("first_beat_ns,flow\n")
        for frame in env.tx:
            table.write(f"{frame.now},{scoreboard.flow_of(frame)}\n")

    problems = []
    if lag is not None and lag.worst > bound:
        problems.append(f"lag {lag.worst:.1f} ns at departure {lag.worst_at} beyond the "
                        f"{bound:.1f} ns bound, growth {lag.growth:.1f} ns per {WINDOW}")
    if lag is not None and lag.least < LAG_FLOOR_NS:
        problems.append(f"port ran {-lag.least:.1f} ns ahead of the ideal port")
    if len(env.tx) != offered:
        problems.append(f"{len(env.tx)} of {offered} packets sent")
    if drops:
        problems.append(f"drops {drops}")
    try:
        await check_all(env, scoreboard, registers)
    except AssertionError as error:
        problems.append(f"scoreboard: {error}")
    assert not problems, "; ".join(problems)
    return lag
