# =============================================================================
# test_timemap.py : RTP time map against exact rational arithmetic
# =============================================================================

import math
from fractions import Fraction

import pytest

from sps_model.fixed import TICK_FRAC, tick_for_hz
from sps_model.playout import JUMP_LIMIT, TimeMap, deadline

DAY_NS = 86_400 * 10**9


@pytest.mark.parametrize("clock_hz", [90_000, 48_000])
def test_day_of_media_time_within_one_ns(clock_hz):
    tick = tick_for_hz(clock_hz)
    timemap = TimeMap()
    start_ts = 0xFFFF0000
    start_time = 5_000_000_000
    timemap.map(start_ts, start_time, tick, 1 << 62, reanchor=True)
    step = clock_hz // 100
    ticks = 0
    while ticks * 10**9 < DAY_NS * clock_hz:
        ticks += step * 997
        timestamp = (start_ts + ticks) & 0xFFFFFFFF
        exact = start_time + Fraction(ticks * 10**9, clock_hz)
        mapped = timemap.map(timestamp, math.floor(exact), tick, 1 << 62)
        assert abs(Fraction(mapped, 1 << TICK_FRAC) - exact) < 1
    assert timemap.jumps == 0


def test_jump_reanchors_at_arrival():
    tick = tick_for_hz(90_000)
    timemap = TimeMap()
    timemap.map(1000, 10_000, tick, 1 << 62, reanchor=True)
    mapped = timemap.map(1000 + JUMP_LIMIT, 20_000, tick, 1 << 62)
    assert mapped == 20_000 << TICK_FRAC
    assert timemap.jumps == 1


def test_backward_step_reanchors_too():
    tick = tick_for_hz(90_000)
    timemap = TimeMap()
    timemap.map(1 << 30, 10_000, tick, 1 << 62, reanchor=True)
    timemap.map((1 << 30) - JUMP_LIMIT, 20_000, tick, 1 << 62)
    assert timemap.jumps == 1


def test_map_limit_corrects_a_small_step():
    # A step below the jump limit that moves the mapped time far from arrival.
    tick = tick_for_hz(90_000)
    timemap = TimeMap()
    timemap.map(0, 1_000_000, tick, 1_000_000, reanchor=True)
    stepped = 90_000
    mapped = timemap.map(stepped, 1_000_100, tick, 1_000_000)
    assert mapped == 1_000_100 << TICK_FRAC
    assert timemap.jumps == 1
    mapped = timemap.map(stepped + 90, 1_001_100, tick, 1_000_000)
    assert abs(Fraction(mapped, 1 << TICK_FRAC) - (1_000_100 + 1_000_000)) < 1


def test_deadline_rounds_up():
    assert deadline((5 << TICK_FRAC) + 1, 100) == 106
    assert deadline(5 << TICK_FRAC, 100) == 105


# =============================================================================
# Playout discards
# =============================================================================

def playout_of_one_flow(delay=1000):
    from sps_model.counters import Counters, Flow
    from sps_model.params import FlowParams, GlobalConfig
    from sps_model.playout import Playout

    params = [FlowParams(ring_base=0, ring_log=4, tick=tick_for_hz(90_000), delay=delay)]
    counters = Counters()
    playout = Playout(GlobalConfig(), params, counters, flows=1)
    playout.enable(0)
    return playout, counters, Flow


def test_errored_start_sets_pointer_and_next_packet_anchors():
    playout, counters, Flow = playout_of_one_flow()
    assert playout.written(0, 100, 4, 100, 9000, 50_000, True, False, True, 50_000) is None
    assert playout.flows[0].pointer == 100
    assert playout.frees[-1][3] is False
    stored = playout.written(0, 101, 5, 100, 9000 + (1 << 25), 60_000, False, False, False, 60_000)
    assert stored.deadline == 61_000
    assert counters.get(2, Flow.TS_JUMP, flow=0) == 0
    assert counters.get(2, Flow.DISCARDED, flow=0) == 1


def test_discards_below_pointer_are_mapped_and_counted():
    playout, counters, Flow = playout_of_one_flow()
    playout.written(0, 100, 4, 100, 0, 50_000, True, False, False, 50_000)
    assert playout.written(0, 99, 3, 100, 1 << 25, 50_100, False, False, False, 50_100) is None
    assert playout.frees[-1][3] is False
    assert counters.get(2, Flow.DISCARDED, flow=0) == 1
    assert counters.get(2, Flow.TS_JUMP, flow=0) == 1


def test_disabled_flow_write_counts_discarded():
    playout, counters, Flow = playout_of_one_flow()
    playout.written(0, 100, 4, 100, 0, 50_000, True, False, False, 50_000)
    playout.disable(0, 50_100)
    playout.written(0, 101, 5, 100, 90, 50_200, False, False, False, 50_200)
    assert counters.get(2, Flow.FLUSHED, flow=0) == 1
    assert counters.get(2, Flow.DISCARDED, flow=0) == 1
    assert [free[3] for free in playout.frees] == [False, False]


def test_two_credits_release_two_due_packets():
    playout, counters, Flow = playout_of_one_flow(delay=0)
    for ext in range(100, 103):
        playout.written(0, ext, ext % 16, 100, 0, 50_000, ext == 100, False, False, 50_000)
    assert [release.ext for release in playout.releases] == [100, 101]
    assert playout.flows[0].credits == 0
    playout.credit_return(0, 50_010)
    assert [release.ext for release in playout.releases] == [100, 101, 102]
    assert playout.releases[-1].time == 50_010


def test_missing_packet_stored_before_next_deadline_is_not_skipped():
    playout, counters, Flow = playout_of_one_flow(delay=1000)
    playout.written(0, 100, 4, 100, 0, 50_000, True, False, False, 50_000)
    playout.written(0, 102, 6, 100, 9, 50_020, False, False, False, 50_020)
    playout.evaluate(0, 51_000)
    assert [release.ext for release in playout.releases] == [100]
    playout.written(0, 101, 5, 100, 1, 51_005, False, False, False, 51_005)
    assert playout.flows[0].timer == 62_112
    playout.evaluate(0, 62_112)
    assert playout.flows[0].credits == 0
    playout.credit_return(0, 152_000)
    assert [release.ext for release in playout.releases] == [100, 101, 102]
    assert counters.get(2, Flow.SKIPPED, flow=0) == 0
