# =============================================================================
# plant.py : closed-form plant clock and exact grandmaster
# =============================================================================

import bisect
import math
from dataclasses import dataclass
from fractions import Fraction

from .match import (MSG_DELAY_REQ, MSG_DELAY_RESP, MSG_FOLLOW_UP, MSG_SYNC, NS_PER_SEC,
                    EPOCH_W, PtpMessage, SEC_W, Stamp, signed, wrap)
from .servo import FREQ_MAX_LIMIT, FREQ_W

FRAC_W = 32
UNITS_PER_NS = 1 << FRAC_W
UNITS_PER_SEC = NS_PER_SEC << FRAC_W
TOD_MODULUS = UNITS_PER_SEC << SEC_W
SYS_W = 80
CLOCK_HZ = 480_000_000
NOMINAL_INC = (2 << 32) | 0x1555_5555


# =============================================================================
# Time of day
# =============================================================================

@dataclass(frozen=True)
class Tod:
    """ToD fields: seconds (48 bits), ns (below 10^9), fraction (32 bits, 2^-32 ns)."""

    sec: int
    ns: int
    frac: int = 0

    @property
    def units(self):
        return ((self.sec * NS_PER_SEC + self.ns) << FRAC_W) + self.frac

    @classmethod
    def of_units(cls, units):
        units %= TOD_MODULUS
        whole, frac = divmod(units, UNITS_PER_NS)
        sec, ns = divmod(whole, NS_PER_SEC)
        return cls(sec, ns, frac)

    @classmethod
    def of_ns(cls, value):
        """Nearest-below ToD of an exact time in ns (int or Fraction)."""
        return cls.of_units(math.floor(Fraction(value) * UNITS_PER_NS))

    def stamp(self, correction=0):
        """Timestamp: ToD plus a signed correction in 2^-16 ns, truncated to 16 fraction bits."""
        total = Tod.of_units(self.units + (correction << 16))
        return Stamp(total.sec, total.ns, total.frac >> 16)


def effective_increment(nominal, freq_word, freq_max):
    limit = min(freq_max, FREQ_MAX_LIMIT)
    return nominal + max(-limit, min(limit, signed(freq_word, FREQ_W)))


# =============================================================================
# Plant clock
# =============================================================================

@dataclass
class Segment:
    start: int
    tod: int
    sys: int
    increment: int
    epoch: int
    freq_word: int
    nominal: int
    freq_max: int
    servo_enable: bool


@dataclass
class Changes:
    freq: object = None
    nominal: object = None
    freq_max: object = None
    servo_enable: object = None
    software: object = None
    servo_step: object = None
    servo_freq: object = None


class Plant:
    """ToD and system time of the clock at any cycle, in closed form between changes.

    The oscillator runs ppm (exact, int or Fraction) fast against true time, so cycle c
    starts at true time start_time + c / (clock_hz (1 + ppm 10^-6)) s. Every cycle the ToD
    and the 48.32 system time advance by the effective increment, nominal plus the
    frequency word clamped to +-min(freq_max, 2^24), in 2^-32 ns.

    A change made in cycle c (write_freq, set_tod, step_tod, servo_step, servo_freq, ...)
    is registered at the end of cycle c: ToD(c + 1) = ToD(c) + increment(c) + step, the
    epoch of cycle c + 1 counts the step, and a new frequency word or nominal increment
    acts from the add of cycle c + 1. A SET gives ToD(c + 1) = value. Servo results are applied only if their epoch is the epoch
    of cycle c and the servo is enabled, else result_stale is counted; a software set or
    step in the same cycle overrides a servo step (step_overridden). Changes are made in
    non-decreasing cycle order; reads are allowed at any cycle.
    """

    def __init__(self, ppm=0, clock_hz=CLOCK_HZ, nominal=NOMINAL_INC, freq_max=FREQ_MAX_LIMIT,
                 tod=Tod(0, 0, 0), sys_time=0, freq_word=0, epoch=0, servo_enable=True,
                 start_time=0):
        self.clock_hz = clock_hz
        self.ppm = Fraction(ppm)
        self.period = Fraction(NS_PER_SEC, clock_hz) / (1 + self.ppm / 1_000_000)
        self.start_time = Fraction(start_time)
        increment = effective_increment(nominal, freq_word, freq_max)
        self.segments = [Segment(0, tod.units, sys_time, increment, wrap(epoch, EPOCH_W),
                                 signed(freq_word, FREQ_W), nominal, freq_max, servo_enable)]
        self.starts = [0]
        self.pending_cycle = None
        self.pending = Changes()
        self._counters = {"servo_step_applied": 0, "servo_freq_applied": 0, "result_stale": 0,
                          "step_overridden": 0, "sw_steps": 0}

    # =========================================================================
    # Reads
    # =========================================================================

    @property
    def counters(self):
        """Clock counts; reading them closes the cycle of the last change."""
        if self.pending_cycle is not None:
            self._commit()
        return dict(self._counters)

    def _index(self, cycle):
        if self.pending_cycle is not None and cycle > self.pending_cycle:
            self._commit()
        return bisect.bisect_right(self.starts, cycle) - 1

    def _segment(self, cycle):
        return self.segments[self._index(cycle)]

    def tod_units(self, cycle):
        """ToD of the cycle in 2^-32 ns, not reduced modulo 2^48 s."""
        segment = self._segment(cycle)
        return segment.tod + (cycle - segment.start) * segment.increment

    def tod(self, cycle):
        return Tod.of_units(self.tod_units(cycle))

    def stamp(self, cycle, correction=0):
        return self.tod(cycle).stamp(correction)

    def sys_units(self, cycle):
        """System time of the cycle in 2^-32 ns, not reduced modulo 2^80."""
        segment = self._segment(cycle)
        return segment.sys + (cycle - segment.start) * segment.increment

    def sys_time(self, cycle):
        """sys_time_o of the cycle (48.16, 64 bits)."""
        return wrap(self.sys_units(cycle) >> 16, 64)

    def epoch(self, cycle):
        return self._segment(cycle).epoch

    def increment(self, cycle):
        return self._segment(cycle).increment

    def freq_word(self, cycle):
        return self._segment(cycle).freq_word

    def servo_enabled(self, cycle):
        return self._segment(cycle).servo_enable

    def first_cycle_sys_time(self, target, after=0):
        """First cycle >= after whose 48.16 system time is >= target (no wrap)."""
        goal = target << 16
        cycle = after
        while True:
            index = self._index(cycle)
            segment = self.segments[index]
            value = segment.sys + (cycle - segment.start) * segment.increment
            if value >= goal:
                return cycle
            reach = cycle + -((value - goal) // segment.increment)
            if index + 1 < len(self.segments) and reach >= self.segments[index + 1].start:
                cycle = self.segments[index + 1].start
            elif (self.pending_cycle is not None and index + 1 == len(self.segments)
                  and reach > self.pending_cycle):
                cycle = self.pending_cycle + 1
            else:
                return reach

    # =========================================================================
    # True time
    # =========================================================================

    def true_time(self, cycle):
        """True time (ns, exact) at the start of the cycle."""
        return self.start_time + cycle * self.period

    def cycle_at(self, true_time):
        """First cycle starting at or after the true time, so a stamp lags by under a cycle."""
        return math.ceil((Fraction(true_time) - self.start_time) / self.period)

    def error(self, cycle, master):
        """ToD(c) - master time at the start of cycle c, in ns (exact)."""
        return Fraction(self.tod_units(cycle), UNITS_PER_NS) - master.time(self.true_time(cycle))

    # =========================================================================
    # Changes
    # =========================================================================

    def _changes(self, cycle):
        if self.pending_cycle is not None and cycle < self.pending_cycle:
            raise ValueError(f"change at cycle {cycle} after one at {self.pending_cycle}")
        if self.pending_cycle is not None and cycle > self.pending_cycle:
            self._commit()
        if self.pending_cycle is None:
            if cycle < self.segments[-1].start:
                raise ValueError(f"change at cycle {cycle} before cycle {self.segments[-1].start}")
            self.pending_cycle = cycle
        return self.pending

    def write_freq(self, cycle, word):
        self._changes(cycle).freq = signed(word, FREQ_W)

    def write_nominal(self, cycle, nominal):
        self._changes(cycle).nominal = nominal

    def write_freq_max(self, cycle, freq_max):
        self._changes(cycle).freq_max = freq_max

    def set_servo_enable(self, cycle, enable):
        self._changes(cycle).servo_enable = enable

    def set_tod(self, cycle, tod):
        """Software SET: ToD(c + 1) = tod."""
        self._changes(cycle).software = ("set", tod.units)

    def step_tod(self, cycle, step_units):
        """Software STEP by a signed value in 2^-32 ns."""
        self._changes(cycle).software = ("step", step_units)

    def servo_step(self, cycle, step):
        """Servo Step (servo.Step) presented in the cycle."""
        self._changes(cycle).servo_step = step

    def servo_freq(self, cycle, update):
        """Servo FreqUpdate presented in the cycle."""
        self._changes(cycle).servo_freq = update

    def _commit(self):
        cycle = self.pending_cycle
        changes = self.pending
        self.pending_cycle = None
        self.pending = Changes()
        base = self._segment(cycle)
        tod = base.tod + (cycle - base.start) * base.increment
        sys = base.sys + (cycle - base.start) * base.increment
        epoch = base.epoch
        enable = base.servo_enable

        # Servo results
        freq_word = base.freq_word
        step_units = 0
        if changes.servo_step is not None:
            if changes.servo_step.epoch != epoch or not enable:
                self._counters["result_stale"] += 1
            elif changes.software is not None:
                self._counters["step_overridden"] += 1
            else:
                step_units = changes.servo_step.units
                epoch = wrap(epoch + 1, EPOCH_W)
                self._counters["servo_step_applied"] += 1
        if changes.servo_freq is not None:
            if changes.servo_freq.epoch != base.epoch or not enable or changes.freq is not None:
                self._counters["result_stale"] += 1
            else:
                freq_word = signed(changes.servo_freq.word, FREQ_W)
                self._counters["servo_freq_applied"] += 1

        # Software writes
        if changes.freq is not None:
            freq_word = changes.freq
        nominal = base.nominal if changes.nominal is None else changes.nominal
        freq_max = base.freq_max if changes.freq_max is None else changes.freq_max
        if changes.servo_enable is not None:
            enable = changes.servo_enable
        next_tod = tod + base.increment + step_units
        if changes.software is not None:
            kind, value = changes.software
            next_tod = value if kind == "set" else next_tod + value
            epoch = wrap(base.epoch + 1, EPOCH_W)
            self._counters["sw_steps"] += 1

        increment = effective_increment(nominal, freq_word, freq_max)
        segment = Segment(cycle + 1, next_tod, sys + base.increment, increment, epoch, freq_word,
                          nominal, freq_max, enable)
        self.segments.append(segment)
        self.starts.append(cycle + 1)


# =============================================================================
# Grandmaster
# =============================================================================

def whole_and_fraction(value):
    """Split an exact time in ns into whole ns and 2^-16 ns below it (floor)."""
    scaled = math.floor(Fraction(value) * (1 << 16))
    return scaled >> 16, scaled & 0xFFFF


class Grandmaster:
    """Exact master time: offset + true time (1 + ppm 10^-6), in ns (Fraction).

    Its Sync carries the whole ns of the send time in the body and the rest in the
    correction, and its Delay_Resp the whole ns of the receive time with the rest as a
    negative correction, so both are exact to 2^-16 ns.
    """

    def __init__(self, offset=0, ppm=0, port=0, domain=0):
        self.offset = Fraction(offset)
        self.rate = 1 + Fraction(ppm) / 1_000_000
        self.port = port
        self.domain = domain

    def time(self, true_time):
        return self.offset + Fraction(true_time) * self.rate

    def true_time(self, master_time):
        return (Fraction(master_time) - self.offset) / self.rate

    def sync(self, master_time, seq_id, two_step=False, stamp=None, epoch=0, correction=0):
        """Sync sent at master_time, and its Follow_Up when two-step (else None)."""
        whole, fraction = whole_and_fraction(master_time)
        sec, ns = divmod(whole, NS_PER_SEC)
        body = dict(body_sec=wrap(sec, SEC_W), body_ns=ns)
        sync = PtpMessage(MSG_SYNC, self.domain, two_step, correction, self.port, seq_id,
                          stamp=stamp or Stamp(0, 0, 0), epoch=epoch)
        if not two_step:
            sync.body_sec, sync.body_ns = body["body_sec"], body["body_ns"]
            sync.correction = correction + fraction
            return sync, None
        follow_up = PtpMessage(MSG_FOLLOW_UP, self.domain, False, fraction, self.port, seq_id,
                               **body)
        return sync, follow_up

    def delay_resp(self, master_time, seq_id, requesting_port, correction=0):
        whole, fraction = whole_and_fraction(master_time)
        sec, ns = divmod(whole, NS_PER_SEC)
        return PtpMessage(MSG_DELAY_RESP, self.domain, False, correction - fraction, self.port,
                          seq_id, wrap(sec, SEC_W), ns, requesting_port)


def delay_req(stamp, epoch, seq_id, own_port, domain=0):
    return PtpMessage(MSG_DELAY_REQ, domain, False, 0, own_port, seq_id, stamp=stamp, epoch=epoch)
