# =============================================================================
# test_ptp_clock.py : ToD, commands, PPS, periodic output and external events
# =============================================================================

from fractions import Fraction

import pytest

from sps_ptp_model.clock import (NOMINAL_INC_RESET, NS_PER_SEC, Clock, Periodic, PeriodicConfig, Tod,
                                 add_step, effective_increment, stamp)

NS_16 = NS_PER_SEC << 16


def run(clock, cycles, ext=0):
    events = []
    for _ in range(cycles):
        events.append(clock.begin_cycle(ext))
        clock.end_cycle()
    return events


def test_stamp_carries_and_borrows_one_second():
    tod = Tod(5, 999_999_999, 0xFFFF_FFFF)
    assert stamp(tod, 1 << 16) == stamp(Tod(6, 0, 0xFFFF_FFFF), 0)
    assert stamp(Tod(5, 0, 0x8000_0000), -(1 << 16)).sec == 4
    assert stamp(Tod(5, 0, 0x8000_0000), -(1 << 16)).ns == 999_999_999
    assert stamp(Tod(5, 0, 0x8000_0000), -(1 << 16)).frac == 0x8000
    largest = (1 << 39) - 1
    result = stamp(Tod(0, 999_000_000, 0), largest)
    total = 999_000_000 * 65536 + largest
    assert (result.sec, result.ns * 65536 + result.frac) == (1, total - NS_16)
    assert stamp(Tod(0, 1, 0), -(2 << 16)).sec == (1 << 48) - 1


def test_stamp_is_truncation_of_the_sum():
    for frac in (0, 0xFFFF, 0x1_0000, 0xFFFF_FFFF):
        for correction in (0, 1, -1, 0x7FFF_FFFF):
            tod = Tod(3, 500, frac)
            exact = (tod.units() + (correction << 16)) >> 16
            result = stamp(tod, correction & ((1 << 40) - 1))
            assert (result.sec * NS_PER_SEC + result.ns) * 65536 + result.frac == exact


def test_tod_and_system_time_advance_together():
    clock = Clock()
    run(clock, 1000)
    assert clock.tod.units() == 1000 * NOMINAL_INC_RESET
    assert clock.sys == 1000 * NOMINAL_INC_RESET
    assert clock.sys_time_out() == 1000 * NOMINAL_INC_RESET >> 16


def test_system_time_wraps_modulo_2_64_at_the_output():
    clock = Clock()
    clock.sys = (1 << 80) - NOMINAL_INC_RESET
    run(clock, 2)
    assert clock.sys == NOMINAL_INC_RESET
    assert clock.sys_time_out() == NOMINAL_INC_RESET >> 16


def test_set_lands_in_k_plus_4_with_an_epoch():
    clock = Clock()
    run(clock, 10)
    clock.command(clock.cycle, "set", (7, 5, 0))
    run(clock, 4)
    assert clock.tod == Tod(7, 5, 0) and clock.epoch == 1 and clock.cycle == 14
    assert clock.step_out()


def test_step_lands_in_k_plus_4_and_adds_the_increment():
    clock = Clock()
    run(clock, 10)
    k = clock.cycle
    clock.command(k, "step", ((1 << 48) - 1, 999_999_998, 0x8000_0000))
    run(clock, 3)
    before = clock.tod
    run(clock, 1)
    assert clock.tod.units() == before.units() + NOMINAL_INC_RESET - (3 << 31)
    assert clock.epoch == 1


def test_ns_stays_below_one_second_when_a_step_meets_the_rollover():
    tod = Tod(1, 999_999_999, 0xFFFF_FFFF)
    result = add_step(tod, NOMINAL_INC_RESET, 0, 999_999_999, 0xFFFF_FFFF)
    assert result.ns < NS_PER_SEC
    assert result.units() == tod.units() + NOMINAL_INC_RESET + (999_999_999 << 32) + 0xFFFF_FFFF
    after_large = add_step(Tod(0, 500_000_000), NOMINAL_INC_RESET, 0, 499_999_999 + NS_PER_SEC, 0)
    assert (after_large.sec, after_large.ns) == (2, 1)


def test_frequency_word_from_inc_k_plus_4_and_clamped():
    clock = Clock()
    run(clock, 5)
    clock.freq_max = 1000
    clock.command(clock.cycle, "freq", 0x7FFF_FFFF)
    run(clock, 3)
    assert clock.increment() == NOMINAL_INC_RESET
    run(clock, 1)
    assert clock.increment() == NOMINAL_INC_RESET + 1000
    assert effective_increment(NOMINAL_INC_RESET, 0xFFFF_FF00, 1 << 25) == NOMINAL_INC_RESET - 256
    assert effective_increment(NOMINAL_INC_RESET, 0x8000_0000, 1 << 25) == NOMINAL_INC_RESET - (1 << 24)


def test_snapshot_of_cycle_k_plus_1():
    clock = Clock()
    run(clock, 20)
    clock.command(clock.cycle, "snapshot")
    run(clock, 1)
    expected = (clock.tod, clock.sys)
    run(clock, 3)
    assert clock.snapshot == expected


def pps_cycles(clock, cycles):
    high = []
    for _ in range(cycles):
        clock.begin_cycle(0)
        high.append(clock.pps())
        clock.end_cycle()
    return high


def test_pps_rises_in_the_first_cycle_of_a_second():
    clock = Clock()
    clock.tod = Tod(0, NS_PER_SEC - 10)
    clock.pps_width = 3
    high = pps_cycles(clock, 10)
    first = high.index(1)
    assert high[first:first + 4] == [1, 1, 1, 0]
    assert first == 5


def test_step_across_a_second_makes_no_pps():
    clock = Clock()
    clock.tod = Tod(0, NS_PER_SEC - 100)
    clock.pps_width = 2
    clock.command(0, "step", (0, 50, 0))
    high = pps_cycles(clock, 30)
    assert high.index(1) > 4
    clock = Clock()
    clock.tod = Tod(0, NS_PER_SEC - 9)
    clock.command(0, "step", (0, 8, 0))
    assert pps_cycles(clock, 10) == [0] * 10


def test_increment_after_a_step_opens_the_second():
    # ToD(c - 1) + step short of the second, so the increment carries: edge in c
    clock = Clock()
    clock.tod = Tod(0, NS_PER_SEC - 9)
    clock.command(0, "step", (0, 2, 0))
    high = pps_cycles(clock, 10)
    assert high.index(1) == 4
    assert clock.tod.sec == 1


def test_pps_after_step_of_minus_one_ns():
    # Datasheet example: 999,999,999.0 ns and a step of -1 ns give an edge in c
    clock = Clock()
    clock.command(0, "step", ((1 << 48) - 1, NS_PER_SEC - 1, 0))
    assert pps_cycles(clock, 3) == [0] * 3
    clock.tod = Tod(0, NS_PER_SEC - 1, 0)
    assert pps_cycles(clock, 2) == [0, 1]
    assert clock.tod == Tod(1, 2, 0x2AAA_AAAA)


def test_step_ending_on_the_second_makes_no_pps():
    clock = Clock()
    clock.nominal = 2 << 32
    clock.tod = Tod(0, NS_PER_SEC - 16)
    clock.command(0, "step", (0, 10, 0))
    high = pps_cycles(clock, 8)
    assert high == [0] * 8
    assert clock.tod.sec == 1


def test_set_makes_no_pps():
    clock = Clock()
    clock.tod = Tod(5, 0)
    clock.command(0, "set", (9, 1, 0))
    high = pps_cycles(clock, 8)
    assert high == [0] * 8
    assert clock.tod.sec == 9


def test_periodic_1001_over_30000_keeps_no_drift():
    periodic = Periodic()
    periodic.load(PeriodicConfig(sec=0, ns=0, period_ns=33_366_666, num=2, den=3))
    for count in range(1, 3001):
        periodic.advance()
        exact = Fraction(1001, 30000) * count * NS_PER_SEC
        assert periodic.sec * NS_PER_SEC + periodic.ns == int(exact)
        assert Fraction(periodic.remainder, 3) == exact - int(exact)


def test_periodic_fraction_zero_when_num_not_below_den():
    periodic = Periodic()
    periodic.load(PeriodicConfig(period_ns=10, num=5, den=5))
    periodic.advance()
    assert (periodic.ns, periodic.remainder) == (10, 0)


def test_periodic_fires_from_k_plus_3_and_refires_while_behind():
    clock = Clock()
    clock.arm(0, PeriodicConfig(sec=0, ns=0, period_ns=1, width=2))
    fired = [event.perout_fired for event in run(clock, 8)]
    assert fired == [False, False, False, True, True, True, True, True]


def test_periodic_exact_compare_with_remainder():
    periodic = Periodic()
    periodic.load(PeriodicConfig(sec=0, ns=100, period_ns=0, num=1, den=3))
    periodic.advance()
    assert not periodic.due(Tod(0, 100, (1 << 32) // 3))
    assert periodic.due(Tod(0, 100, (1 << 32) // 3 + 1))


def test_step_disarms_periodic_output_from_k_plus_2():
    clock = Clock()
    clock.arm(0, PeriodicConfig(sec=0, ns=0, period_ns=10_000_000, width=1))
    run(clock, 10)
    k = clock.cycle
    clock.command(k, "step", (0, 1, 0))
    events = run(clock, 4)
    assert any(event.perout_disarmed for event in events)
    assert not clock.armed()


def test_external_event_in_c_in_plus_2_with_subtracted_correction():
    clock = Clock()
    clock.ext_enable = 1
    clock.ext_correction = [5 << 16, 0]
    run(clock, 5)
    c_in = clock.cycle
    events = []
    tods = {}
    for _ in range(6):
        tods[clock.cycle] = clock.tod
        events.append((clock.cycle, clock.begin_cycle(1)))
        clock.end_cycle()
    seen = [cycle for cycle, event in events if event.ext_events]
    assert seen == [c_in + 2]
    index, seq, value = clock.pending_records[c_in + 4][0]
    assert (index, seq) == (0, 0)
    assert value == stamp(tods[c_in + 2], -(5 << 16) & ((1 << 40) - 1))


def test_input_high_at_reset_end_makes_no_event():
    clock = Clock()
    clock.ext_enable = 3
    assert not any(event.ext_events for event in run(clock, 20, ext=3))


@pytest.mark.parametrize("freq_max", [0, 1, 1 << 24, (1 << 25) - 1])
def test_clamp_never_exceeds_2_24(freq_max):
    assert abs(effective_increment(NOMINAL_INC_RESET, 0x7FFF_FFFF, freq_max) - NOMINAL_INC_RESET) <= 1 << 24


def test_nominal_increment_from_inc_k_plus_3():
    clock = Clock()
    run(clock, 5)
    clock.write_nominal(clock.cycle, 3 << 32)
    run(clock, 2)
    assert clock.increment() == NOMINAL_INC_RESET
    run(clock, 1)
    assert clock.increment() == 3 << 32


# =============================================================================
# Periodic output and steps
# =============================================================================

def armed_then_step(arm_before):
    """ARM with command cycle k - arm_before, STEP with command cycle k."""
    clock = Clock()
    run(clock, 10)
    k = clock.cycle + arm_before
    clock.arm(clock.cycle, PeriodicConfig(sec=0, ns=0, period_ns=1_000, width=1))
    run(clock, arm_before)
    clock.command(k, "step", (0, 1, 0))
    events = run(clock, 6)
    return clock, events


@pytest.mark.parametrize("arm_before", [1, 2, 3])
def test_step_reports_an_output_being_armed(arm_before):
    clock, events = armed_then_step(arm_before)
    assert sum(event.perout_disarmed for event in events) == 1
    assert not clock.armed()
    assert not any(event.perout_fired for event in events[2:])


def test_arm_in_the_step_cycle_wins():
    clock = Clock()
    run(clock, 10)
    k = clock.cycle
    clock.command(k, "step", (0, 1, 0))
    clock.arm(k, PeriodicConfig(sec=0, ns=0, period_ns=1_000, width=1))
    events = run(clock, 6)
    assert not any(event.perout_disarmed for event in events)
    assert clock.armed()
    assert events[3].perout_fired


def test_step_with_nothing_armed_reports_nothing():
    clock = Clock()
    run(clock, 10)
    clock.command(clock.cycle, "step", (0, 1, 0))
    assert not any(event.perout_disarmed for event in run(clock, 6))
