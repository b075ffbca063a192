# =============================================================================
# test_scheduling.py : departure order of a congested port
# =============================================================================

import random

import cocotb

from sps_model import params as p
from test_datapath import start
from traffic import make_flow, spaced

FLOWS = range(200, 216)
TAUS = (0, 100, 200)
JITTERS = (0, 0, 300, 600)
DELAY_NS = 6_000
ROUND_NS = 4_000
ROUNDS = 16
SEED = 23


def scheduling_flows(generator):
    """Equal rates, with every class and TAU pair present at least once."""
    pairs = [(class_two, tau) for class_two in (0, 1) for tau in TAUS]
    pairs += [generator.choice(pairs) for _ in range(len(FLOWS) - len(pairs))]
    generator.shuffle(pairs)
    return [make_flow(flow, delay=DELAY_NS, rate_x=0.08, rate_t=2.0, tau=tau, class_two=class_two,
                      clock_hz=1_000_000_000)
            for flow, (class_two, tau) in zip(FLOWS, pairs)]


@cocotb.test()
async def edd_order_under_congestion(dut):
    """Rounds of packets due together on a 1 Gb/s port, both classes, three deltas."""
    generator = random.Random(SEED)
    flows = scheduling_flows(generator)
    env, registers, scoreboard = await start(dut, flows, port_rate=1 << 32)

    # Anchors
    cycle = env.cycle + 50
    anchors = {}
    schedule = []
    for flow in flows:
        anchors[flow.flow] = flow.frame(seq=0, timestamp=0)
        schedule += [(cycle, leg, anchors[flow.flow], False) for leg in (0, 1)]
        cycle += 4
    await env.play(spaced(schedule))
    arrival = {}
    for frame in env.rx:
        for flow in flows:
            if frame.data == anchors[flow.flow]:
                arrival.setdefault(flow.flow, frame.arrival)
    assert len(arrival) == len(flows), "an anchor frame was not seen"

    # A tick of exactly 1 ns lets every deadline be placed on a chosen
    # nanosecond, so several flows share a deadline in each round.
    schedule = []
    first_deadline = env.now(env.cycle) + DELAY_NS + 5_000
    for round_index in range(ROUNDS):
        deadline = first_deadline + round_index * ROUND_NS
        for flow in flows:
            if generator.random() < 0.25:
                continue
            target = deadline + generator.choice(JITTERS)
            timestamp = target - DELAY_NS - arrival[flow.flow]
            frame = flow.frame(seq=round_index + 1, timestamp=timestamp)
            send = env.time_of_ns(deadline - DELAY_NS + generator.randrange(0, 1_000))
            for leg in (0, 1):
                schedule.append((send + leg * generator.randrange(0, 40), leg, frame, False))
    await env.play(spaced(schedule))
    await env.wait_cycles((ROUND_NS + DELAY_NS + 4_000) * 12 // 25)

    # Checks
    scoreboard.run_model()
    scoreboard.check_delivery()
    scoreboard.check_memory()
    scoreboard.check_port_conformance()
    counts = scoreboard.check_scheduling()
    await scoreboard.check_counters(registers)
    dut._log.info("waiting packets put behind a departure by class %d, due date %d, entry order "
                  "%d, too close to compare %d; equal due dates released together, in free order, "
                  "%d (%d of them left in flow number order)", counts["class"], counts["due"],
                  counts["entry"], counts["close"], counts["together"], counts["flow_order"])
    assert not await registers.get("IRQ_STATUS") & (1 << p.IRQ_LATE_LAUNCH), \
        "a late launch leaves departure times unknown"
    assert len(env.tx) == len(scoreboard.model.sent), (len(env.tx), len(scoreboard.model.sent))
    # Equal due dates in the model come from packets released together, whose
    # order Section 12.3 leaves free; the shaper's cycle testbench checks
    # entry order among equal due dates exactly
    assert all(counts[rule] for rule in ("class", "due", "together")), \
        f"a scheduling rule was never exercised: {counts}"
    scoreboard.finish()
