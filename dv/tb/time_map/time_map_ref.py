# =============================================================================
# time_map_ref.py : time map rules in exact rational arithmetic
# =============================================================================

import math
from dataclasses import dataclass
from fractions import Fraction

FRAC_BITS = 40
TS_MOD = 1 << 32
JUMP_LIMIT = 1 << 24
ADVANCE_LIMIT = 1 << 20


def signed32(value):
    value %= TS_MOD
    return value - TS_MOD if value >= TS_MOD // 2 else value


def quantize_tick(tick):
    """Tick register value (16.40) nearest to an exact tick in ns."""
    return round(tick * (1 << FRAC_BITS))


@dataclass
class Anchor:
    valid: bool = False
    ts: int = 0
    time: Fraction = Fraction(0)


class TimeMapRef:
    """The time map rules in exact arithmetic, one Anchor per flow."""

    def __init__(self):
        self.flows = {}

    def clear(self, flow):
        self.flows[flow] = Anchor()

    def map(self, flow, ts, arrival, tick_raw, delay, limit, anchor):
        """Returns (deadline, jump, mapped) for one packet."""
        state = self.flows.setdefault(flow, Anchor())
        tick = Fraction(tick_raw, 1 << FRAC_BITS)
        if anchor or not state.valid:
            self._anchor(state, ts, arrival)
            return arrival + delay, False, Fraction(arrival)
        delta = signed32(ts - state.ts)
        if abs(delta) >= JUMP_LIMIT:
            self._anchor(state, ts, arrival)
            return arrival + delay, True, Fraction(arrival)
        mapped = state.time + delta * tick
        if abs(mapped - arrival) > limit:
            self._anchor(state, ts, arrival)
            return arrival + delay, True, Fraction(arrival)
        if abs(delta) >= ADVANCE_LIMIT:
            state.ts = ts % TS_MOD
            state.time = mapped
        return math.ceil(mapped) + delay, False, mapped

    @staticmethod
    def _anchor(state, ts, arrival):
        state.valid = True
        state.ts = ts % TS_MOD
        state.time = Fraction(arrival)
