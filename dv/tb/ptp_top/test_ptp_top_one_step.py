# =============================================================================
# test_ptp_top_one_step.py : one-step insertion, two-step and backpressure
# =============================================================================

import os
from pathlib import Path

import cocotb

from ptp_env import FULL_CTRL, PORTS, bring_up, finish, run_seed, stall_pattern
from ptp_traffic import Mix, decode, write_capture
from sps_ptp_model import parser as p
from sps_ptp_model import ports as pc
from sps_ptp_model import regs as r
from sps_ptp_model.clock import NS_PER_SEC, signed

BUILD = Path(os.environ.get("SPS_BUILD", "."))
ONE_STEP_CTRL = FULL_CTRL | r.ONE_STEP


def check_capture(env, port, sent, name):
    """tshark view of the one-step Syncs that left a port."""
    frames = [frame for frame in env.tx_frames(port)
              if (lambda message: message is not None and message.msg_type == p.SYNC)(p.locate(frame.data))]
    path = BUILD / f"{name}_port{port}.pcap"
    write_capture(path, frames)
    rows = decode(path)
    assert len(rows) == len(frames) == len(sent), (len(rows), len(frames), len(sent))
    correction = signed(env.corrections[port][1], 40)
    for row, frame, original in zip(rows, frames, sent):
        message = p.locate(original)
        assert int(row["ptp.v2.sequenceid"]) == message.seq_id
        assert row["_ws.malformed"] == ""
        if message.transport != p.UDP_IPV4 or message.two_step:
            assert frame.data == original
            continue
        assert row["udp.checksum"] == "0x0000", row
        assert row["ip.checksum.status"] == "1", row
        # The inserted time lies within a nanosecond of ptp_time_o in the
        # cycle the first beat left, plus the egress correction
        seen = int(row["ptp.v2.sdr.origintimestamp.seconds"]) * NS_PER_SEC + \
            int(row["ptp.v2.sdr.origintimestamp.nanoseconds"])
        time = env.trace.ptp_time[frame.first_cycle]
        expected = (time >> 30) * NS_PER_SEC + (time & 0x3FFF_FFFF) + (correction >> 16)
        assert abs(seen - expected) <= 1, (seen, expected, frame.first_cycle)


# =============================================================================
# Insertion
# =============================================================================

@cocotb.test()
async def one_step_sync_over_udp(dut):
    env = await bring_up(dut, run_seed(11), ctrl=ONE_STEP_CTRL)
    await env.registers.clock_set(0x0000_1234_5678, 999_990_000)
    mix = Mix(run_seed(11))
    sent = [[] for _ in range(PORTS)]
    for index in range(24):
        for port in range(PORTS):
            two_step = index % 4 == 3
            frame = mix.ptp(msg_type=p.SYNC, transport=p.UDP_IPV4, vlan=[False, 300][index % 2],
                            two_step=two_step, pad_to=[0, 0, 160][index % 3])
            await env.send_tx(port, frame)
            sent[port].append(frame)
            await env.send_tx(port, mix.ptp(msg_type=p.DELAY_REQ, two_step=False))
        await env.cycles(mix.random.randrange(10, 20))
    await finish(env)
    for port in range(PORTS):
        one_step = sum(1 for frame in sent[port] if not p.locate(frame).two_step)
        assert env.port_counts[port][pc.TX_ONE_STEP] == one_step
        assert env.port_counts[port][pc.TX_EVENT] == 2 * len(sent[port])
        check_capture(env, port, sent[port], "one_step_udp")
    recorded_syncs = [words for words in env.records if words[0] & 0xF == p.SYNC]
    assert len(recorded_syncs) == sum(1 for port in range(PORTS) for frame in sent[port] if p.locate(frame).two_step)


@cocotb.test()
async def one_step_over_ethernet_passes_unchanged(dut):
    env = await bring_up(dut, run_seed(12), ctrl=ONE_STEP_CTRL)
    mix = Mix(run_seed(12))
    sent = [[] for _ in range(PORTS)]
    for index in range(10):
        for port in range(PORTS):
            frame = mix.ptp(msg_type=p.SYNC, transport=p.ETHERNET, vlan=[False, 12][index % 2], two_step=False)
            await env.send_tx(port, frame)
            sent[port].append(frame)
        await env.cycles(8)
    await finish(env)
    for port in range(PORTS):
        counts = env.port_counts[port]
        assert counts[pc.TX_ONE_STEP_ETH] == 10 and counts[pc.TX_ONE_STEP] == 0
        assert [frame.data for frame in env.tx_frames(port)][-10:] == sent[port]
        check_capture(env, port, sent[port], "one_step_ethernet")
    assert len(env.records) == 10 * PORTS


@cocotb.test()
async def one_step_disabled_passes_unchanged(dut):
    env = await bring_up(dut, run_seed(13), ctrl=FULL_CTRL)
    mix = Mix(run_seed(13))
    sent = [[] for _ in range(PORTS)]
    for index in range(8):
        for port in range(PORTS):
            frame = mix.ptp(msg_type=p.SYNC, transport=p.UDP_IPV4, two_step=False)
            await env.send_tx(port, frame)
            sent[port].append(frame)
        await env.cycles(8)
    await finish(env)
    for port in range(PORTS):
        assert [frame.data for frame in env.tx_frames(port)][-8:] == sent[port]
        assert env.port_counts[port][pc.TX_ONE_STEP] == 0
    assert len(env.records) == 8 * PORTS


# =============================================================================
# Backpressure
# =============================================================================

@cocotb.test()
async def backpressure_around_one_step_sync(dut):
    """Stalls that start before, at and after the first beat of a one-step Sync."""
    env = await bring_up(dut, run_seed(14), ctrl=ONE_STEP_CTRL)
    mix = Mix(run_seed(14))
    sync_sizes = [86, 150]
    for offset in range(-2, 7):
        for length in (1, 3, 9):
            cycle = env.cycle + 20
            items = []
            for port in range(PORTS):
                frame = mix.ptp(msg_type=p.SYNC, transport=p.UDP_IPV4, vlan=[False, 44][port % 2],
                                two_step=False, pad_to=sync_sizes[port % 2])
                items.append((cycle, "tx", port, frame, False))
            # The first beat is presented two cycles after it is taken
            stall_from = cycle + 2 + offset
            for port in range(PORTS):
                env.set_ready(port, stall_window(env, stall_from + port, length))
            await env.inject(items)
            await env.wait_tx_drained()
    for port in range(PORTS):
        env.set_ready(port, None)
    await finish(env)
    for port in range(PORTS):
        assert env.port_counts[port][pc.TX_ONE_STEP] == 27


def stall_window(env, start, length):
    while True:
        yield start <= env.cycle < start + length


@cocotb.test()
async def random_backpressure_every_port(dut):
    env = await bring_up(dut, run_seed(15), ctrl=[ONE_STEP_CTRL, ONE_STEP_CTRL, FULL_CTRL, ONE_STEP_CTRL])
    mix = Mix(run_seed(15), one_step_share=0.6)
    for port in range(PORTS):
        env.set_ready(port, stall_pattern(0.3 + 0.15 * port, run_seed(15) + port, burst=1 + port))
    for _ in range(60):
        for port in range(PORTS):
            frame, error = mix.any()
            await env.send_tx(port, frame, error)
    await env.wait_sources()
    await env.wait_tx_drained(limit=40_000)
    for port in range(PORTS):
        env.set_ready(port, None)
    await finish(env)


@cocotb.test()
async def one_step_sync_without_correction(dut):
    """Egress correction zero, so the inserted time is ToD truncated to whole ns."""
    env = await bring_up(dut, run_seed(16), ctrl=ONE_STEP_CTRL, corrections=False)
    env.corrections = {port: (0, 0) for port in range(PORTS)}
    mix = Mix(run_seed(16))
    sent = [[] for _ in range(PORTS)]
    for index in range(6):
        for port in range(PORTS):
            frame = mix.ptp(msg_type=p.SYNC, transport=p.UDP_IPV4, vlan=[False, 7][index % 2], two_step=False)
            await env.send_tx(port, frame)
            sent[port].append(frame)
        await env.cycles(12)
    await finish(env)
    for port in range(PORTS):
        check_capture(env, port, sent[port], "one_step_zero")
