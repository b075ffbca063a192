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
