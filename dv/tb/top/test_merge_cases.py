# =============================================================================
# test_merge_cases.py : restarts, stale sources, gaps and lagging legs
# =============================================================================

import cocotb

from scoreboard import check_all, run_schedule
from sps_model.counters import Flow, FlowLeg, Group
from test_datapath import start
from traffic import make_flow, paced, spaced


def restart_schedule(flow, env, count, new_ssrc, skew_cycles, new_seq=40000):
    """count packets, then a restart with a new sequence base, legs skewed."""
    old = paced([flow], count, 60, env.cycle + 50, skew=(0, skew_cycles))
    flow.seq = new_seq
    if new_ssrc is not None:
        flow.ssrc = new_ssrc
    new = paced([flow], count, 60, old[-1][0] + 200, skew=(0, skew_cycles))
    return spaced(old + new)


@cocotb.test()
async def restart_new_ssrc_with_skew(dut):
    """Review findings 1 and 2: the new stream is delivered once, legs interleaved."""
    flow = make_flow(40, ring_log=7, ring_base=2048)
    env, registers, scoreboard = await start(dut, [flow])
    await run_schedule(env, restart_schedule(flow, env, 30, 0x7777, 3 * 60))
    await check_all(env, scoreboard, registers)
    assert await registers.counter(Group.FLOW, Flow.RESYNC, 0, 40) == 1
    sent = [item.ext for item, _ in scoreboard.matched[40]]
    assert sent == list(range(sent[0], sent[0] + len(sent))), "gap or repeat across the restart"
    assert len(sent) == 60


@cocotb.test()
async def new_stream_inside_old_range_is_stale(dut):
    """A new stream whose numbers map within N below the resync point is stale."""
    flow = make_flow(47, ring_log=7, ring_base=3072)
    env, registers, scoreboard = await start(dut, [flow])
    await run_schedule(env, restart_schedule(flow, env, 30, 0x7777, 0, new_seq=7))
    await check_all(env, scoreboard, registers)


@cocotb.test()
async def restart_same_ssrc_continues(dut):
    """A restart that keeps its SSRC resyncs once and continues."""
    flow = make_flow(41, ring_log=7, ring_base=2176 - 128)
    flow.seq = 30000

    # A backward restart on both legs looks like a lagging leg, so it resyncs
    # only once the old stream has been silent for LEG_HOLDOFF.
    env, registers, scoreboard = await start(dut, [flow], leg_holdoff=300)
    await run_schedule(env, restart_schedule(flow, env, 30, None, 2 * 60, new_seq=100))
    await check_all(env, scoreboard, registers)
    assert await registers.counter(Group.FLOW, Flow.RESYNC, 0, 41) == 1


@cocotb.test()
async def stale_test_expires(dut):
    """Old-SSRC packets are stale inside STALE_WINDOW and candidates after it."""
    flow = make_flow(42, ring_log=7, ring_base=2304 - 128 + 128)
    env, registers, scoreboard = await start(dut, [flow], stale_window=3_000)
    schedule = restart_schedule(flow, env, 20, 0x9999, 0)
    late_old = [(schedule[-1][0] + 200 + 60 * index, 1, flow.frame(seq=500 + index, ssrc=0x5000 + 42),
                 False) for index in range(3)]
    await run_schedule(env, spaced(schedule + late_old))
    await check_all(env, scoreboard, registers)


@cocotb.test()
async def gap_filled_by_lagging_leg(dut):
    """Review finding 5: leg 0 loses a run that leg 1 delivers later, each at its deadline."""
    flow = make_flow(43, ring_log=7, ring_base=2560, delay=5_000)
    env, registers, scoreboard = await start(dut, [flow])
    schedule = paced([flow], 50, 60, env.cycle + 50, skew=(0, 1200),
                     drop=lambda leg, _, index: leg == 0 and 10 <= index < 20)
    await run_schedule(env, spaced(schedule))
    await check_all(env, scoreboard, registers)
    scoreboard.check_deadlines(scoreboard.config.egress_latency)
    scoreboard.finish()
    assert await registers.counter(Group.FLOW, Flow.SKIPPED, 0, 43) == 0


@cocotb.test()
async def many_recovered_gaps(dut):
    """Many short gaps on alternating legs, all recovered, no timer lost."""
    flow = make_flow(44, ring_log=7, ring_base=2688 - 128)
    env, registers, scoreboard = await start(dut, [flow])
    schedule = paced([flow], 80, 60, env.cycle + 50, skew=(0, 300),
                     drop=lambda leg, _, index: index % 3 == leg)
    await run_schedule(env, spaced(schedule))
    await check_all(env, scoreboard, registers)

    # Leg 0 loses packet 0, so packet 1 is the START and leg 1's packet 0 is late
    assert len(scoreboard.matched[44]) == 79


@cocotb.test()
async def lagging_leg_does_not_take_over(dut):
    """A leg lagging by more than the window stays late while the other delivers."""
    # The ring must hold the packets in flight (about 17 at this delay), so
    # that only the lagging leg falls outside the window.
    flow = make_flow(45, ring_log=5, ring_base=2816, delay=1_500)
    env, registers, scoreboard = await start(dut, [flow], leg_holdoff=1_000_000)
    schedule = paced([flow], 80, 60, env.cycle + 50, skew=(0, 60 * 60))
    await run_schedule(env, spaced(schedule))
    await check_all(env, scoreboard, registers)
    assert await registers.counter(Group.FLOW, Flow.RESYNC, 0, 45) == 0


@cocotb.test()
async def timestamp_step_corrected_by_map_limit(dut):
    """A timestamp step below the jump limit re-anchors through MAP_LIMIT."""
    flow = make_flow(46, ring_log=7, ring_base=2944 - 128 + 128)
    env, registers, scoreboard = await start(dut, [flow], map_limit=20_000)
    first = paced([flow], 15, 60, env.cycle + 50)
    flow.timestamp += 1 << 20
    second = paced([flow], 15, 60, first[-1][0] + 60)
    await run_schedule(env, spaced(first + second))
    await check_all(env, scoreboard, registers)
    assert await registers.counter(Group.FLOW, Flow.TS_JUMP, 0, 46) == 1
