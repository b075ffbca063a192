# =============================================================================
# test_ptp_servo_cycles.py : servo timing, holdover and enable rules
# =============================================================================

import copy

import pytest

from sps_ptp_model import match as m
from sps_ptp_model import servo as s

NS = 1 << 16
SYS_STEP = 2 << 16
TIMEOUT = 4
TIMEOUT_SYS = TIMEOUT << s.HOLDOVER_UNIT_SHIFT


def near(value_ns, epoch=0, kind=m.SAMPLE_SYNC):
    return m.Sample(kind, False, value_ns * NS, 0, 0, epoch)


class Bench:
    """ServoCycles driven cycle by cycle; the ENABLE level and epoch are set per cycle."""

    def __init__(self, config=None, sys_start=1 << 40):
        self.unit = s.ServoCycles(config or s.ServoConfig(holdover_timeout=TIMEOUT))
        self.cycle = 0
        self.enable = True
        self.epoch = 0
        self.freq = 0
        self.sys_start = sys_start
        self.results = {}

    def sys_time(self, cycle):
        return self.sys_start + cycle * SYS_STEP

    def tick(self, sample=None, clear=False, **levels):
        for name, value in levels.items():
            setattr(self, name, value)
        presented = self.unit.cycle(self.cycle, self.enable, self.epoch, self.sys_time(self.cycle),
                                    self.freq, clear=clear, sample=sample)
        if presented:
            self.results[self.cycle] = presented
        self.cycle += 1
        return presented

    def run_to(self, cycle, **levels):
        while self.cycle < cycle:
            self.tick(**levels)

    def locked(self, integral=-5_000):
        """LOCKED with a loaded filter and last_sync_time of three cycles before."""
        self.run_to(self.cycle + s.HOLDOVER_LAG + 1)
        servo = self.unit.servo
        servo.state = s.LOCKED
        servo.loaded = True
        servo.filter = 1_000 * NS
        servo.integral = integral
        servo.last_sync_time = self.sys_time(self.cycle - s.HOLDOVER_LAG)
        return servo


def timeout_cycle(bench):
    """First cycle c whose system time meets the timeout."""
    servo = bench.unit.servo
    return -(-(servo.last_sync_time + TIMEOUT_SYS - bench.sys_start) // SYS_STEP)


# =============================================================================
# Timing
# =============================================================================

def test_take_and_result_latencies():
    bench = Bench()
    bench.tick()
    bench.tick(sample=near(1_020))
    take = bench.cycle
    bench.run_to(take + 80)
    assert list(bench.results) == [take + s.FREQ_AFTER_TAKE]
    assert isinstance(bench.results[take + s.FREQ_AFTER_TAKE][0], s.FreqUpdate)

    bench.tick(sample=near(50_000))
    take = bench.cycle
    bench.run_to(take + 20)
    step = bench.results[take + s.STEP_AFTER_TAKE][0]
    assert isinstance(step, s.Step) and step.units == -(50_000 << 32)


def test_takes_at_most_one_sample_per_64_cycles():
    bench = Bench()
    bench.tick()
    bench.tick(sample=near(1_000, kind=m.SAMPLE_DELAY))
    first = bench.cycle
    bench.tick(sample=near(1_010, kind=m.SAMPLE_DELAY))
    bench.run_to(first + 200)
    assert bench.unit.counters["sample_taken"] == 2
    assert bench.unit.servo.filter == 1_000 * NS + ((10 * NS) >> 2)
    assert bench.unit.last_take == first + s.TAKE_INTERVAL


# =============================================================================
# Results withheld after ENABLE fell (Q4)
# =============================================================================

@pytest.mark.parametrize("low", [(1, 1), (2, 7), (4, 4), (10, 10), (1, 10)])
def test_update_withheld_when_enable_fell_during_processing(low):
    bench = Bench()
    bench.tick()
    bench.tick(sample=near(1_020))
    take = bench.cycle
    bench.tick()
    bench.run_to(take + low[0])
    bench.run_to(take + low[1] + 1, enable=False)
    bench.run_to(take + 20, enable=True, freq=-777)
    servo = bench.unit.servo
    assert bench.results == {}
    assert len(bench.unit.withheld) == 1
    assert servo.freq_word != 0

    # The held-back fall and rise act after the processing, in one state change
    assert servo.state == s.UNLOCKED and servo.integral == -777
    assert servo.transitions[-2:] == [s.Transition(s.UNLOCKED, s.DISABLED),
                                      s.Transition(s.DISABLED, s.UNLOCKED)]
    assert bench.unit.counters["state_change"] == 2


def test_update_presented_while_enable_clear_goes_to_the_clock():
    bench = Bench()
    bench.tick()
    bench.tick(sample=near(1_020))
    take = bench.cycle
    bench.tick()
    bench.run_to(take + s.FREQ_AFTER_TAKE)
    presented = bench.tick(enable=False)
    assert len(presented) == 1 and bench.unit.withheld == []
    bench.run_to(take + 20)
    assert bench.unit.servo.state == s.DISABLED


@pytest.mark.parametrize("fall", [1, 4, 5])
def test_step_withheld_only_before_it_is_due(fall):
    bench = Bench()
    bench.tick()
    bench.tick(sample=near(50_000))
    take = bench.cycle
    bench.tick()
    bench.run_to(take + fall)
    bench.run_to(take + 20, enable=False)
    presented = [result for results in bench.results.values() for result in results]
    assert len(presented) == int(fall == s.STEP_AFTER_TAKE)
    assert len(bench.unit.withheld) == int(fall < s.STEP_AFTER_TAKE)
    assert bench.unit.counters["step"] == int(fall == s.STEP_AFTER_TAKE)


# =============================================================================
# Configuration latched at the take (Q6)
# =============================================================================

@pytest.mark.parametrize("write_after", [0, 1, 5, 10])
def test_configuration_of_the_take_cycle(write_after):
    config = s.ServoConfig(holdover_timeout=TIMEOUT)
    reference = s.Servo(copy.deepcopy(config))
    reference.set_enable(True, 0)
    reference.process(near(1_020), 0, 0)
    if write_after == 0:
        reference = s.Servo(s.ServoConfig(kp=2_566, holdover_timeout=TIMEOUT))
        reference.set_enable(True, 0)
        reference.process(near(1_020), 0, 0)

    bench = Bench(config)
    bench.tick()
    bench.tick(sample=near(1_020))
    take = bench.cycle
    bench.run_to(take + write_after)
    bench.unit.config.kp = 2_566
    bench.run_to(take + 20)
    assert bench.results[take + s.FREQ_AFTER_TAKE] == [s.FreqUpdate(reference.freq_word, 0)]


def test_enable_clamp_uses_freq_max_of_the_cycle_before():
    bench = Bench()
    bench.tick(enable=False)
    bench.unit.config.freq_max = 1_000
    bench.tick(enable=True, freq=-50_000)
    assert bench.unit.servo.integral == -50_000

    bench.tick(enable=False)
    bench.tick(enable=True)
    assert bench.unit.servo.integral == -1_000


# =============================================================================
# ENABLE as a level (Q7)
# =============================================================================

def test_enable_written_over_enable_changes_nothing():
    bench = Bench()
    servo = bench.locked()
    filter_before, integral = servo.filter, servo.integral
    bench.unit.config.step_in_lock = True
    bench.run_to(bench.cycle + 10, enable=True, freq=123)
    assert servo.state == s.LOCKED and servo.filter == filter_before and servo.integral == integral
    assert bench.unit.counters["state_change"] == 1


# =============================================================================
# Holdover entry (Q3) and refresh after epoch changes (Q1)
# =============================================================================

def test_holdover_on_the_system_time_of_three_cycles_before():
    bench = Bench()
    servo = bench.locked()
    c = timeout_cycle(bench)
    bench.run_to(c + s.HOLDOVER_LAG)
    assert servo.state == s.LOCKED and bench.results == {}
    bench.tick()
    assert servo.state == s.HOLDOVER
    bench.tick(epoch=0)
    assert bench.results == {c + s.HOLDOVER_LAG + 1: [s.FreqUpdate(-5_000, 0)]}


@pytest.mark.parametrize("late", [0, 1, 2])
def test_sample_taken_near_the_timeout_keeps_its_state(late):
    bench = Bench()
    servo = bench.locked()
    c = timeout_cycle(bench)
    bench.run_to(c + late - 1)
    bench.tick(sample=near(1_020))
    bench.run_to(c + 40)
    assert servo.state == s.LOCKED
    assert s.HOLDOVER not in [transition.after for transition in servo.transitions]
    assert servo.last_sync_time == bench.sys_time(c + late)
    assert list(bench.results) == [c + late + s.FREQ_AFTER_TAKE]


def test_sample_taken_as_the_check_fires():
    bench = Bench()
    servo = bench.locked()
    c = timeout_cycle(bench)
    bench.run_to(c + 2)
    bench.tick(sample=near(1_020))
    bench.run_to(c + 40)
    assert [transition.after for transition in servo.transitions[1:]] == [s.HOLDOVER, s.LOCKING]
    assert bench.results[c + 4] == [s.FreqUpdate(-5_000, 0)]
    assert c + 3 + s.FREQ_AFTER_TAKE in bench.results


def holdover(bench):
    servo = bench.locked()
    c = timeout_cycle(bench)
    bench.run_to(c + 10)
    assert servo.state == s.HOLDOVER
    bench.results.clear()
    return servo


def test_holdover_update_sent_again_after_each_epoch_change():
    bench = Bench()
    servo = holdover(bench)
    counters = dict(bench.unit.counters)
    h = bench.cycle
    bench.tick(epoch=1)
    bench.tick()
    bench.tick(epoch=2)
    bench.tick(epoch=3)
    bench.run_to(h + 10)
    assert bench.results == {h + 1: [s.FreqUpdate(-5_000, 1)], h + 3: [s.FreqUpdate(-5_000, 3)],
                             h + 4: [s.FreqUpdate(-5_000, 3)]}
    assert bench.unit.counters == counters
    assert servo.state == s.HOLDOVER and servo.freq_word == servo.integral == -5_000


def test_no_refresh_outside_holdover_or_in_its_first_cycle():
    bench = Bench()
    bench.locked()
    bench.run_to(bench.cycle + 5, epoch=4)
    assert bench.results == {}

    bench = Bench()
    servo = bench.locked()
    c = timeout_cycle(bench)
    bench.run_to(c + 3)
    bench.tick(epoch=1)
    bench.tick(epoch=2)
    bench.run_to(c + 10)
    assert servo.state == s.HOLDOVER
    assert bench.results == {c + 4: [s.FreqUpdate(-5_000, 2)], c + 5: [s.FreqUpdate(-5_000, 2)]}


def test_no_refresh_when_the_change_leaves_holdover():
    bench = Bench()
    servo = holdover(bench)
    h = bench.cycle
    bench.tick(epoch=1, clear=True)
    bench.run_to(h + 5)
    assert bench.results == {} and servo.state == s.UNLOCKED
