# =============================================================================
# test_review_cases.py : design review cases T2 and T3 end to end
# =============================================================================

import cocotb

from env import ns_to_cycles
from scoreboard import check_all, run_schedule
from sps_model.counters import Flow, FlowLeg, Group
from test_datapath import start
from traffic import make_flow, spaced

HOLD_RATE_T = 40.0
HOLD_TAU = 100


def rtp_seq(frame_data):
    offset = 18 if frame_data[12:14] == b"\x81\x00" else 14
    return int.from_bytes(frame_data[offset + 30:offset + 32], "big")


def flow_port_seqs(env, scoreboard, flow):
    return [(rtp_seq(frame.data), frame) for frame in env.tx if scoreboard.flow_of(frame) == flow]


def at(flow, seq, cycle, leg=0, origin=0):
    """A frame of seq whose timestamp follows its send cycle."""
    ns = (cycle - origin) * 25 // 12
    return (cycle, leg, flow.frame(seq=seq, timestamp=ns * flow.clock_hz // 10**9), False)


# =============================================================================
# T3: a discard above a released packet that still waits
# =============================================================================

async def held_packet_case(dut, ring_log, first, held, last_in_burst):
    """held waits for G, held + 2 is released past a skipped held + 1, whose
    late copy is discarded, and leg 0's held + N arrives while B is still
    held. That copy is too far and starts no resync. Leg 1's copy of held + N
    comes after held has been read and is delivered in order.
    """
    size = 1 << ring_log
    flow = make_flow(150 + ring_log, ring_log=ring_log, ring_base=4096, delay=1_000,
                     rate_x=0.01, rate_t=HOLD_RATE_T, tau=HOLD_TAU)
    # With a run length of 1, a too-far packet that started a run would resync at once
    env, registers, scoreboard = await start(dut, [flow], resync_k=1)
    interval = ns_to_cycles(6_000)
    origin = env.cycle + 50
    schedule = []

    # Steady packets, spaced wider than T, so nothing waits
    cycle = origin
    for seq in range(first, held):
        schedule.append(at(flow, seq, cycle, origin=origin))
        cycle += interval
    held_cycle = cycle - interval + ns_to_cycles(500)

    # held + 1 is lost on leg 0, and the burst behind it comes once the one
    # before held has been read, so the window base is held
    schedule.append(at(flow, held, held_cycle, origin=origin))
    burst_start = held_cycle + ns_to_cycles(1_500)
    burst_cycle = burst_start
    for seq in range(held + 2, last_in_burst + 1):
        schedule.append(at(flow, seq, burst_cycle, origin=origin))
        burst_cycle += ns_to_cycles(100)

    # The late copy comes after held + 2 has been released past it
    release_cycle = burst_start + ns_to_cycles(1_200)
    late_cycle = max(burst_cycle, release_cycle) + ns_to_cycles(400)
    schedule.append(at(flow, held + 1, late_cycle, leg=1, origin=origin))

    # held + N on leg 0 after the discard, while held still waits for G
    target = held + size
    target_cycle = late_cycle + ns_to_cycles(600)
    early = at(flow, target, target_cycle, origin=origin)
    schedule.append(early)

    # The same packet on leg 1 once held has left and B has moved past it.
    # held departs about L x RATE_T after the one before it, some 2 us after
    # the early copy.
    lagging_cycle = target_cycle + ns_to_cycles(5_000)
    schedule.append((lagging_cycle, 1, early[2], False))

    # The flow goes on once the regulator has drained
    tail_cycle = target_cycle + ns_to_cycles(int((size + 2) * 124 * HOLD_RATE_T) + 4_000)
    for seq in range(target + 1, target + 4):
        schedule.append(at(flow, seq, tail_cycle, origin=origin))
        tail_cycle += interval
    await run_schedule(env, spaced(schedule), drain_ns=int(8 * 124 * HOLD_RATE_T))

    # The case was reached as stated
    port = flow_port_seqs(env, scoreboard, flow.flow)
    seqs = [seq for seq, _ in port]
    held_slot = (scoreboard.config.buf_base >> 11) + flow.params.ring_base + held % size
    reads = [burst for burst in env.ar
             if burst.address >> 11 == held_slot and burst.cycle > held_cycle]
    assert reads, f"held packet {held} never read, port {seqs}"
    assert reads[0].cycle > target_cycle, \
        f"held packet {held} read at cycle {reads[0].cycle}, before {target} was sent at " \
        f"{target_cycle}"
    assert reads[0].done_cycle is not None and reads[0].done_cycle < lagging_cycle, \
        f"held packet {held} read until cycle {reads[0].done_cycle}, after the copy of " \
        f"{target} on leg 1 was sent at {lagging_cycle}"
    before_slot = (scoreboard.config.buf_base >> 11) + flow.params.ring_base + (held - 1) % size
    before = [burst.done_cycle for burst in env.ar
              if burst.address >> 11 == before_slot and burst.cycle > held_cycle - interval]
    assert before and before[0] < burst_start, \
        f"packet {held - 1} read at {before}, not before the burst at {burst_start}"
    assert held + 1 not in seqs, f"late copy of {held + 1} was sent"

    # Every packet but held + 1 is delivered once, in order
    errors = []
    if seqs != sorted(set(seqs)):
        errors.append(f"port order {seqs}")
    sent = [seq for seq in range(first, target + 4) if seq != held + 1]
    missing = [seq for seq in sent if seq not in seqs]
    if missing:
        errors.append(f"{missing} never sent, port {seqs}")

    # Leg 0's copy of held + N too far, leg 1's accepted, no resync
    counts = {}
    for leg in range(2):
        for index in (FlowLeg.ACCEPTED, FlowLeg.TOO_FAR, FlowLeg.OVERRUN, FlowLeg.DUPLICATE):
            counts[f"{index.name}[{leg}]"] = await registers.counter(Group.FLOW_LEG, index, leg,
                                                                      flow.flow)
    for index in (Flow.RESYNC, Flow.DISCARDED):
        counts[index.name] = await registers.counter(Group.FLOW, index, 0, flow.flow)
    wanted = {"TOO_FAR[0]": 1, "TOO_FAR[1]": 0, "OVERRUN[0]": 0, "OVERRUN[1]": 0,
              "DUPLICATE[0]": 0, "DUPLICATE[1]": 0, "ACCEPTED[1]": 2,
              "RESYNC": 0, "DISCARDED": 1}
    wrong = {name: counts[name] for name, value in wanted.items() if counts[name] != value}
    if wrong:
        errors.append(f"counters {wrong}, expected {({name: wanted[name] for name in wrong})}")
    if errors:
        errors.append(f"counts {counts}")
    dut._log.info("port %s, %s", seqs, counts)
    try:
        await check_all(env, scoreboard, registers)
    except AssertionError as error:
        errors.append(str(error))
    assert not errors, "; ".join(errors)


@cocotb.test()
async def held_packet_ring_of_4(dut):
    """Review finding T3 at N = 4: 14 is too far while 10 waits, its leg 1 copy is delivered."""
    await held_packet_case(dut, 2, 5, 10, 13)


@cocotb.test()
async def held_packet_ring_of_16(dut):
    """Review finding T3 at N = 16: 116 is too far while 100 waits, its leg 1 copy is delivered."""
    await held_packet_case(dut, 4, 96, 100, 115)


# =============================================================================
# T2: a packet stored just after a later, overdue packet is released
# =============================================================================

OFFSETS = list(range(-4, 16)) + [40, 100]


@cocotb.test()
async def stored_after_overdue_release(dut):
    """Review finding T2: the earlier packet is either released first or discarded."""
    flows = [make_flow(200 + index, ring_log=4, ring_base=5120 + 16 * index, delay=500,
                       rate_x=0.01, rate_t=0.05, tau=2_000) for index in range(len(OFFSETS))]
    env, registers, scoreboard = await start(dut, flows)
    schedule = []
    cycle = env.cycle + 50
    trials = []
    for flow, offset in zip(flows, OFFSETS):
        # START at ts 0, then ext 102 overdue on leg 0 and ext 101 on leg 1, offset cycles apart
        base = cycle
        schedule.append((base, 0, flow.frame(seq=100, timestamp=0), False))
        later = base + ns_to_cycles(4_000)
        schedule.append((later, 0, flow.frame(seq=102, timestamp=2), False))
        schedule.append((later + offset, 1, flow.frame(seq=101, timestamp=1), False))
        trials.append((flow, offset))
        cycle = later + ns_to_cycles(4_000)
    await run_schedule(env, schedule)

    errors = []
    base_address = scoreboard.config.buf_base
    done = {}
    for burst in env.aw:
        done[(burst.address - base_address) // 2048] = burst.done_cycle
    outcomes = {}
    for flow, offset in trials:
        seqs = [seq for seq, _ in flow_port_seqs(env, scoreboard, flow.flow)]
        skipped = await registers.counter(Group.FLOW, Flow.SKIPPED, 0, flow.flow)
        discarded = await registers.counter(Group.FLOW, Flow.DISCARDED, 0, flow.flow)
        ring = flow.params.ring_base
        gap = done.get(ring + (101 % 16), 0) - done.get(ring + (102 % 16), 0)
        if (seqs, skipped, discarded) == ([100, 101, 102], 0, 0):
            outcome = "released"
        elif (seqs, skipped, discarded) == ([100, 102], 1, 1):
            outcome = "discarded"
        else:
            errors.append(f"offset {offset}: port {seqs}, FC_SKIPPED {skipped}, "
                          f"FC_DISCARDED {discarded}")
            continue
        outcomes[offset] = (outcome, gap)

        # Stored before the later packet, so present at its evaluation
        if gap < 0 and outcome != "released":
            errors.append(f"offset {offset}: written {-gap} cycles ahead, yet discarded")
        # Stored long after the release
        if gap > 64 and outcome != "discarded":
            errors.append(f"offset {offset}: written {gap} cycles after, yet released")
    dut._log.info("offset: (outcome, write completion gap) %s", outcomes)
    assert not errors, "; ".join(errors)
    assert {outcome for outcome, _ in outcomes.values()} == {"released", "discarded"}, \
        f"the offsets did not reach both sides of the race: {outcomes}"
    await check_all(env, scoreboard, registers, conformance=False)
