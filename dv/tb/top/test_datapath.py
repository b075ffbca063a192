# =============================================================================
# test_datapath.py : merge of two legs to the port, directed and random
# =============================================================================

import os
import random
from pathlib import Path

import cocotb

from env import Env, bring_up
from scoreboard import Scoreboard, check_all, run_schedule
from sps_model.counters import Flow, FlowLeg, Group, Rx
from sps_model.params import GlobalConfig
from traffic import make_flow, paced, spaced

BUILD = Path(os.environ.get("SPS_BUILD", "."))


def config(**changes):
    base = dict(rx_enable=1, buf_base=0x40_0000, egress_latency=1500)
    base.update(changes)
    return GlobalConfig(**base)


async def start(dut, flows, seed=1, **changes):
    env = Env(dut, seed=seed)
    cfg = config(**changes)
    registers = await bring_up(env, cfg, flows)
    scoreboard = Scoreboard(env, cfg, flows, dut._log)
    scoreboard.ready_cycle = env.ready_cycle
    return env, registers, scoreboard


@cocotb.test()
async def lossy_legs_merge(dut):
    """Four flows, random loss on each leg, leg 1 lagging: every packet once."""
    flows = [make_flow(flow, payload=70 + 30 * flow, vlan_en=flow % 2) for flow in (1, 2, 7, 300)]
    env, registers, scoreboard = await start(dut, flows)
    generator = random.Random(11)
    losses = {(leg, flow.flow, index) for flow in flows for index in range(60) for leg in (0, 1)
              if generator.random() < 0.15}
    losses -= {(1, flow, index) for (leg, flow, index) in list(losses) if leg == 0}
    schedule = paced(flows, 60, 48, env.cycle + 50, skew=(0, 150),
                     drop=lambda leg, flow, index: (leg, flow.flow, index) in losses)
    await run_schedule(env, spaced(schedule))
    await check_all(env, scoreboard, registers, capture=BUILD / "lossy_legs_merge.pcap")


@cocotb.test()
async def parser_drop_reasons(dut):
    """One frame per drop reason on each leg, between good frames."""
    flow = make_flow(4)
    env, registers, scoreboard = await start(dut, [flow])
    good = flow.frame(seq=1, timestamp=0)
    bad = []

    def mutate(offset, value, frame=None):
        data = bytearray(frame or good)
        data[offset] = value
        return bytes(data)

    bad.append((good, True))                            # MAC error
    bad.append((mutate(12, 0x86), False))               # not IPv4
    bad.append((mutate(14, 0x46), False))               # IHL 6
    bad.append((mutate(20, 0x20), False))               # MF
    bad.append((mutate(23, 6), False))                  # TCP
    bad.append((mutate(24, good[24] ^ 1), False))       # header checksum
    bad.append((good[:-1], False))                      # frame shorter than TL
    bad.append((good + bytes(4), False))                # padding on a long frame
    bad.append((mutate(42, 0x40), False))               # RTP version 1
    schedule = []
    cycle = env.cycle + 50
    for leg in (0, 1):
        for frame, error in bad:
            schedule.append((cycle, leg, frame, error))
            cycle += 20
    for seq in range(2, 6):
        schedule.append((cycle, 0, flow.frame(seq=seq, timestamp=seq * 2), False))
        cycle += 20
    await run_schedule(env, schedule)
    await check_all(env, scoreboard, registers, conformance=False)


@cocotb.test()
async def sequence_wrap_opposite_sides(dut):
    """Leg 0 is past the 16-bit wrap while leg 1 is still before it."""
    flow = make_flow(9, ring_log=7, ring_base=1024)
    flow.seq = 65520
    env, registers, scoreboard = await start(dut, [flow])
    schedule = paced([flow], 40, 60, env.cycle + 50, skew=(0, 600))
    await run_schedule(env, spaced(schedule))
    await check_all(env, scoreboard, registers)
    sent = [item.ext for item, _ in scoreboard.matched[9]]
    assert sent == [(-16 + index) & 0xFFFFFFFF for index in range(40)], sent


@cocotb.test()
async def same_cycle_copies(dut):
    """Both legs deliver every sequence number in the same cycle."""
    flows = [make_flow(flow) for flow in (5, 6)]
    env, registers, scoreboard = await start(dut, flows)
    schedule = paced(flows, 50, 20, env.cycle + 50)
    await run_schedule(env, schedule)
    await check_all(env, scoreboard, registers)
    for flow in flows:
        accepted = sum([await registers.counter(Group.FLOW_LEG, FlowLeg.ACCEPTED, leg, flow.flow)
                        for leg in (0, 1)])
        duplicate = sum([await registers.counter(Group.FLOW_LEG, FlowLeg.DUPLICATE, leg, flow.flow)
                         for leg in (0, 1)])
        assert (accepted, duplicate) == (50, 50), (accepted, duplicate)


@cocotb.test()
async def silent_leg_returns_at_maximum_skew(dut):
    """Leg 1 is silent, then returns lagging by most of the window."""
    flow = make_flow(12, ring_log=6, delay=6_000)
    env, registers, scoreboard = await start(dut, [flow])
    first = paced([flow], 40, 60, env.cycle + 50, legs=(0,))
    second = paced([flow], 60, 60, first[-1][0] + 60, skew=(0, 60 * 50))
    await run_schedule(env, spaced(first + second))
    await check_all(env, scoreboard, registers)
    assert await registers.counter(Group.FLOW, Flow.RESYNC, 0, 12) == 0


@cocotb.test()
async def isolated_packets_leave_at_deadline(dut):
    """Isolated packets enter at their release, the delta case, and are never overdue."""
    flow = make_flow(20, tau=500, rate_t=0.5, rate_x=0.2)
    env, registers, scoreboard = await start(dut, [flow])
    schedule = paced([flow], 12, 1200, env.cycle + 50)
    await run_schedule(env, schedule)
    await check_all(env, scoreboard, registers)
    latency = scoreboard.config.egress_latency
    worst = 0
    for item, frame in scoreboard.matched[20]:
        lateness = frame.now - (item.deadline + latency)
        worst = max(worst, lateness)
        assert lateness >= 8, f"ext {item.ext}: launched {lateness} ns after its deadline"
    dut._log.info("deadline to launch, less the hold: at most %d ns", worst)
    assert await registers.counter(Group.FLOW, Flow.OVERDUE, 0, 20) == 0


@cocotb.test()
async def class_one_leaves_first(dut):
    """With a slow port, class I packets with the same deadline leave before class II."""
    flows = [make_flow(flow, class_two=flow % 2) for flow in range(30, 36)]
    env, registers, scoreboard = await start(dut, flows, port_rate=1 << 32)
    schedule = []
    cycle = env.cycle + 50
    for round_index in range(4):
        for flow in flows:
            frame = flow.frame(seq=round_index, timestamp=round_index * 4000 * 25 // 1200)
            schedule.append((cycle, flow.flow % 2, frame, False))
            cycle += 3
        cycle += 4000
    await run_schedule(env, spaced(schedule), drain_ns=12_000)
    await check_all(env, scoreboard, registers, conformance=False)
    order = [scoreboard.flow_of(frame) for frame in env.tx]
    for start_index in range(0, len(order), 6):
        group = order[start_index:start_index + 6]
        classes = [flow % 2 for flow in group]
        assert classes == sorted(classes), f"departure classes {classes}"


@cocotb.test()
async def system_time_wrap(dut):
    """The integer part of sys_time_i wraps while packets are in flight."""
    wrap_ns = 1 << 48
    flows = [make_flow(flow, payload=90 + 20 * flow, class_two=flow % 2) for flow in (5, 6)]
    env = Env(dut, sys_start_ns=wrap_ns - 120_000)
    cfg = config()
    registers = await bring_up(env, cfg, flows)
    scoreboard = Scoreboard(env, cfg, flows, dut._log)
    scoreboard.ready_cycle = env.ready_cycle
    first = env.time_of_ns(wrap_ns - 3_000)
    assert first > env.cycle + 50, "bring-up passed the wrap"
    schedule = paced(flows, 40, 48, first, skew=(0, 60))
    await run_schedule(env, spaced(schedule))
    assert env.now(env.cycle) > wrap_ns + 3_000, "the run ended before the wrap"
    await check_all(env, scoreboard, registers, capture=BUILD / "system_time_wrap.pcap")

