# =============================================================================
# gcra_bound.py : scheduler delay bound and Policy 2 admission test
# =============================================================================

import math
import random
from collections import Counter
from dataclasses import dataclass
from fractions import Fraction


@dataclass(frozen=True)
class Descriptor:
    """Traffic descriptor (X, T, tau) of one connection, in slots."""

    x: Fraction
    t: Fraction
    tau: Fraction
    class_two: int = 0

    @classmethod
    def of(cls, x, t, tau, class_two=0):
        return cls(Fraction(str(x)), Fraction(str(t)), Fraction(str(tau)), class_two)

    @property
    def delta(self):
        """Minimal initial due date, rounded down to a whole slot as the shaper does."""
        return max(0, min(math.floor(self.t) - math.ceil(self.x) + 1, math.floor(self.tau)))

    def count(self, span):
        """Most cells of a conforming stream in a closed interval of length span."""
        if span < 0:
            return 0
        return min(math.floor(span / self.x) + 1, math.floor((span + self.tau) / self.t) + 1)

    def jumps(self, offset, limit):
        """Points at or below limit where count(point + offset) steps up."""
        points = set()
        for period, shift in ((self.x, 0), (self.t, -self.tau)):
            first = max(0, math.ceil((0 - shift) / period)) if shift else 0
            index = first
            while True:
                point = index * period + shift - offset
                if point > limit:
                    break
                points.add(point)
                index += 1
        return points


def _groups(connections, target):
    others = Counter(connections)
    others[target] -= 1
    return [(connection, number) for connection, number in others.items() if number > 0]


def _horizon(connections, target, y, best):
    """Busy-period length past which no larger delay can appear."""
    load = sum(1 / connection.t for connection in connections)
    if load >= 1:
        return None
    constant = sum((y + connection.tau) / connection.t + 1 for connection in connections)
    return max(Fraction(0), (constant - best) / (1 - load)) + 1


def delay_bound(connections, target, y=None):
    """Theorem 1 scheduler delay bound d_j(y) of target among connections.

    connections holds every admitted connection, target included. Returns None
    when the link is overloaded and no bound exists.
    """
    y = target.delta if y is None else Fraction(y)
    groups = _groups(connections, target)
    if target.class_two:
        same = [(c, n) for c, n in groups if c.class_two]
        higher = [(c, n) for c, n in groups if not c.class_two]
    else:
        same = [(c, n) for c, n in groups if not c.class_two]
        higher = []

    def work(delta):
        return target.count(delta) + sum(n * c.count(y + delta - c.delta) for c, n in same)

    def finish(delta, base):
        span = delta
        while True:
            total = base + sum(n * c.count(span) for c, n in higher)
            if total <= span:
                return span - delta
            span = Fraction(total)

    best = Fraction(0)
    limit = _horizon(connections, target, y, best)
    if limit is None:
        return None

    # The bound is reached at a step of the work function, so only steps are tried.
    points = {Fraction(0)}
    points |= target.jumps(0, limit)
    for connection, _ in same:
        points |= connection.jumps(y - connection.delta, limit)
    candidates = sorted(math.ceil(point) for point in points if point >= 0)
    for delta in candidates:
        if delta > limit:
            break
        best = max(best, finish(Fraction(delta), work(delta)))
        limit = min(limit, _horizon(connections, target, y, best))
    return best


def admissible(connections):
    """Policy 2: every connection j satisfies d_j(delta_j) <= delta_j."""
    for connection in set(connections):
        bound = delay_bound(connections, connection)
        if bound is None or bound > connection.delta:
            return False
    return True


def admit(requests):
    """Admit requests in order under Policy 2; return the admitted list."""
    admitted = []
    for request in requests:
        if admissible(admitted + [request]):
            admitted.append(request)
    return admitted


# =============================================================================
# Reference arrival process
# =============================================================================

def arrivals(input_descriptor, count, ratio, generator, start=0):
    """Cell arrival slots conforming to (X', T', tau'), jittered with probability ratio."""
    x, t, tau = input_descriptor
    x = Fraction(str(x))
    t = Fraction(str(t))
    tau = Fraction(str(tau))
    times = []
    theoretical = Fraction(start)
    previous = None
    for _ in range(count):
        theoretical += t
        advance = tau if generator.random() < ratio else 0
        time = math.ceil(theoretical - advance)
        if previous is not None:
            time = max(time, previous + math.ceil(x))
        times.append(time)
        previous = time
    return times


def jitter_source(seed):
    return random.Random(seed)


# =============================================================================
# Slotted run of the shaper model
# =============================================================================

def run_slotted(connections, arrival_lists, slots):
    """Feed per-connection arrival slots through the shaper with one-slot cells.

    Every cell is one byte long and the port sends one byte per slot, so one
    packet time is the slot and lambda is one slot, as in the reference setup.
    Returns the departures of the shaper model.
    """
    from collections import deque

    from .fixed import to_rate
    from .shaper import FlowShaping, Packet, Shaper, ShaperTiming

    shaper = Shaper(flows=len(connections), timing=ShaperTiming.slotted(),
                    port_rate=to_rate(1), port_overhead=0)
    queues = []
    for flow, connection in enumerate(connections):
        rate_x = to_rate(float(connection.x))
        rate_t = to_rate(float(connection.t))
        shaper.configure(flow, FlowShaping(connection.class_two, rate_x, rate_t,
                                           int(connection.tau), int(connection.delta)))
        shaper.enable(flow)
        queues.append(deque(arrival_lists[flow]))

    for slot in range(slots):
        for flow, queue in enumerate(queues):
            if shaper.room(flow) and queue and queue[0] <= slot:
                shaper.release(Packet(flow, 1, queue.popleft()), slot)
        shaper.step(slot, slot)
    return shaper.departures
