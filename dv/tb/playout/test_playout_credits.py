# =============================================================================
# test_playout_credits.py : playout with two credits per flow
# =============================================================================

import heapq
import os
import random
from pathlib import Path

import cocotb

from playout_env import PlayoutEnv
from playout_ref import PlayoutRef

ROOT = Path(__file__).resolve().parents[3]
HERE = Path(__file__).resolve().parent

SEQ_MOD = 1 << 32
CREDITS = 2


# =============================================================================
# Reference with a credit count
# =============================================================================

class CountingRef(PlayoutRef):
    """PlayoutRef with several credits per flow. A flow may release while it
    holds one; a packet behind a release can leave no earlier than that
    release, so the release time counts as the time its credit came."""

    def __init__(self, map_limit, credits):
        super().__init__(map_limit)
        self.credits = credits
        self.held = {}

    def enable(self, flow, now):
        super().enable(flow, now)
        self.held[flow] = self.credits

    def release(self, flow, seq, now):
        item = super().release(flow, seq, now)
        self.held[flow] -= 1
        state = self.flow(flow)
        state.credit = self.held[flow] > 0
        if state.credit:
            state.credit_time = now
        return item

    def credit(self, flow, now):
        state = self.flow(flow)
        self.held[flow] = self.held.get(flow, 0) + 1
        assert self.held[flow] <= self.credits, f"flow {flow}: credit {self.held[flow]}"
        if not state.credit:
            state.credit = True
            state.credit_time = now


class CreditEnv(PlayoutEnv):
    async def start(self, map_limit=100_000_000, now=(1 << 48) - 30_000):
        await super().start(map_limit, now)
        self.ref = CountingRef(map_limit, CREDITS)


# =============================================================================
# Tests
# =============================================================================

@cocotb.test()
async def test_two_releases_per_credit_wait(dut):
    """Two due packets leave before any credit returns; the third waits for one."""
    env = CreditEnv(dut, seed=31)
    await env.start()
    await env.setup_flow(14, ring_base=2048, ring_log=6, tick_ns=1000, delay=1000)
    start = env.now
    env.hold_credit(14)
    for k in range(6):
        await env.wait_until(start + 300 * k)
        await env.packet(14, 200 + k, ts=3 * k, arrival=start + 3000 * k // 10, start=(k == 0))
    await env.wait_ns(5000)
    assert [seq for _, seq, _, _ in env.releases] == [200, 201]
    env.hold_credit(14, False)
    await env.finish(settle_ns=12_000)
    assert [seq for _, seq, _, _ in env.releases] == list(range(200, 206))


@cocotb.test()
async def test_backlog_at_two_credits(dut):
    """A backlogged flow keeps two packets in the shaper, each leaving as its credit returns."""
    env = CreditEnv(dut, seed=32, credit_delay=(24, 24))
    await env.start()
    await env.setup_flow(15, ring_base=4096, ring_log=7, tick_ns=1000, delay=0)
    start = env.now
    for k in range(40):
        await env.packet(15, k, ts=k, arrival=start - 50_000, start=(k == 0))
    await env.finish(settle_ns=6000)
    times = [time for flow, _, time, _ in env.releases if flow == 15]
    assert len(times) == 40
    spacing = (times[-1] - times[0]) / (len(times) - 1)
    dut._log.info("backlogged release spacing %.1f ns at a credit return of 24 cycles", spacing)
    assert spacing < 40, spacing


@cocotb.test()
async def test_random_traffic_two_credits(dut):
    """Four flows with gaps, late copies, errors, slow credits and FREE backpressure."""
    rng = random.Random(33)
    env = CreditEnv(dut, seed=34, credit_delay=(4, 150), free_ready_rate=0.7, latency_ns=400)
    await env.start()
    flows = {40: (0, 4), 41: (32, 5), 42: (256, 7), 43: (1024, 10)}
    schedule = []
    start = env.now + 200
    for flow, (base, log) in flows.items():
        tick = rng.choice((100, 250, 1000))
        delay = rng.randint(3000, 4500)
        await env.setup_flow(flow, ring_base=base, ring_log=log, tick_ns=tick, delay=delay)
        seq = rng.randrange(SEQ_MOD)
        ts = rng.randrange(SEQ_MOD)
        time = start + rng.randint(0, 500)
        ticks = max(1, 200 // tick)
        for k in range(150):
            if k:
                step = rng.randint(1, 3) * ticks
                ts = (ts + step) % SEQ_MOD
                time += step * tick
            roll = rng.random()
            if roll < 0.06 and k:
                lag = rng.randint(100, delay - 1200)
                heapq.heappush(schedule, (time + lag, flow, seq, ts, time, False, "late"))
            elif roll < 0.08 and k:
                heapq.heappush(schedule, (time, flow, seq, ts, time, True, "fresh"))
            elif roll < 0.10 and k:
                pass
            else:
                heapq.heappush(schedule, (time, flow, seq, ts, time, False, "fresh" if k else "start"))
            seq = (seq + 1) % SEQ_MOD

    while schedule:
        time, flow, seq, ts, arrival, error, kind = heapq.heappop(schedule)
        await env.wait_until(time)
        state = env.ref.flow(flow)
        if state.started and (seq - state.pointer) % SEQ_MOD >= state.size:
            continue
        await env.packet(flow, seq, ts=ts, arrival=arrival, error=error, start=(kind == "start"))

    await env.finish(settle_ns=12_000)
    per_flow = {flow: sum(1 for f, _, _, _ in env.releases if f == flow) for flow in flows}
    dut._log.info("releases per flow %s, counts %s", per_flow, dict(sorted(env.counts.items())))
    assert min(per_flow.values()) > 100


# =============================================================================
# Runner
# =============================================================================

def test_playout_credits():
    from cocotb_tools.runner import get_runner

    import sim_options
    build_dir = Path(os.environ.get("PLAYOUT_BUILD_DIR", sim_options.build_root() / "playout")) / "credits"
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
                 parameters={"CREDITS": CREDITS},
                 timescale=("1ns", "1ps"),
                 build_dir=build_dir,
                 always=True)
    runner.test(hdl_toplevel="sps_playout",
                test_module="test_playout_credits",
                test_dir=HERE,
                build_dir=build_dir,
                seed=sim_options.seed(),
                plusargs=sim_options.plusargs("playout_credits"),
                results_xml=str(build_dir / "results.xml"))


if __name__ == "__main__":
    test_playout_credits()
