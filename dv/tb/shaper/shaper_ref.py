# =============================================================================
# shaper_ref.py : shaper arithmetic, conformance checks and arrivals
# =============================================================================

"""Reference arithmetic of the shaper, written from its rules.

Times are integer ns, rates are ns per byte in 14.32 fixed point, and every
fractional quantity is an exact Fraction.
"""

import math
import random
from dataclasses import dataclass
from fractions import Fraction

RATE_FRAC = 32
ONE = 1 << RATE_FRAC
RATE_W = 46
LAMBDA_NS = 20
DUE_W = 48
IDD_W = 33


def to_rate(ns_per_byte):
    """Nearest 14.32 fixed-point value of a rate in ns per byte."""
    value = Fraction(ns_per_byte) * ONE
    fixed = math.floor(value + Fraction(1, 2))
    assert 0 < fixed < (1 << RATE_W), f"rate {ns_per_byte} ns/B out of range"
    return fixed


def rate_value(fixed):
    return Fraction(fixed, ONE)


def frame_length(length, vlan_en):
    return length + (18 if vlan_en else 14)


# =============================================================================
# Flow parameters
# =============================================================================

@dataclass
class FlowShape:
    """The shaper's view of one flow's parameters."""

    rate_x: int
    rate_t: int
    tau: int
    nominal_len: int
    class_two: int = 0
    vlan_en: int = 0

    @property
    def delta(self):
        period = Fraction(self.nominal_len * self.rate_t, ONE)
        peak = Fraction(self.nominal_len * self.rate_x, ONE)
        return max(0, min(math.floor(period) - math.ceil(peak) + 1, self.tau))

    def period(self, frame):
        return Fraction(frame * self.rate_t, ONE)

    def peak(self, frame):
        return Fraction(frame * self.rate_x, ONE)


# =============================================================================
# GCRA state of one flow
# =============================================================================

@dataclass
class EntryCheck:
    eligible: int        # max{release, G}, or the release for a first packet
    due: int
    idd: int
    first: bool


@dataclass
class FlowModel:
    """Regulator state of one flow, driven by observed entries and departures."""

    shape: FlowShape
    first: bool = True
    tdt: Fraction = Fraction(0)
    g: int = 0
    in_sched: bool = False
    resets: int = 0

    def enable(self):
        self.first = True
        self.in_sched = False

    def enter(self, release, entry):
        """Due date of a packet released at release that entered at entry."""
        delta = self.shape.delta
        if self.first:
            eligible = release
            self.tdt = Fraction(entry)
            due = entry + delta
            first = True
            self.first = False
        else:
            eligible = max(release, self.g)
            due = max(math.ceil(self.tdt), entry + delta)
            first = False
        self.in_sched = True
        return EntryCheck(eligible, due, due - entry, first)

    def depart(self, adt, frame):
        """Departure feedback; returns the new (TDT, G)."""
        if adt > self.tdt:
            self.resets += 1
        self.tdt = max(Fraction(adt), self.tdt) + self.shape.period(frame)
        self.g = max(adt + math.ceil(self.shape.peak(frame)),
                     math.ceil(self.tdt - self.shape.tau)) - LAMBDA_NS
        self.in_sched = False
        return self.tdt, self.g


# =============================================================================
# Conformance at departures
# =============================================================================

class Gcra:
    """Byte-based virtual scheduling test: GCRA(rate x L, tau)."""

    def __init__(self, rate, tau):
        self.rate = rate
        self.tau = tau
        self.tat = None
        self.violations = []

    def check(self, time, frame):
        if self.tat is not None and Fraction(time) < self.tat - self.tau:
            self.violations.append((time, self.tat))
        base = Fraction(time) if self.tat is None else max(Fraction(time), self.tat)
        self.tat = base + Fraction(frame * self.rate, ONE)


class Conformance:
    """GCRA(X, 0) and GCRA(T, tau) of one flow's departures."""

    def __init__(self, shape):
        self.peak = Gcra(shape.rate_x, 0)
        self.sustained = Gcra(shape.rate_t, shape.tau)

    def check(self, adt, frame):
        self.peak.check(adt, frame)
        self.sustained.check(adt, frame)

    @property
    def violations(self):
        return self.peak.violations + self.sustained.violations


class PortPacer:
    """next_start = max{next_start, ADT - slack} + (L + overhead) x port rate."""

    SLACK = 4

    def __init__(self, port_rate, overhead):
        self.port_rate = port_rate
        self.overhead = overhead
        self.next_start = Fraction(0)

    def depart(self, adt, frame):
        allowed = adt >= self.next_start
        self.next_start = (max(self.next_start, Fraction(adt - self.SLACK))
                           + Fraction((frame + self.overhead) * self.port_rate, ONE))
        return allowed


# =============================================================================
# Arrival process of the reference setup
# =============================================================================

def reference_arrivals(x, t, tau, count, ratio, rng, start=Fraction(0)):
    """Arrival slots conforming to (x, t, tau), as in the reference Section 5.

    TAT(k) = TAT(k - 1) + t; each arrival is tau early with probability
    ratio, and A(k) = max{ceil(TAT(k) - a), A(k - 1) + ceil(x)}.
    """
    x, t, tau = Fraction(x), Fraction(t), Fraction(tau)
    times = []
    tat = Fraction(start)
    previous = None
    for _ in range(count):
        tat += t
        early = tau if rng.random() < ratio else Fraction(0)
        time = math.ceil(tat - early)
        if previous is not None:
            time = max(time, previous + math.ceil(x))
        time = max(time, 0)
        times.append(time)
        previous = time
    return times


def jitter_source(seed):
    return random.Random(seed)
