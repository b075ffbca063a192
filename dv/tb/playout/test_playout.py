# =============================================================================
# test_playout.py : playout unit tests
# =============================================================================

import heapq
import os
import random
from pathlib import Path

import cocotb
from cocotb.triggers import RisingEdge

from playout_env import CMD_DISABLE, CMD_ENABLE, PlayoutEnv

ROOT = Path(__file__).resolve().parents[3]
HERE = Path(__file__).resolve().parent

SEQ_MOD = 1 << 32


# =============================================================================
# Directed tests
# =============================================================================

@cocotb.test()
async def test_release_at_deadline(dut):
    """Each packet leaves at its own deadline, in sequence order, across the 48-bit time wrap."""
    env = PlayoutEnv(dut, seed=1)
    await env.start()
    await env.setup_flow(5, ring_base=64, ring_log=4, tick_ns=1000, delay=3000)
    start = env.now
    for k in range(10):
        await env.wait_until(start + 2000 * k)
        await env.packet(5, 1000 + k, ts=7000 + 2 * k, start=(k == 0))
    await env.finish(settle_ns=6000)
    assert [seq for _, seq, _, _ in env.releases] == list(range(1000, 1010))
    assert env.commands == [(5, CMD_ENABLE, env.commands[0][2])]


@cocotb.test()
async def test_gap_skip(dut):
    """A missing packet is skipped when the next present packet is due, also across sequence wrap."""
    env = PlayoutEnv(dut, seed=2)
    await env.start()
    await env.setup_flow(6, ring_base=128, ring_log=3, tick_ns=1000, delay=2000)
    start = env.now
    seqs = [SEQ_MOD - 3, SEQ_MOD - 2, 0, 2, 3, 9, 10]
    for k, seq in enumerate(seqs):
        offset = (seq - seqs[0]) % SEQ_MOD
        await env.wait_until(start + 1000 * offset)
        await env.packet(6, seq, ts=500 + offset, start=(k == 0))
    await env.finish(settle_ns=5000)
    assert [seq for _, seq, _, _ in env.releases] == seqs
    assert env.counts[(6, "skipped")] == 1 + 1 + 5


@cocotb.test()
async def test_late_copy_fills_gap(dut):
    """A lagging copy of a missing packet re-arms the timer and leaves at its own deadline."""
    env = PlayoutEnv(dut, seed=3)
    await env.start()
    await env.setup_flow(7, ring_base=256, ring_log=5, tick_ns=1000, delay=5000)
    start = env.now
    for seq in (3000, 3001, 3003, 3004):
        await env.wait_until(start + 1000 * (seq - 3000))
        await env.packet(7, seq, ts=100 + seq - 3000, start=(seq == 3000))
    # 3003 is timed; the copy of 3002 arrives 4.5 us late, before its deadline
    await env.wait_until(start + 6500)
    await env.packet(7, 3002, ts=102)
    # A second gap whose copy comes after the next packet left
    for seq in (3005, 3007):
        await env.wait_until(start + 1000 * (seq - 3000))
        await env.packet(7, seq, ts=100 + seq - 3000)
    await env.wait_until(start + 13000)
    await env.packet(7, 3006, ts=106)
    await env.finish(settle_ns=4000)
    releases = [(seq, time - deadline) for _, seq, time, deadline in env.releases]
    assert [seq for seq, _ in releases] == [3000, 3001, 3002, 3003, 3004, 3005, 3007]
    assert env.counts[(7, "skipped")] == 1
    assert env.counts[(7, "discarded")] == 1
    dut._log.info("late copy released %d ns after its deadline", releases[2][1])


@cocotb.test()
async def test_discards(dut):
    """Below P, disabled flow and write errors: a FREE with advance clear for each, counted."""
    env = PlayoutEnv(dut, seed=4)
    await env.start()
    await env.setup_flow(8, ring_base=512, ring_log=4, tick_ns=1000, delay=1000)
    await env.params(9, 528, 4, 1000 << 40, 1000)
    await env.setup_flow(10, ring_base=544, ring_log=2, tick_ns=1000, delay=1000)
    start = env.now
    for k in range(4):
        await env.wait_until(start + 1000 * k)
        await env.packet(8, 40 + k, ts=10 + k, start=(k == 0))
    await env.wait_until(start + 6000)
    await env.packet(8, 41, ts=11)                        # below P
    await env.packet(9, 7, ts=0, start=True)              # flow never enabled
    await env.packet(8, 44, ts=14, error=True)            # error at P
    await env.packet(10, 90, ts=0, start=True, error=True)  # failed START still sets P
    await env.wait_until(start + 7000)
    await env.packet(10, 91, ts=1)
    await env.packet(8, 45, ts=15)
    await env.finish(settle_ns=4000)
    assert env.counts[(8, "discarded")] == 2 and env.counts[(9, "discarded")] == 1
    assert env.counts[(8, "skipped")] == 1 and env.counts[(10, "skipped")] == 1
    assert sorted((f["flow"], f["advance"]) for f in env.frees) == [(8, 0), (8, 0), (9, 0), (10, 0)]


@cocotb.test()
async def test_restart_moves_p(dut):
    """A START write to a started flow moves P forward without skips, also when it failed."""
    env = PlayoutEnv(dut, seed=11)
    await env.start()
    await env.setup_flow(12, ring_base=600, ring_log=2, tick_ns=1000, delay=1500)
    start = env.now
    for k in range(4):
        await env.wait_until(start + 1000 * k)
        await env.packet(12, 100 + k, ts=20 + k, start=(k == 0))
    await env.wait_until(start + 8000)
    for k, seq in enumerate((110, 111, 112)):
        await env.packet(12, seq, ts=5000 + k, start=(k == 0), resync=(k == 0))
        await env.wait_until(start + 8000 + 1000 * (k + 1))
    await env.wait_until(start + 14000)
    await env.packet(12, 130, ts=5006, start=True, resync=True, error=True)
    await env.wait_until(start + 15000)
    await env.packet(12, 131, ts=5007)
    await env.finish(settle_ns=6000)
    assert [seq for _, seq, _, _ in env.releases] == [100, 101, 102, 103, 110, 111, 112, 131]
    assert env.counts[(12, "skipped")] == 1
    assert env.counts[(12, "discarded")] == 1


@cocotb.test()
async def test_flush_on_disable(dut):
    """Disable flushes the ring by word, with masks that leave a neighbour ring in the word alone."""
    env = PlayoutEnv(dut, seed=5)
    await env.start()
    await env.setup_flow(11, ring_base=1024, ring_log=8, tick_ns=1000, delay=100_000)
    await env.setup_flow(12, ring_base=1280, ring_log=3, tick_ns=1000, delay=100_000)
    await env.setup_flow(13, ring_base=1288, ring_log=3, tick_ns=1000, delay=8000)
    seqs = [500 + k for k in range(20)] + [600, 601, 700, 755]
    for k, seq in enumerate(seqs):
        await env.packet(11, seq, ts=seq, start=(k == 0))
    for seq in (30, 31, 33):
        await env.packet(12, seq, ts=seq, start=(seq == 30))
    for seq in (70, 71, 72):
        await env.packet(13, seq, ts=seq, start=(seq == 70))
    await env.wait_ns(200)
    await env.disable(12)
    await env.disable(11)
    await env.packet(11, 756, ts=756)
    await env.packet(12, 34, ts=34)
    await env.finish(settle_ns=10_000)
    words = sorted((f["flow"], f["slot"], f["mask"]) for f in env.frees if f["word"])
    assert [w[:2] for w in words] == [(11, 1024), (11, 1088), (11, 1152), (11, 1216), (12, 1280)], words
    assert env.counts[(11, "flushed")] == len(seqs) and env.counts[(12, "flushed")] == 3
    assert [seq for flow, seq, _, _ in env.releases if flow == 13] == [70, 71, 72]
    assert [(flow, cmd) for flow, cmd, _ in env.commands[3:]] == [(12, CMD_DISABLE), (11, CMD_DISABLE)]


@cocotb.test()
async def test_credit_gates_release(dut):
    """Without the credit nothing leaves; each returned credit releases the next due packet at once."""
    env = PlayoutEnv(dut, seed=6)
    await env.start()
    await env.setup_flow(14, ring_base=2048, ring_log=6, tick_ns=1000, delay=1000)
    start = env.now
    env.hold_credit(14)
    for k in range(6):
        await env.wait_until(start + 300 * k)
        await env.packet(14, 200 + k, ts=3 * k, arrival=start + 3000 * k // 10, start=(k == 0))
    await env.wait_ns(5000)
    assert len(env.releases) == 1
    env.hold_credit(14, False)
    await env.finish(settle_ns=12_000)
    assert [seq for _, seq, _, _ in env.releases] == list(range(200, 206))


@cocotb.test()
async def test_latency(dut):
    """Latency from WRITTEN of a due packet to RELEASE, and from a deadline to RELEASE."""
    env = PlayoutEnv(dut, seed=7, credit_delay=(2, 2))
    await env.start()
    await env.setup_flow(15, ring_base=4096, ring_log=4, tick_ns=1000, delay=0)
    await env.setup_flow(16, ring_base=4112, ring_log=4, tick_ns=1000, delay=1500)
    start = env.now
    written = []
    for k in range(8):
        await env.wait_until(start + 400 * k)
        written.append(env.now)
        await env.packet(15, k, ts=k, arrival=start - 10_000 + k * 1000, start=(k == 0))
    for k in range(8):
        await env.wait_until(start + 4000 + 400 * k)
        await env.packet(16, k, ts=k, arrival=env.now, start=(k == 0))
    await env.finish(settle_ns=3000)
    direct = [time - written[seq] for flow, seq, time, _ in env.releases if flow == 15]
    timed = [time - deadline for flow, seq, time, deadline in env.releases if flow == 16]
    dut._log.info("WRITTEN to RELEASE of a due packet: %d to %d ns (%.0f to %.0f cycles)", min(direct),
                  max(direct), min(direct) / 2.083, max(direct) / 2.083)
    dut._log.info("deadline to RELEASE: %d to %d ns (%.0f to %.0f cycles)", min(timed), max(timed),
                  min(timed) / 2.083, max(timed) / 2.083)


@cocotb.test()
async def test_fill_during_evaluation(dut):
    """A gap's copy is stored while the evaluation behind a credit return is in flight, at every offset."""
    env = PlayoutEnv(dut, seed=8)
    await env.start()
    await env.setup_flow(17, ring_base=4160, ring_log=6, tick_ns=1, delay=0)
    env.manual_credit(17)
    past = env.now - 50_000
    await env.packet(17, 0, ts=0, arrival=past, start=True)
    await env.wait_ns(200)
    for offset in range(-40, 12):
        base = 10 * (offset + 41)
        await env.packet(17, base + 1, ts=base + 1, arrival=past + base + 1)
        await env.wait_ns(200)
        if offset < 0:
            await env.packet(17, base, ts=base, arrival=past + base)
            for _ in range(-offset):
                await RisingEdge(dut.clk_i)
            env.give_credit(17)
        else:
            env.give_credit(17)
            for _ in range(offset):
                await RisingEdge(dut.clk_i)
            await env.packet(17, base, ts=base, arrival=past + base)
        await env.wait_ns(300)
        env.give_credit(17)
        await env.wait_ns(300)
    env.give_credit(17)
    await env.finish(settle_ns=1000)
    dut._log.info("%d copies stored after the skip that passed them", env.races)


# =============================================================================
# Random traffic
# =============================================================================

@cocotb.test()
async def test_random_traffic(dut):
    """Six flows with gaps, late copies, stale copies, errors, slow credits and FREE backpressure."""
    rng = random.Random(11)
    env = PlayoutEnv(dut, seed=12, credit_delay=(4, 150), free_ready_rate=0.7, latency_ns=400)
    await env.start()
    flows = {20: (0, 4), 21: (32, 5), 22: (16, 4), 23: (64, 6), 24: (256, 7), 25: (1024, 10)}
    schedule = []
    start = env.now + 200
    for flow, (base, log) in flows.items():
        tick = rng.choice((100, 250, 1000))
        delay = rng.randint(3000, 4500)
        await env.setup_flow(flow, ring_base=base, ring_log=log, tick_ns=tick, delay=delay)
        seq = rng.randrange(SEQ_MOD)
        ts = rng.randrange(SEQ_MOD)
        time = start + rng.randint(0, 500)
        ticks = max(1, 400 // tick)
        for k in range(150):
            if k:
                step = rng.randint(1, 3) * ticks
                ts = (ts + step) % SEQ_MOD
                time += step * tick
            roll = rng.random()
            if roll < 0.06 and k:
                if rng.random() < 0.5:
                    lag = rng.randint(100, delay - 1200)
                    heapq.heappush(schedule, (time + lag, flow, seq, ts, time, False, "late"))
            elif roll < 0.08 and k:
                heapq.heappush(schedule, (time, flow, seq, ts, time, True, "fresh"))
            else:
                heapq.heappush(schedule, (time, flow, seq, ts, time, False, "fresh" if k else "start"))
            if roll > 0.96:
                heapq.heappush(schedule, (time + delay + 3000, flow, seq, ts, time, False, "stale"))
            seq = (seq + 1) % SEQ_MOD

    # Flow 24 is disabled in mid-traffic and enabled again once its disable
    # has passed the release stream, as the flow's busy state requires.
    span = max(item[0] for item in schedule) - start
    disable_at = start + span * 4 // 10
    enable_at = start + span * 6 // 10
    final_at = {flow: start + (max(item[0] for item in schedule if item[1] == flow) - start) * 9 // 10
                for flow in (20, 22)}
    restart = False
    while schedule:
        time, flow, seq, ts, arrival, error, kind = heapq.heappop(schedule)
        await env.wait_until(time)
        for other, when in list(final_at.items()):
            if time >= when:
                await env.disable(other)
                del final_at[other]
        if disable_at is not None and time >= disable_at:
            await env.disable(24)
            disable_at = None
        if enable_at is not None and time >= enable_at:
            while not any(f == 24 and cmd == CMD_DISABLE for f, cmd, _ in env.commands):
                await env.wait_ns(10)
            await env.enable(24)
            enable_at = None
            restart = True
        state = env.ref.flow(flow)
        behind = state.started and ((seq - state.pointer) % SEQ_MOD) >= SEQ_MOD // 2
        if kind == "stale" and not behind:
            continue
        if kind != "stale" and state.started and (seq - state.pointer) % SEQ_MOD >= state.size:
            continue
        start_flag = kind == "start" or (restart and flow == 24)
        if restart and flow == 24 and (error or kind != "fresh"):
            continue
        await env.packet(flow, seq, ts=ts, arrival=arrival, error=error, start=start_flag)
        if flow == 24:
            restart = False

    await env.finish(settle_ns=12_000)
    dut._log.info("%d releases, %d slot releases, %d copies that lost the race with a skip, counts %s",
                  len(env.releases), len(env.frees), env.races, dict(sorted(env.counts.items())))
    per_flow = {flow: sum(1 for f, _, _, _ in env.releases if f == flow) for flow in flows}
    dut._log.info("releases per flow %s", per_flow)
    assert len(env.releases) > 600 and min(per_flow.values()) > 50
    assert env.counts[(20, "flushed")] + env.counts[(22, "flushed")] + env.counts[(24, "flushed")] > 3


# =============================================================================
# Runner
# =============================================================================

def test_playout():
    from cocotb_tools.runner import get_runner

    import sim_options
    build_dir = Path(os.environ.get("PLAYOUT_BUILD_DIR", sim_options.build_root() / "playout")) / "playout"
    rtl = ROOT / "rtl"
    sources = [rtl / "pkg" / "sps_pkg.sv",
               rtl / "playout" / "sps_playout_pkg.sv",
               rtl / "common" / "sps_ram_1r1w.sv",
               rtl / "common" / "sps_fifo.sv",
               rtl / "shaper" / "sps_pqueue.sv",
               rtl / "playout" / "sps_time_map.sv",
               rtl / "playout" / "sps_play_pick.sv",
               rtl / "playout" / "sps_play_arbiter.sv",
               rtl / "playout" / "sps_play_timer.sv",
               rtl / "playout" / "sps_present_plane.sv",
               rtl / "playout" / "sps_play_flush.sv",
               rtl / "playout" / "sps_play_issue.sv",
               rtl / "playout" / "sps_play_search.sv",
               rtl / "playout" / "sps_play_output.sv",
               rtl / "playout" / "sps_playout.sv"]
    runner = get_runner(os.environ.get("SIM", "verilator"))
    runner.build(sources=sources,
                 includes=[rtl / "common"],
                 hdl_toplevel="sps_playout",
                 build_args=sim_options.build_args("-Wno-fatal", "-Wno-lint", "-Wno-style"),
                 timescale=("1ns", "1ps"),
                 build_dir=build_dir,
                 always=True)
    runner.test(hdl_toplevel="sps_playout",
                test_module="test_playout",
                test_dir=HERE,
                build_dir=build_dir,
                seed=sim_options.seed(),
                plusargs=sim_options.plusargs("playout"),
                results_xml=str(build_dir / "results.xml"))


if __name__ == "__main__":
    test_playout()
