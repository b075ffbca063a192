# =============================================================================
# test_review_cases.py : design review cases T2, T3 and U2 end to end
# =============================================================================

import cocotb
from cocotbext.axi.constants import AxiResp

from env import ns_to_cycles
from scoreboard import check_all, run_schedule
from sps_model.counters import Flow, FlowLeg, Global, Group
from test_datapath import start
from traffic import make_flow, spaced

HOLD_RATE_T = 40.0
HOLD_TAU = 100


def rtp_seq(frame_data):
    offset = 18 if frame_data[12:14] == b"\x81\x00" else 14
    return int.from_bytes(frame_data[offset + 30:offset + 32], "big")


def flow_port_seqs(env, scoreboard, flow):
    return [(rtp_seq(frame.data), frame) for frame in env.tx if scoreboard.flow_of(frame) == flow]


def at(flow, seq, cycle, leg=0, origin=0, ssrc=None):
    """A frame of seq whose timestamp follows its send cycle."""
    ns = (cycle - origin) * 25 // 12
    return (cycle, leg, flow.frame(seq=seq, timestamp=ns * flow.clock_hz // 10**9, ssrc=ssrc),
            False)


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


# =============================================================================
# U2: restart of an empty flow at a resync
# =============================================================================

LEG_SKEW = 30
RESTART_GUARD = ns_to_cycles(1_000)


def both_legs(frame_item, skew=LEG_SKEW):
    cycle, _, frame, error = frame_item
    return [(cycle, 0, frame, error), (cycle + skew, 1, frame, error)]


def fail_write_of(env, seq):
    """SLVERR for the write of the datagram that carries RTP seq."""
    def respond(address, index):
        written = int.from_bytes(env.memory.read(address % env.memory.size + 30, 2), "big")
        return AxiResp.SLVERR if written == seq else None
    return respond


def slot_bursts(bursts, scoreboard, flow, seq, after=0):
    slot = (scoreboard.config.buf_base >> 11) + flow.params.ring_base + seq % flow.params.ring_size
    return [burst for burst in bursts if burst.address >> 11 == slot and burst.cycle >= after]


async def flow_counts(registers, flow):
    counts = {}
    for leg in range(2):
        for index in (FlowLeg.ACCEPTED, FlowLeg.TOO_FAR, FlowLeg.LATE, FlowLeg.DUPLICATE):
            counts[f"{index.name}[{leg}]"] = await registers.counter(Group.FLOW_LEG, index, leg,
                                                                      flow.flow)
    for index in (Flow.RESYNC, Flow.DISCARDED, Flow.SKIPPED):
        counts[index.name] = await registers.counter(Group.FLOW, index, 0, flow.flow)
    counts["WRITE_ERROR"] = await registers.counter(Group.GLOBAL, Global.WRITE_ERROR)
    return counts


async def finish_restart_case(dut, env, registers, scoreboard, flow, wanted_seqs, wanted, errors):
    seqs = [seq for seq, _ in flow_port_seqs(env, scoreboard, flow.flow)]
    if seqs != wanted_seqs:
        errors.append(f"port {seqs}, expected {wanted_seqs}")
    counts = await flow_counts(registers, flow)
    wrong = {name: counts[name] for name, value in wanted.items() if counts[name] != value}
    if wrong:
        errors.append(f"counters {wrong}, expected {({name: wanted[name] for name in wrong})}")
    dut._log.info("port %s, %s", seqs, counts)
    try:
        await check_all(env, scoreboard, registers)
    except AssertionError as error:
        errors.append(str(error))

    # The scoreboard compares FC_RESYNC, FC_TS_JUMP and FC_FLUSHED, so the
    # other flow counters are compared here
    for index in Flow:
        value = await registers.counter(Group.FLOW, index, 0, flow.flow)
        expect = scoreboard.model.counters.get(Group.FLOW, index, 0, flow.flow)
        if value != expect:
            errors.append(f"{index.name} {value}, the model {expect}")
    assert not errors, "; ".join(errors)


@cocotb.test()
async def empty_flow_restarts_at_resync(dut):
    """Review finding U2 at N = 4, K = 2: the resync restarts the emptied flow.

    5 to 9 are read, so B = 10. 10 to 12 are lost on both legs and 13 comes
    on leg 0 alone, where its write is answered with SLVERR, so H = 13 and
    nothing of the window reaches the playout. 14 to 16 are too far and no
    candidates, 17 and 18 on leg 0 are the run whose resync maps 18 to 15,
    beyond the window, and the flow restarts there.

    The FREE of a read or discarded packet passes through the egress or
    playout and the merge some cycles after its AXI response, and until then
    the flow still holds a slot. Packets are therefore 4 us apart, and the
    case checks that the last read and the failed write end at least 1 us
    before 18 is sent, so that the flow is empty at the resync in the block
    as in the model.
    """
    flow = make_flow(170, ring_log=2, ring_base=4096, delay=1_000, rate_x=0.01, rate_t=0.05,
                     tau=2_000)
    env, registers, scoreboard = await start(dut, [flow], resync_k=2)
    env.faults.write_error = fail_write_of(env, 13)
    interval = ns_to_cycles(4_000)
    origin = env.cycle + 50
    schedule = []
    sent_at = {}
    for seq in list(range(5, 10)) + [13] + list(range(14, 26)):
        sent_at[seq] = origin + (seq - 5) * interval
        item = at(flow, seq, sent_at[seq], origin=origin)
        schedule += [item] if seq == 13 else both_legs(item)
    await run_schedule(env, spaced(schedule))

    # The flow was empty at the resync
    errors = []
    restart = sent_at[18]
    failed = [burst for burst in slot_bursts(env.aw, scoreboard, flow, 13, sent_at[13])
              if burst.resp == AxiResp.SLVERR]
    if len(failed) != 1 or failed[0].done_cycle > restart - RESTART_GUARD:
        errors.append(f"write of 13 not failed well before 18 was sent at {restart}: {failed}")
    reads = [burst for burst in env.ar if burst.cycle < restart]
    if len(reads) != 5 or reads[-1].done_cycle > restart - RESTART_GUARD:
        errors.append(f"{len(reads)} reads before the resync, the last done at "
                      f"{reads[-1].done_cycle if reads else None}, 18 sent at {restart}")

    # 14 to 17 too far on both legs, 18 restarts the flow at ext 15
    wanted = {"TOO_FAR[0]": 4, "TOO_FAR[1]": 4, "RESYNC": 1, "DISCARDED": 1, "SKIPPED": 0,
              "WRITE_ERROR": 1, "ACCEPTED[0]": 14, "LATE[0]": 0, "LATE[1]": 0}
    await finish_restart_case(dut, env, registers, scoreboard, flow,
                              list(range(5, 10)) + list(range(18, 26)), wanted, errors)


@cocotb.test()
async def resync_stands_while_a_packet_is_held(dut):
    """A resync beyond the window stands while 10 is held, a later one restarts.

    N = 4, K = 2 and DELAY 8 us. 10 is the START and waits at the playout,
    11 and 12 are lost, and the write of 13 fails, so B = 10 and H = 13. A
    sender with a new SSRC starts at 1000, 4 us apart. Its resync at 1001
    maps to 15, beyond the window, and stands with B and H unchanged while 10
    is stored. 10 is read near 8.7 us. 1002 and 1003 map to 16 and 17 and are
    too far, and the resync at 1004 finds the flow empty and restarts it.

    The FREE of 10 reaches the merge some cycles after its read ends, so the
    case checks that the read starts at least 1 us after 1001 was received
    and ends at least 1 us before 1004 is sent.
    """
    flow = make_flow(171, ring_log=2, ring_base=4096, delay=8_000, rate_x=0.01, rate_t=0.05,
                     tau=2_000)
    env, registers, scoreboard = await start(dut, [flow], resync_k=2)
    env.faults.write_error = fail_write_of(env, 13)
    interval = ns_to_cycles(4_000)
    origin = env.cycle + 50
    schedule = both_legs(at(flow, 10, origin, origin=origin))
    schedule.append(at(flow, 13, origin + ns_to_cycles(1_000), origin=origin))
    sent_at = {}
    for seq in range(1000, 1010):
        sent_at[seq] = origin + ns_to_cycles(2_000) + (seq - 1000) * interval
        schedule += both_legs(at(flow, seq, sent_at[seq], origin=origin, ssrc=0x7777))
    await run_schedule(env, spaced(schedule), drain_ns=12_000)

    # 10 was held at the first resync and read before the second
    errors = []
    reads = slot_bursts(env.ar, scoreboard, flow, 10, origin)
    if not reads or reads[0].done_cycle is None:
        errors.append("10 never read")
    elif (reads[0].cycle < sent_at[1001] + RESTART_GUARD
          or reads[0].done_cycle > sent_at[1004] - RESTART_GUARD):
        errors.append(f"10 read from {reads[0].cycle} to {reads[0].done_cycle}, not between "
                      f"1001 at {sent_at[1001]} and 1004 at {sent_at[1004]}")

    # 1001 to 1003 too far on both legs, two resyncs, 1004 restarts the flow at ext 15
    wanted = {"TOO_FAR[0]": 3, "TOO_FAR[1]": 3, "RESYNC": 2, "DISCARDED": 1, "SKIPPED": 0,
              "WRITE_ERROR": 1, "ACCEPTED[0]": 8, "LATE[0]": 0, "LATE[1]": 0}
    await finish_restart_case(dut, env, registers, scoreboard, flow,
                              [10] + list(range(1004, 1010)), wanted, errors)
