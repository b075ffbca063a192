# =============================================================================
# test_ptp_servo_model.py : matcher, servo and plant model tests
# =============================================================================

import re
from fractions import Fraction
from pathlib import Path

import pytest

from sps_ptp_model import match as m
from sps_ptp_model import servo as s
from sps_ptp_model.plant import NOMINAL_INC, Grandmaster, Plant, Tod, delay_req

NS = 1 << 16
SECOND = 1_000_000_000
PARENT = m.port_identity(0x0011_22FF_FE33_4455, 1)
OTHER_PARENT = m.port_identity(0x0066_77FF_FE88_99AA, 3)
OWN = m.port_identity(0x00AA_BBFF_FECC_DDEE, 2)

INTERVAL_NS = 62_500_000
DELAY_REQ_CYCLES = 14_400_000
FOLLOW_UP_CYCLES = 2_000
RESPONSE_NS = 20_000
TAKE_CYCLES = 2
RESULT_CYCLES = 64
MASTER_START = 1_700_000_000 * SECOND

LOCK_SAMPLES = 64
HOLD_SAMPLES = 1_000
OFFSET_LIMIT = 10


# =============================================================================
# Closed loop of model matcher, servo and plant
# =============================================================================

class Loop:
    """Grandmaster, path, plant clock, matcher and servo, one Sync interval per sample."""

    def __init__(self, ppm=100, offset_ns=1_000_000, path_ns=1_000, config=None, two_step=False,
                 delay_req_cycles=DELAY_REQ_CYCLES, return_path_ns=None):
        self.master = Grandmaster(offset=MASTER_START, port=PARENT)
        self.plant = Plant(ppm=ppm, tod=Tod.of_ns(MASTER_START + offset_ns), sys_time=123 << 40)
        self.matcher = m.Matcher(m.MatchConfig(domain=0, parent_port=PARENT, own_port=OWN))
        self.servo = s.Servo(config or s.ServoConfig())
        self.servo.set_enable(True, 0)
        self.path = Fraction(path_ns)
        self.return_path = self.path if return_path_ns is None else Fraction(return_path_ns)
        self.two_step = two_step
        self.delay_req_cycles = delay_req_cycles
        self.master_time = MASTER_START + SECOND
        self.sequence = 0
        self.records = []
        self.holdovers = []

    # =========================================================================
    # Message delivery
    # =========================================================================

    def poll_holdover(self, cycle):
        due = self.servo.holdover_due()
        if due is None:
            return
        start = self.plant.first_cycle_sys_time(due, after=self.plant.segments[-1].start)
        if start <= cycle:
            update = self.servo.poll(self.plant.sys_time(start), self.plant.epoch(start))
            self.holdovers.append((start, update))
            self.plant.servo_freq(start, update)

    def deliver(self, cycle, rx=None, tx=None):
        self.poll_holdover(cycle)
        epoch = self.plant.epoch(cycle)
        sample = self.matcher.cycle(epoch, rx=rx, tx=tx)
        if sample is None:
            return None
        self.servo.receive(sample, epoch)
        take = cycle + TAKE_CYCLES
        results = self.servo.take(self.plant.sys_time(take), self.plant.epoch(take))
        for result in results or []:
            if isinstance(result, s.Step):
                self.plant.servo_step(take + RESULT_CYCLES, result)
            else:
                self.plant.servo_freq(take + RESULT_CYCLES, result)
        return sample

    def sync(self, skip=False):
        send = self.master_time
        self.master_time += INTERVAL_NS
        self.sequence = (self.sequence + 1) & 0xFFFF
        cycle = self.plant.cycle_at(self.master.true_time(send) + self.path)
        if skip:
            return cycle
        sync, follow_up = self.master.sync(send, self.sequence, self.two_step,
                                           self.plant.stamp(cycle), self.plant.epoch(cycle))
        sample = self.deliver(cycle, rx=sync)
        if follow_up is not None:
            sample = self.deliver(cycle + FOLLOW_UP_CYCLES, rx=follow_up)
        self.records.append(dict(cycle=cycle, state=self.servo.state, offset=self.servo.offset,
                                 error=self.plant.error(cycle, self.master), sample=sample,
                                 steps=self.plant.counters["servo_step_applied"],
                                 delay=self.servo.filter))
        return cycle

    def delay(self, cycle):
        request = delay_req(self.plant.stamp(cycle), self.plant.epoch(cycle), self.sequence, OWN)
        self.deliver(cycle, tx=request)
        arrival = self.plant.true_time(cycle) + self.return_path
        response = self.master.delay_resp(self.master.time(arrival), self.sequence, OWN)
        self.deliver(self.plant.cycle_at(arrival + RESPONSE_NS + self.path), rx=response)

    def run(self, samples):
        for _ in range(samples):
            cycle = self.sync()
            if self.delay_req_cycles is not None:
                self.delay(cycle + self.delay_req_cycles)
        return self.records

    # =========================================================================
    # Parent changes
    # =========================================================================

    def change_master(self, offset_ns=0, path_ns=None, port=None, clear=True):
        """New master time (offset from the old), path or identity; clear as a parent write."""
        self.master = Grandmaster(offset=self.master.offset + offset_ns,
                                  port=self.master.port if port is None else port)
        self.master_time += offset_ns
        if path_ns is not None:
            self.path = self.return_path = Fraction(path_ns)
        if clear:
            self.matcher.configure(parent_port=self.master.port)
            self.servo.clear()


def first_locked(records, start=0):
    for index in range(start, len(records)):
        if records[index]["state"] == s.LOCKED:
            return index
    return None


def lock_figures(records, start=0, span=HOLD_SAMPLES):
    locked = first_locked(records, start)
    assert locked is not None, "never LOCKED"
    held = records[locked + 1:locked + 1 + span]
    return dict(
        locked=locked - start,
        offset=max(abs(record["offset"]) for record in held) / NS,
        error=float(max(abs(record["error"]) for record in held)),
        states={s.STATE_NAMES[record["state"]] for record in held},
        held=len(held),
    )


# =============================================================================
# Lock target of the servo alone
# =============================================================================

@pytest.mark.parametrize("ppm", [100, -100])
def test_lock_target_default_gains(ppm):
    loop = Loop(ppm=ppm, offset_ns=1_000_000, path_ns=1_000)
    records = loop.run(LOCK_SAMPLES + HOLD_SAMPLES + 1)
    figures = lock_figures(records)
    print(f"ppm {ppm}: {figures}")

    assert loop.plant.counters["servo_step_applied"] <= 2
    assert figures["locked"] < LOCK_SAMPLES
    assert figures["held"] == HOLD_SAMPLES
    assert figures["states"] == {"LOCKED"}
    assert figures["offset"] <= OFFSET_LIMIT


def register_resets():
    """Reset values of sps_ptp_reg_pkg, by name."""
    package = Path(__file__).resolve().parents[3] / "rtl" / "ptp" / "sps_ptp_reg_pkg.sv"
    values = {}
    for name, value in re.findall(r"localparam logic \[31:0\] (\w+)_RESET\s*=\s*([^;]+);",
                                  package.read_text()):
        fields = re.findall(r"(\d+)'([dh])([0-9a-fA-F_]+)", value)
        total = 0
        for width, base, digits in fields:
            total = (total << int(width)) | int(digits.replace("_", ""), 16 if base == "h" else 10)
        values[name] = total
    return values


def test_config_defaults_are_register_resets():
    resets = register_resets()
    config = s.ServoConfig()
    assert config.kp == resets["SERVO_KP"] and config.ki == resets["SERVO_KI"]
    assert config.gain_shift == resets["SERVO_SHIFT"] & 0x3F
    assert config.filter_shift == resets["SERVO_SHIFT"] >> 8 & 7
    assert config.step_threshold == resets["STEP_THRESHOLD"]
    assert config.lock_threshold == resets["LOCK_THRESHOLD"]
    assert config.unlock_threshold == resets["UNLOCK_THRESHOLD"]
    assert config.outlier_threshold == resets["OUTLIER_THRESHOLD"]
    assert config.lock_count == resets["LOCK_COUNT"]
    assert config.holdover_timeout == resets["HOLDOVER_TIMEOUT"]
    assert config.freq_max == resets.get("FREQ_MAX", 1 << 24)


def test_default_gains_match_register_reset():
    config = s.ServoConfig()
    assert (config.kp, config.ki, config.gain_shift, config.filter_shift) == (25_655, 10_995, 24, 2)
    assert config.lock_count == 16
    assert config.holdover_timeout << 10 == 2 * SECOND

    # Loop gains per unit of offset over one interval of 30,000,000 cycles
    cycles = 30_000_000
    assert abs(config.kp * cycles / (1 << (config.gain_shift + 16)) - 0.7) < 0.002
    assert abs(config.ki * cycles / (1 << (config.gain_shift + 16)) - 0.3) < 0.002


# =============================================================================
# P1: late Delay_Req at +-100 ppm
# =============================================================================

@pytest.mark.parametrize("two_step", [False, True], ids=["one_step", "two_step"])
@pytest.mark.parametrize("path_ns", [1_000, 100])
@pytest.mark.parametrize("ppm", [100, -100])
def test_p1_late_delay_req(ppm, path_ns, two_step):
    loop = Loop(ppm=ppm, offset_ns=1_000_000, path_ns=path_ns, two_step=two_step)
    records = loop.run(LOCK_SAMPLES + 200)
    figures = lock_figures(records, span=200)
    print(f"ppm {ppm} path {path_ns}: {figures}")

    # Negative delay samples of the transient are clamped, never rejected
    assert loop.servo.counters["delay_negative"] == 0
    assert loop.plant.counters["servo_step_applied"] <= 2
    assert figures["locked"] < LOCK_SAMPLES
    assert figures["states"] == {"LOCKED"}
    assert figures["offset"] <= OFFSET_LIMIT

    # Locked on the path, not beside it
    assert abs(loop.servo.filter / NS - path_ns) < 2
    assert abs(float(records[-1]["error"])) < 2


# =============================================================================
# P3: parent changes
# =============================================================================

def locked_loop(ppm=100, path_ns=1_000, **options):
    loop = Loop(ppm=ppm, path_ns=path_ns, **options)
    loop.run(LOCK_SAMPLES)
    assert loop.servo.state == s.LOCKED
    return loop


def test_p3_parent_seconds_away():
    loop = locked_loop()
    integral = loop.servo.integral
    steps = loop.plant.counters["servo_step_applied"]
    loop.change_master(offset_ns=37 * SECOND + 123_456, port=OTHER_PARENT)
    assert loop.servo.state == s.UNLOCKED
    assert loop.servo.integral == integral and not loop.servo.loaded

    loop.run(1)
    assert loop.records[-1]["sample"].far
    assert loop.servo.counters["far_sample"] == 1

    start = len(loop.records)
    records = loop.run(LOCK_SAMPLES + 100)
    figures = lock_figures(loop.records, start - 1, span=100)
    print(f"parent 37 s away: {figures}")
    assert loop.plant.counters["servo_step_applied"] - steps <= 3
    assert figures["locked"] < LOCK_SAMPLES
    assert figures["offset"] <= OFFSET_LIMIT
    assert abs(float(records[-1]["error"])) < 2


def test_p3_master_jumps_seconds_without_clear():
    loop = locked_loop()
    loop.change_master(offset_ns=-37 * SECOND, clear=False)
    loop.run(1)
    assert loop.servo.state == s.UNLOCKED
    assert "unlock" in loop.servo.sticky
    assert loop.servo.counters["far_sample"] == 1

    start = len(loop.records)
    loop.run(LOCK_SAMPLES + 100)
    figures = lock_figures(loop.records, start, span=100)
    assert figures["locked"] < LOCK_SAMPLES
    assert figures["offset"] <= OFFSET_LIMIT


def test_p3_eight_offsets_beyond_step_threshold():
    loop = locked_loop()
    steps = loop.plant.counters["servo_step_applied"]
    loop.change_master(offset_ns=-500_000, clear=False)
    for count in range(7):
        loop.run(1)
        assert loop.servo.state in (s.LOCKING, s.LOCKED)
        assert loop.servo.beyond_run == count + 1
    assert loop.plant.counters["servo_step_applied"] == steps

    # The eighth unlocks and, now UNLOCKED, steps in the same sample
    loop.run(1)
    assert loop.servo.state == s.UNLOCKED and "unlock" in loop.servo.sticky
    assert loop.servo.beyond_run == 0 and loop.servo.lock_run == 0
    assert loop.plant.counters["servo_step_applied"] == steps + 1

    start = len(loop.records)
    loop.run(LOCK_SAMPLES + 100)
    assert lock_figures(loop.records, start, span=100)["offset"] <= OFFSET_LIMIT


def test_p3_parent_with_longer_path():
    loop = locked_loop(path_ns=1_000)
    loop.change_master(path_ns=5_000, port=OTHER_PARENT)
    start = len(loop.records)
    records = loop.run(LOCK_SAMPLES + 200)
    figures = lock_figures(loop.records, start, span=200)
    print(f"path 1 us to 5 us: {figures}")
    assert figures["locked"] < LOCK_SAMPLES
    assert figures["states"] == {"LOCKED"}
    assert loop.plant.counters["servo_step_applied"] <= 3
    assert abs(loop.servo.filter / NS - 5_000) < 2
    assert abs(float(records[-1]["error"])) < 2


def test_p3_longer_path_without_clear_reloads_filter():
    loop = locked_loop(path_ns=1_000)
    loop.change_master(path_ns=5_000, clear=False)
    loop.run(12)
    assert loop.servo.counters["delay_outlier"] == 8
    start = len(loop.records)
    loop.run(LOCK_SAMPLES + 200)
    figures = lock_figures(loop.records, start, span=200)
    assert figures["offset"] <= OFFSET_LIMIT
    assert abs(loop.servo.filter / NS - 5_000) < 2


# =============================================================================
# P4: no servo result after a software write
# =============================================================================

def sample_near(value_ns, epoch=0, kind=m.SAMPLE_SYNC):
    return m.Sample(kind, False, value_ns * NS, None, None, epoch)


def test_p4_servo_step_after_software_set_is_dropped():
    plant = Plant(tod=Tod(100, 0, 0))
    servo = s.Servo()
    servo.set_enable(True, 0)
    results = servo.process(sample_near(600_000_000), plant.sys_time(1000), plant.epoch(1000))
    assert results == [s.Step(-1, 400_000_000, 0, 0)]

    plant.set_tod(1004, Tod(5000, 0, 0))
    plant.servo_step(1008, results[0])
    assert plant.epoch(1005) == 1
    assert plant.counters["result_stale"] == 1
    assert plant.counters["servo_step_applied"] == 0
    assert plant.tod_units(1009) == Tod(5000, 0, 0).units + 4 * NOMINAL_INC


def test_p4_software_step_overrides_servo_step_in_same_cycle():
    plant = Plant(tod=Tod(100, 0, 0))
    step = s.step_for_offset(600_000_000 * NS, 0)
    plant.servo_step(1000, step)
    plant.step_tod(1000, 7 << 32)
    assert plant.epoch(1001) == 1
    assert plant.counters["step_overridden"] == 1
    assert plant.tod_units(1001) == Tod(100, 0, 0).units + 1001 * NOMINAL_INC + (7 << 32)


def test_p4_late_frequency_after_disable_is_dropped():
    plant = Plant()
    servo = s.Servo()
    servo.set_enable(True, 0)
    results = servo.process(sample_near(300), plant.sys_time(10), plant.epoch(10))
    assert isinstance(results[0], s.FreqUpdate)

    servo.set_enable(False)
    plant.set_servo_enable(12, False)
    plant.write_freq(12, 5_000)
    plant.servo_freq(20, results[0])
    assert plant.freq_word(30) == 5_000
    assert plant.counters["result_stale"] == 1
    assert servo.state == s.DISABLED
    assert servo.transitions[-1] == s.Transition(s.UNLOCKED, s.DISABLED)


def test_p4_software_freq_wins_over_servo_freq():
    plant = Plant()
    plant.servo_freq(40, s.FreqUpdate(-900, 0))
    plant.write_freq(40, 1_234)
    assert plant.freq_word(41) == 1_234
    assert plant.counters["result_stale"] == 1

    # A software STEP in the same cycle leaves the update's epoch current
    plant.servo_freq(50, s.FreqUpdate(-900, 0))
    plant.step_tod(50, 1 << 32)
    assert plant.freq_word(51) == -900 and plant.epoch(51) == 1
    assert plant.counters["servo_freq_applied"] == 1


def test_p4_sample_in_flight_across_step():
    matcher = m.Matcher(m.MatchConfig(parent_port=PARENT, own_port=OWN))
    servo = s.Servo()
    servo.set_enable(True, 0)

    # Two-step Sync waiting, then a step changes the epoch
    sync = m.PtpMessage(m.MSG_SYNC, two_step=True, source_port=PARENT, seq_id=5,
                        stamp=m.Stamp(10, 500, 0), epoch=0)
    follow_up = m.PtpMessage(m.MSG_FOLLOW_UP, source_port=PARENT, seq_id=5, body_sec=10,
                             body_ns=400)
    assert matcher.rx(sync, 0) is None
    assert matcher.rx(follow_up, 1) is None
    assert matcher.events == {"follow_up_unmatched"}

    # Sync stamped before the step and seen after it
    stale = m.PtpMessage(m.MSG_SYNC, source_port=PARENT, seq_id=6, body_sec=10, body_ns=400,
                         stamp=m.Stamp(10, 500, 0), epoch=1)
    assert matcher.rx(stale, 2) is None
    assert matcher.events == {"stale_epoch"}

    # Servo: waiting sample dropped on the epoch change, stale sample dropped at take
    servo.receive(sample_near(50, epoch=2), 2)
    servo.set_epoch(3)
    assert servo.events == {"sample_stale"} and servo.waiting is None
    servo.receive(sample_near(50, epoch=2), 3)
    assert servo.take(0, 3) == []
    assert servo.events == {"sample_stale"}
    assert servo.counters["sample_stale"] == 2 and servo.counters["sample_taken"] == 0


# =============================================================================
# Holdover
# =============================================================================

def test_holdover_integral_bit_exact():
    loop = locked_loop()
    integral = loop.servo.integral
    last = loop.servo.last_sync_time

    # Syncs lost for 3 s, then back
    skipped = [loop.sync(skip=True) for _ in range(48)]
    loop.poll_holdover(skipped[-1])
    assert len(loop.holdovers) == 1
    start, update = loop.holdovers[0]
    assert update == s.FreqUpdate(integral, loop.plant.epoch(start))
    assert loop.servo.state == s.HOLDOVER and loop.servo.freq_word == integral
    assert loop.plant.sys_time(start) - last >= s.HOLDOVER_TIMEOUT_RESET << 26
    assert loop.plant.sys_time(start - 1) - last < s.HOLDOVER_TIMEOUT_RESET << 26

    # Exact increment for the whole holdover
    end = skipped[-1]
    increment = NOMINAL_INC + integral
    assert loop.plant.freq_word(start + 1) == integral
    assert loop.plant.freq_word(end) == integral
    assert loop.plant.tod_units(end) - loop.plant.tod_units(start + 1) == (end - start - 1) * increment
    assert loop.plant.sys_units(end) - loop.plant.sys_units(start + 1) == (end - start - 1) * increment

    # Exit on the next sample
    loop.run(1)
    assert s.Transition(s.HOLDOVER, s.LOCKING) in loop.servo.transitions
    first = len(loop.records)
    loop.run(LOCK_SAMPLES + 50)
    assert lock_figures(loop.records, first, span=50)["offset"] <= OFFSET_LIMIT


def test_holdover_across_system_time_wrap():
    servo = s.Servo()
    servo.set_enable(True, 0)
    servo.state = s.LOCKED
    servo.integral = -12_345
    servo.last_sync_time = (1 << 64) - 1000
    timeout = servo.config.holdover_timeout << 26
    assert servo.poll(timeout - 1001, 0) is None
    assert servo.poll(timeout - 1000, 0) == s.FreqUpdate(-12_345, 0)
    assert servo.holdover_due() is None


def test_holdover_update_sent_again_on_epoch_change():
    servo = s.Servo()
    servo.set_enable(True, 0)
    servo.state, servo.integral = s.LOCKED, 4_321
    servo.poll(servo.holdover_due(), 0)
    assert servo.set_epoch(0) is None
    assert servo.set_epoch(1) == s.FreqUpdate(4_321, 1)
    assert servo.events == frozenset() and servo.state == s.HOLDOVER
    servo.state = s.LOCKED
    assert servo.set_epoch(2) is None


def test_holdover_only_from_locking_or_locked():
    servo = s.Servo()
    servo.set_enable(True, 0)
    assert servo.holdover_due() is None
    assert servo.poll(1 << 62, 0) is None
    assert servo.state == s.UNLOCKED


# =============================================================================
# Matcher arithmetic
# =============================================================================

def matcher():
    return m.Matcher(m.MatchConfig(domain=24, parent_port=PARENT, own_port=OWN))


def one_step(stamp, sec, ns, correction=0, seq_id=1, epoch=0, two_step=False):
    return m.PtpMessage(m.MSG_SYNC, 24, two_step, correction, PARENT, seq_id, sec, ns,
                        stamp=stamp, epoch=epoch)


def test_sync_difference_near():
    unit = matcher()
    sample = unit.rx(one_step(m.Stamp(100, 999_999_990, 0x8000), 101, 5, correction=3 * NS), 0)
    assert sample.kind == m.SAMPLE_SYNC and not sample.far
    assert sample.value == -18 * NS + 0x8000
    assert unit.last_sync == sample.value
    assert unit.events == {"sync_sample"}


@pytest.mark.parametrize("stamp_sec, body_sec, far, far_sec", [
    (102, 100, False, None), (98, 100, False, None), (103, 100, True, 2), (97, 100, True, -4),
    (1, (1 << 48) - 1, False, None), ((1 << 48) - 2, 1, True, -4),
])
def test_sync_seconds_range(stamp_sec, body_sec, far, far_sec):
    sample = matcher().rx(one_step(m.Stamp(stamp_sec, 100, 0), body_sec, 200), 0)
    assert sample.far == far
    if far:
        assert (sample.far_sec, sample.far_ns) == (far_sec, SECOND - 100)
        assert sample.value == 0
    else:
        ds = m.signed(stamp_sec - body_sec, 48)
        assert sample.value == (ds * SECOND - 100) * NS


def test_sync_value_limit_is_far():
    # +2 s and 147,483,647 ns is 2^31 - 1 ns, so 2^47 - 2^16: near
    limit = (1 << 31) - 1
    near = matcher().rx(one_step(m.Stamp(12, limit - 2 * SECOND, 0xFFFF), 10, 0), 0)
    assert not near.far and near.value == (limit << 16) + 0xFFFF

    far = matcher().rx(one_step(m.Stamp(12, limit - 2 * SECOND + 1, 0), 10, 0), 0)
    assert far.far and (far.far_sec, far.far_ns) == (2, limit - 2 * SECOND + 1)

    # The correction alone can push a value out, or wrap it in 64 bits
    pushed = matcher().rx(one_step(m.Stamp(10, 0, 0), 10, 0, correction=-(1 << 47)), 0)
    assert pushed.far and (pushed.far_sec, pushed.far_ns) == (0, 0)
    wrapped = matcher().rx(one_step(m.Stamp(10, 5, 0), 10, 0, correction=1 << 63), 0)
    assert wrapped.far


def test_bad_origin():
    unit = matcher()
    unit.rx(one_step(m.Stamp(10, 100, 0), 10, 0), 0)
    assert unit.rx(one_step(m.Stamp(200, 10, 0), 100, SECOND), 0) is None
    assert unit.events == {"bad_origin"} and unit.last_sync == 100 * NS

    # A two-step Sync completed by a bad Follow_Up is cleared, and a one-step Sync that
    # replaces a waiting one can be bad as well
    unit.rx(one_step(m.Stamp(10, 100, 0), 0, 0, seq_id=4, two_step=True), 0)
    follow_up = m.PtpMessage(m.MSG_FOLLOW_UP, 24, source_port=PARENT, seq_id=4, body_sec=10,
                             body_ns=0xFFFF_FFFF)
    assert unit.rx(follow_up, 0) is None
    assert unit.events == {"bad_origin"} and unit.waiting_sync is None
    unit.rx(one_step(m.Stamp(10, 100, 0), 0, 0, seq_id=5, two_step=True), 0)
    assert unit.rx(one_step(m.Stamp(10, 100, 0), 10, SECOND + 1), 0) is None
    assert unit.pulses == ("sync_replaced", "bad_origin")
    assert unit.counters["bad_origin"] == 3 and unit.last_sync == 100 * NS


def test_unused_sample_fields_are_zero():
    unit = matcher()
    near = unit.rx(one_step(m.Stamp(10, 100, 0), 10, 0), 0)
    assert (near.far_sec, near.far_ns) == (0, 0)
    far = delay_pair(unit, m.Stamp(1, 0, 0), 9, 0)
    assert far.far and far.fields() == {"kind": 1, "far": 1, "value": 0, "far_sec": 0,
                                        "far_ns": 0, "epoch": 0}
    assert far.fields_match(far.fields())


def test_stale_sync_and_delay_req_in_one_cycle():
    unit = matcher()
    sync = one_step(m.Stamp(10, 100, 0), 10, 0, epoch=2)
    request = m.PtpMessage(m.MSG_DELAY_REQ, 24, seq_id=1, stamp=m.Stamp(10, 0, 0), epoch=2)
    unit.cycle(3, rx=sync, tx=request)
    assert unit.pulses == ("stale_epoch", "stale_epoch")
    assert unit.counters["stale_epoch"] == 2


def test_two_step_pairing_and_counters():
    unit = matcher()
    sync = one_step(m.Stamp(50, 1_000, 0), 0, 0, correction=NS, seq_id=7, two_step=True)
    assert unit.rx(sync, 0) is None and unit.waiting_sync is not None
    assert unit.rx(m.PtpMessage(m.MSG_FOLLOW_UP, 24, source_port=PARENT, seq_id=8), 0) is None
    assert unit.events == {"follow_up_unmatched"}
    assert unit.rx(sync, 0) is None
    assert unit.events == {"sync_replaced"}

    follow_up = m.PtpMessage(m.MSG_FOLLOW_UP, 24, correction=2 * NS, source_port=PARENT, seq_id=7,
                             body_sec=50, body_ns=400)
    sample = unit.rx(follow_up, 3)
    assert sample is None and unit.events == {"follow_up_unmatched"}

    unit.rx(m.PtpMessage(**{**sync.__dict__, "epoch": 3}), 3)
    sample = unit.rx(m.PtpMessage(**{**follow_up.__dict__, "epoch": 9}), 3)
    assert sample.value == (600 - 3) * NS and sample.epoch == 3
    assert unit.waiting_sync is None
    assert unit.counters["sync_replaced"] == 1 and unit.counters["follow_up_unmatched"] == 2


def test_one_step_sync_replaces_waiting_two_step():
    unit = matcher()
    unit.rx(one_step(m.Stamp(5, 0, 0), 0, 0, seq_id=1, two_step=True), 0)
    sample = unit.rx(one_step(m.Stamp(5, 100, 0), 5, 0, seq_id=2), 0)
    assert sample.value == 100 * NS
    assert unit.events == {"sync_replaced", "sync_sample"}
    assert unit.waiting_sync is None


def test_foreign_messages_ignored():
    unit = matcher()
    wrong_domain = one_step(m.Stamp(5, 0, 0), 5, 0)
    wrong_domain.domain = 0
    wrong_parent = one_step(m.Stamp(5, 0, 0), 5, 0)
    wrong_parent.source_port = OTHER_PARENT
    for message in (wrong_domain, wrong_parent):
        assert unit.rx(message, 0) is None and unit.events == frozenset()
    assert not any(unit.counters.values())


def delay_pair(unit, t3, t4_sec, t4_ns, c4=0, seq_id=9, requesting=OWN, epoch=0):
    request = m.PtpMessage(m.MSG_DELAY_REQ, 24, source_port=OWN, seq_id=seq_id, stamp=t3,
                           epoch=epoch)
    unit.tx(request, epoch)
    response = m.PtpMessage(m.MSG_DELAY_RESP, 24, False, c4, PARENT, seq_id, t4_sec, t4_ns,
                            requesting)
    return unit.rx(response, epoch)


def test_delay_sample_and_floor():
    unit = matcher()
    unit.rx(one_step(m.Stamp(10, 1_001, 0), 10, 0), 0)
    assert unit.last_sync == 1_001 * NS

    # sm = (t4 - t3) - frac - c4 = 998 ns - 0x0001 - 0 units; sum is odd, so the shift floors
    sample = delay_pair(unit, m.Stamp(11, 999_999_500, 1), 12, 498)
    assert sample.kind == m.SAMPLE_DELAY and not sample.far
    assert sample.value == ((1_001 * NS) + (998 * NS - 1)) >> 1
    assert unit.waiting_delay_req is None

    negative = delay_pair(unit, m.Stamp(11, 500, 0), 11, 0, c4=5 * NS)
    assert negative.value == (1_001 * NS - 505 * NS) >> 1


def test_delay_resp_drops():
    unit = matcher()
    assert delay_pair(unit, m.Stamp(1, 0, 0), 1, 100) is None
    assert unit.events == {"delay_resp_no_sync"}
    assert unit.waiting_delay_req is None

    unit.rx(one_step(m.Stamp(1, 50, 0), 1, 0), 0)
    assert delay_pair(unit, m.Stamp(1, 0, 0), 1, 100, requesting=PARENT) is None
    assert unit.events == {"delay_resp_unmatched"}
    assert unit.waiting_delay_req is not None

    response = m.PtpMessage(m.MSG_DELAY_RESP, 24, source_port=PARENT, seq_id=10, body_sec=1,
                            requesting_port=OWN)
    assert unit.rx(response, 0) is None and unit.events == {"delay_resp_unmatched"}

    far = delay_pair(unit, m.Stamp(1, 0, 0), 9, 0)
    assert far.far and far.kind == m.SAMPLE_DELAY
    assert unit.counters["delay_sample"] == 1


def test_far_sync_clears_last_sync_sample():
    unit = matcher()
    unit.rx(one_step(m.Stamp(10, 0, 0), 10, 0), 0)
    unit.rx(one_step(m.Stamp(10, 0, 0), 50, 0), 0)
    assert unit.last_sync is None
    assert delay_pair(unit, m.Stamp(11, 0, 0), 11, 10) is None
    assert unit.events == {"delay_resp_no_sync"}


def test_delay_resp_matched_before_delay_req_of_same_cycle():
    unit = matcher()
    unit.rx(one_step(m.Stamp(10, 100, 0), 10, 0), 0)
    first = m.PtpMessage(m.MSG_DELAY_REQ, 24, seq_id=1, stamp=m.Stamp(10, 1_000, 0))
    second = m.PtpMessage(m.MSG_DELAY_REQ, 24, seq_id=2, stamp=m.Stamp(10, 2_000, 0))
    response = m.PtpMessage(m.MSG_DELAY_RESP, 24, source_port=PARENT, seq_id=1, body_sec=10,
                            body_ns=1_300, requesting_port=OWN)
    unit.tx(first, 0)
    sample = unit.cycle(0, rx=response, tx=second)
    assert sample.value == (100 * NS + 300 * NS) >> 1
    assert unit.waiting_delay_req.seq_id == 2


def test_delay_req_domain_and_epoch():
    unit = matcher()
    other_domain = m.PtpMessage(m.MSG_DELAY_REQ, 0, seq_id=1, stamp=m.Stamp(10, 0, 0))
    unit.tx(other_domain, 0)
    assert unit.waiting_delay_req is None and unit.events == frozenset()
    stale = m.PtpMessage(m.MSG_DELAY_REQ, 24, seq_id=1, stamp=m.Stamp(10, 0, 0), epoch=4)
    unit.tx(stale, 5)
    assert unit.waiting_delay_req is None and unit.events == {"stale_epoch"}


def test_epoch_change_and_clear_empty_the_matcher():
    unit = matcher()
    unit.rx(one_step(m.Stamp(10, 100, 0), 10, 0), 0)
    unit.rx(one_step(m.Stamp(10, 100, 0), 10, 0, seq_id=2, two_step=True), 0)
    unit.tx(m.PtpMessage(m.MSG_DELAY_REQ, 24, seq_id=1, stamp=m.Stamp(10, 0, 0)), 0)
    unit.set_epoch(1)
    assert (unit.waiting_sync, unit.last_sync, unit.waiting_delay_req) == (None, None, None)

    unit.rx(one_step(m.Stamp(10, 100, 0), 10, 0, epoch=1), 1)
    unit.configure(parent_port=OTHER_PARENT)
    assert unit.last_sync is None
    assert unit.config.parent_port == OTHER_PARENT


def test_sample_in_epoch_change_cycle_judged_after_clear():
    unit = matcher()
    unit.rx(one_step(m.Stamp(10, 100, 0), 10, 0, seq_id=2, two_step=True), 0)
    sample = unit.rx(one_step(m.Stamp(10, 100, 0), 10, 0, seq_id=3, epoch=1), 1)
    assert unit.events == {"sync_sample"}
    assert sample.epoch == 1


# =============================================================================
# Servo arithmetic
# =============================================================================

def enabled_servo(**config):
    servo = s.Servo(s.ServoConfig(**config))
    servo.set_enable(True, 0)
    return servo


def test_step_normalization():
    assert s.step_for_offset(1 * NS, 0) == s.Step(-1, SECOND - 1, 0, 0)
    assert s.step_for_offset(1, 2) == s.Step(-1, SECOND - 1, 0xFFFF_0000, 2)
    assert s.step_for_offset(-(2 * SECOND + 5) * NS - 3, 0) == s.Step(2, 5, 3 << 16, 0)
    assert s.step_for_offset(((1 << 31) - 1) * NS, 0).sec == -3
    assert s.step_for_offset(-(1 << 48) + NS - (1 << 47), 0).sec == 6
    assert s.step_for_offset(0, 0) == s.Step(0, 0, 0, 0)
    assert s.step_for_far(37, 250, 1) == s.Step(-38, SECOND - 250, 0, 1)
    assert s.step_for_far(-5, 0, 1) == s.Step(5, 0, 0, 1)
    assert s.step_for_far((1 << 48) - 4, 7, 0) == s.Step(3, SECOND - 7, 0, 0)
    assert s.Step(-1, 5, 0, 0).fields()["sec"] == (1 << 48) - 1


def test_unlocked_steps_then_pi_before_filter():
    servo = enabled_servo()
    results = servo.process(sample_near(30_000), 0, 0)
    assert results == [s.step_for_offset(30_000 * NS, 0)]
    assert servo.events == {"sample_taken", "step"}

    results = servo.process(sample_near(1_000), 0, 0)
    proportional = (s.KP_RESET * 1_000 * NS) >> 24
    integral_step = (s.KI_RESET * 1_000 * NS) >> 24
    assert servo.integral == -integral_step
    assert results == [s.FreqUpdate(-integral_step - proportional, 0)]
    assert servo.state == s.UNLOCKED


def test_initial_delay_before_filter_loads():
    servo = enabled_servo(initial_delay=700)
    servo.process(sample_near(1_000), 0, 0)
    assert servo.offset == 300 * NS and servo.delay == 700 * NS


def test_pi_saturation_and_rounding():
    servo = enabled_servo(freq_max=1_000, step_threshold=1 << 30)
    servo.process(sample_near(-19_000), 0, 0)
    assert servo.integral == 1_000 and servo.freq_word == 1_000

    servo = enabled_servo(kp=3, ki=1, gain_shift=17)
    servo.process(m.Sample(m.SAMPLE_SYNC, False, -1, None, None, 0), 0, 0)
    assert servo.integral == 1 and servo.freq_word == 2

    servo = enabled_servo(freq_max=1 << 25, step_threshold=1 << 30)
    servo.process(sample_near(-(1 << 30)), 0, 0)
    assert servo.integral == 1 << 24 and servo.freq_word == 1 << 24


def test_delay_filter_clamp_outliers_and_reload():
    servo = enabled_servo(filter_shift=3)
    servo.process(sample_near(-300, kind=m.SAMPLE_DELAY), 0, 0)
    assert servo.loaded and servo.filter == 0

    servo.process(sample_near(800, kind=m.SAMPLE_DELAY), 0, 0)
    assert servo.filter == 100 * NS

    for count in range(1, 8):
        servo.process(sample_near(1_101, kind=m.SAMPLE_DELAY), 0, 0)
        assert servo.events == {"sample_taken", "delay_outlier"} and servo.reject_run == count
    servo.process(sample_near(1_101, kind=m.SAMPLE_DELAY), 0, 0)
    assert not servo.loaded and servo.reject_run == 0
    servo.process(sample_near(1_101, kind=m.SAMPLE_DELAY), 0, 0)
    assert servo.filter == 1_101 * NS

    # Exactly the outlier threshold above is accepted; a step of 7 units floors towards -inf
    servo.process(m.Sample(m.SAMPLE_DELAY, False, (2_101 * NS), None, None, 0), 0, 0)
    assert servo.filter == 1_101 * NS + (1_000 * NS >> 3)
    before = servo.filter
    servo.process(m.Sample(m.SAMPLE_DELAY, False, before - 7, None, None, 0), 0, 0)
    assert servo.filter == before - 1

    servo.process(m.Sample(m.SAMPLE_DELAY, True, None, None, None, 0), 0, 0)
    assert servo.events == {"sample_taken", "far_sample"}


def test_negative_delay_rejected_in_locked():
    servo = enabled_servo()
    servo.state = s.LOCKED
    servo.loaded, servo.filter = True, 1_000 * NS
    servo.process(sample_near(-1, kind=m.SAMPLE_DELAY), 0, 0)
    assert servo.events == {"sample_taken", "delay_negative"} and servo.filter == 1_000 * NS


def test_lock_states():
    servo = enabled_servo(lock_count=3)
    servo.loaded, servo.filter = True, 1_000 * NS

    # First offset with the filter: LOCKING, and stepped out beyond the lock threshold
    assert servo.process(sample_near(1_101), 0, 0) == [s.step_for_offset(101 * NS, 0)]
    assert servo.state == s.LOCKING and servo.lock_run == 0

    for run, value in ((1, 1_050), (0, 1_200), (1, 900), (2, 1_000)):
        servo.process(sample_near(value), 0, 0)
        assert servo.lock_run == run and servo.state == s.LOCKING
    servo.process(sample_near(1_100), 0, 0)
    assert servo.state == s.LOCKED and servo.lock_run == 3

    servo.process(sample_near(2_000), 0, 0)
    assert servo.state == s.LOCKED
    servo.process(sample_near(2_001), 0, 0)
    assert servo.state == s.LOCKING and servo.lock_run == 0
    assert [t.after for t in servo.transitions] == [s.UNLOCKED, s.LOCKING, s.LOCKED, s.LOCKING]


def test_step_in_lock():
    servo = enabled_servo(step_in_lock=True)
    servo.state, servo.loaded = s.LOCKED, True
    servo.lock_run = 9
    results = servo.process(sample_near(25_000), 0, 0)
    assert results == [s.step_for_offset(25_000 * NS, 0)]
    assert servo.state == s.LOCKED and servo.lock_run == 0 and servo.beyond_run == 1


def test_far_sample_unlocks_and_steps():
    servo = enabled_servo()
    servo.state = s.HOLDOVER
    far = m.Sample(m.SAMPLE_SYNC, True, None, 37, 5, 4)
    assert servo.process(far, 77, 4) == [s.Step(-38, SECOND - 5, 0, 4)]
    assert servo.state == s.UNLOCKED and servo.last_sync_time == 77
    assert [t.after for t in servo.transitions[-2:]] == [s.LOCKING, s.UNLOCKED]
    assert servo.events == {"sample_taken", "far_sample", "step", "state_change", "unlock"}


def test_input_slot():
    servo = s.Servo()
    servo.receive(sample_near(1), 0)
    assert servo.waiting is None and servo.events == frozenset()

    servo.set_enable(True, 0x7FFF_FFFF)
    assert servo.integral == 1 << 24
    servo.receive(sample_near(1), 0)
    servo.receive(sample_near(2), 0)
    assert servo.events == {"sample_replaced"} and servo.waiting.value == 2 * NS
    servo.clear()
    assert servo.waiting is None and servo.counters["sample_replaced"] == 1
    assert servo.take(0, 0) is None


def test_clear_keeps_integral():
    servo = enabled_servo()
    servo.state, servo.loaded, servo.integral = s.LOCKED, True, -777
    servo.lock_run, servo.beyond_run, servo.reject_run = 20, 3, 2
    servo.clear()
    assert (servo.state, servo.loaded, servo.integral) == (s.UNLOCKED, False, -777)
    assert (servo.lock_run, servo.beyond_run, servo.reject_run) == (0, 0, 0)

    disabled = s.Servo()
    disabled.clear()
    assert disabled.state == s.DISABLED and not disabled.transitions


# =============================================================================
# Plant clock
# =============================================================================

def test_plant_closed_form_and_rollover():
    plant = Plant(tod=Tod(5, SECOND - 3, 0))
    assert plant.tod(0) == Tod(5, SECOND - 3, 0)
    assert plant.tod(2) == Tod(6, 1, 0x2AAA_AAAA)
    cycles = 30_000_000
    assert plant.tod_units(cycles) == Tod(5, SECOND - 3, 0).units + cycles * NOMINAL_INC
    assert plant.sys_time(cycles) == (cycles * NOMINAL_INC) >> 16


def test_plant_frequency_clamp_and_step():
    plant = Plant(freq_max=1 << 25)
    plant.write_freq(10, -(1 << 30))
    assert plant.increment(11) == NOMINAL_INC - (1 << 24)
    assert plant.increment(10) == NOMINAL_INC
    plant.write_freq_max(20, 100)
    assert plant.increment(21) == NOMINAL_INC - 100

    before = plant.tod_units(30)
    plant.servo_step(30, s.Step(-1, SECOND - 1, 0, 0))
    assert plant.tod_units(31) == before + NOMINAL_INC - 100 - (1 << 32)
    assert plant.epoch(30) == 0 and plant.epoch(31) == 1
    assert plant.sys_units(31) - plant.sys_units(30) == NOMINAL_INC - 100


def test_plant_stamp_correction():
    tod = Tod(7, 10, 0xFFFF_FFFF)
    assert tod.stamp() == m.Stamp(7, 10, 0xFFFF)
    assert tod.stamp(-(11 * NS)) == m.Stamp(6, SECOND - 1, 0xFFFF)
    assert tod.stamp(1) == m.Stamp(7, 11, 0)


def test_plant_true_time_and_ppm():
    plant = Plant(ppm=100)
    cycles = 480_000_000
    assert plant.true_time(cycles) == Fraction(SECOND) / Fraction(10_001, 10_000)
    assert plant.cycle_at(plant.true_time(1234)) == 1234
    assert plant.cycle_at(plant.true_time(1234) + Fraction(1, 10)) == 1235


def test_grandmaster_timestamps_exact():
    master = Grandmaster(offset=SECOND, ppm=-100)
    time = master.time(Fraction(1, 3))
    sync, follow_up = master.sync(time, 1, two_step=True)
    assert follow_up.body_sec == 1 and follow_up.body_ns == 0
    assert abs(Fraction(follow_up.correction, NS) - (time - SECOND)) < Fraction(1, NS)
    response = master.delay_resp(time, 1, OWN)
    assert response.correction == -follow_up.correction
