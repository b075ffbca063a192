# =============================================================================
# clock.py : ToD, system time, commands and clock outputs
# =============================================================================

from collections import defaultdict
from dataclasses import dataclass, field

NS_PER_SEC = 1_000_000_000
FRAC_BITS = 32
FRAC_ONE = 1 << FRAC_BITS
SEC_MOD = 1 << 48
SYS_MOD = 1 << 80
INC_MAX = (1 << 40) - 1
EPOCH_MOD = 16
TS_FRAC_BITS = 16
LAT_BITS = 40

NOMINAL_INC_RESET = 2 << FRAC_BITS | 0x1555_5555
FREQ_LIMIT = 1 << 24
FREQ_MAX_RESET = FREQ_LIMIT
PPS_WIDTH_RESET = 48_000

# Cycles from the command cycle k of a clock command to its effect
STEP_APPLY = 3          # SET and STEP applied in k + 3, ToD(k + 4) changes
INC_APPLY = 4           # a FREQ command is used from inc(k + 4)
CONFIG_APPLY = 3        # NOMINAL_INC and FREQ_MAX act from inc(k + 3)
SNAPSHOT_TAKE = 1       # snapshot of ToD(k + 1)
ARMED_FROM = 2          # ARM and DISARM visible in ARMED from k + 2
FIRE_FROM = 3           # an ARM fires from k + 3
DISARM_FROM = 2         # no firing from k + 2 after a DISARM or a step

# Order of the clock actions of one cycle: an ARM of k - 1 loads before a disarm
# of k can end it, and an ARM of k sets ARMED after that disarm
BEGIN_ORDER = {"arm": 0, "disarm": 1, "step_disarm": 1, "armed": 2, "snapshot": 3}

# External events
EXT_INPUTS = 2
EXT_SYNC_CYCLES = 2     # an input rising in c_in is an event in c_in + 2
EXT_RECORD_CYCLES = 2   # the record enters its source queue in c + 2


@dataclass(frozen=True)
class Tod:
    sec: int = 0
    ns: int = 0
    frac: int = 0

    def units(self):
        """Value in 2^-32 ns, seconds not wrapped."""
        return (self.sec * NS_PER_SEC + self.ns) << FRAC_BITS | self.frac


@dataclass(frozen=True)
class Stamp:
    sec: int = 0
    ns: int = 0
    frac: int = 0
    epoch: int = 0


def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) & 1 else value


def stamp(tod, correction, epoch=0):
    """Timestamp of a ToD with a signed 24.16 correction (2.3 of the datasheet)."""
    value = (tod.ns << TS_FRAC_BITS) + (tod.frac >> (FRAC_BITS - TS_FRAC_BITS)) + signed(correction, LAT_BITS)
    sec = tod.sec
    limit = NS_PER_SEC << TS_FRAC_BITS
    if value < 0:
        value += limit
        sec -= 1
    elif value >= limit:
        value -= limit
        sec += 1
    return Stamp(sec % SEC_MOD, value >> TS_FRAC_BITS, value & 0xFFFF, epoch)


def normalize(sec, ns, frac):
    """Carry a fraction and ns that may exceed their ranges into the seconds."""
    ns += frac >> FRAC_BITS
    frac &= FRAC_ONE - 1
    carry, ns = divmod(ns, NS_PER_SEC)
    return Tod((sec + carry) % SEC_MOD, ns, frac)


def add_step(tod, increment, step_sec=0, step_ns=0, step_frac=0):
    """ToD + increment + step, exact and normalized; step_sec is 48-bit two's complement."""
    return normalize(tod.sec + signed(step_sec, 48), tod.ns + step_ns,
                     tod.frac + increment + step_frac)


def effective_increment(nominal, word, freq_max):
    limit = min(freq_max, FREQ_LIMIT)
    value = nominal + max(-limit, min(limit, signed(word, 32)))
    return max(0, min(INC_MAX, value))


# =============================================================================
# Periodic output
# =============================================================================

@dataclass
class PeriodicConfig:
    sec: int = 0
    ns: int = 0
    period_ns: int = 0
    num: int = 0
    den: int = 0
    width: int = 0


class Periodic:
    def __init__(self):
        self.armed = False
        self.fire_from = None
        self.config = PeriodicConfig()
        self.sec = 0
        self.ns = 0
        self.remainder = 0

    def load(self, config):
        self.config = config
        tod = normalize(config.sec, config.ns, 0)
        self.sec, self.ns = tod.sec, tod.ns
        self.remainder = 0

    def fraction_used(self):
        return self.config.den > 0 and self.config.num < self.config.den

    def due(self, tod):
        if (tod.sec, tod.ns) != (self.sec, self.ns):
            return (tod.sec, tod.ns) > (self.sec, self.ns)
        if not self.fraction_used():
            return True
        return tod.frac * self.config.den >= self.remainder << FRAC_BITS

    def advance(self):
        carry = 0
        if self.fraction_used():
            self.remainder += self.config.num
            if self.remainder >= self.config.den:
                self.remainder -= self.config.den
                carry = 1
        period_sec, period_ns = divmod(self.config.period_ns, NS_PER_SEC)
        tod = normalize(self.sec + period_sec, self.ns + period_ns + carry, 0)
        self.sec, self.ns = tod.sec, tod.ns


# =============================================================================
# Clock
# =============================================================================

@dataclass
class ClockEvents:
    """What the clock did in one cycle, for counters and status bits."""

    applied_sw_step: bool = False
    perout_fired: bool = False
    perout_disarmed: bool = False
    ext_events: list = field(default_factory=list)


class Clock:
    """State of the current cycle c; end_cycle() moves it to c + 1."""

    def __init__(self):
        self.reset(0)

    def reset(self, first_cycle):
        self.cycle = first_cycle
        self.first_cycle = first_cycle
        self.tod = Tod()
        self.previous_increment = None
        self.set_last = False
        self.sys = 0
        self.nominal = NOMINAL_INC_RESET
        self.word = 0
        self.freq_max = FREQ_MAX_RESET
        self.epoch = 0
        self.pps_width = PPS_WIDTH_RESET
        self.pps_until = None
        self.perout_until = None
        self.step_pulse_at = set()
        self.periodic = Periodic()
        self.begin_actions = defaultdict(list)
        self.end_actions = defaultdict(list)
        self.snapshot = (Tod(), 0)
        self.armed_view = defaultdict(lambda: None)
        self.armed_flag = False
        self.armed_at = {}
        self.arm_cycles = set()
        self.ext_enable = 0
        self.ext_correction = [0, 0]
        self.ext_levels = []
        self.ext_count = [0, 0]
        self.pending_records = defaultdict(list)

    # =========================================================================
    # Commands, scheduled from their command cycle k
    # =========================================================================

    def command(self, k, kind, value=None):
        """kind is "set" ((sec, ns, frac)), "step" ((sec, ns, frac)), "freq" (word)
        or "snapshot"."""
        if kind in ("set", "step"):
            self.end_actions[k + STEP_APPLY].append((kind, value))
            self.begin_actions[k + DISARM_FROM].append(("step_disarm", k))
        elif kind == "freq":
            self.end_actions[k + INC_APPLY - 1].append(("word", value))
        elif kind == "snapshot":
            self.begin_actions[k + SNAPSHOT_TAKE].append(("snapshot", None))

    def write_nominal(self, k, value):
        self.end_actions[k + CONFIG_APPLY - 1].append(("nominal", value))

    def write_freq_max(self, k, value):
        self.end_actions[k + CONFIG_APPLY - 1].append(("freq_max", value))

    def arm(self, k, config):
        self.arm_cycles.add(k)
        self.begin_actions[k + ARMED_FROM].append(("armed", None))
        self.begin_actions[k + FIRE_FROM].append(("arm", config))

    def disarm(self, k):
        self.begin_actions[k + DISARM_FROM].append(("disarm", False))

    # =========================================================================
    # Outputs of the current cycle
    # =========================================================================

    def increment(self):
        return effective_increment(self.nominal, self.word, self.freq_max)

    def sys_time_out(self):
        return self.sys >> 16 & ((1 << 64) - 1)

    def ptp_time_out(self):
        return self.tod.sec << 30 | self.tod.ns

    def stamp(self, correction):
        return stamp(self.tod, correction, self.epoch)

    def pps(self):
        return int(self.pps_until is not None and self.cycle < self.pps_until)

    def perout(self):
        return int(self.perout_until is not None and self.cycle < self.perout_until)

    def step_out(self):
        return int(self.cycle in self.step_pulse_at)

    def armed(self):
        return self.armed_flag

    # =========================================================================
    # Cycle
    # =========================================================================

    def begin_cycle(self, ext_levels=0):
        """Decisions taken from ToD(c): PPS edge, periodic firing, external events."""
        events = ClockEvents()
        c = self.cycle
        for kind, value in sorted(self.begin_actions.pop(c, []), key=lambda action: BEGIN_ORDER[action[0]]):
            self._apply_begin(kind, value, events)
        self.armed_at[c] = self.armed_flag
        self.armed_at.pop(c - DISARM_FROM - 1, None)
        self.arm_cycles.discard(c - FIRE_FROM - 1)

        # PPS
        if self.pps_edge() and self.pps_width > 0:
            self.pps_until = c + self.pps_width

        # Periodic output
        periodic = self.periodic
        if periodic.fire_from is not None and c >= periodic.fire_from and periodic.due(self.tod):
            events.perout_fired = True
            if periodic.config.width > 0:
                self.perout_until = c + periodic.config.width
            periodic.advance()

        # External events
        self.ext_levels.append(ext_levels)
        history = self.ext_levels
        if len(history) >= EXT_SYNC_CYCLES + 2:
            rise = history[-1 - EXT_SYNC_CYCLES] & ~history[-2 - EXT_SYNC_CYCLES]
            for index in range(EXT_INPUTS):
                if rise >> index & 1 and self.ext_enable >> index & 1:
                    seq = self.ext_count[index]
                    self.ext_count[index] = (seq + 1) & 0xFFFF
                    value = stamp(self.tod, -signed(self.ext_correction[index], LAT_BITS), self.epoch)
                    self.pending_records[c + EXT_RECORD_CYCLES].append((index, seq, value))
                    events.ext_events.append(index)
        if len(history) > 8:
            del history[0]
        return events

    def pps_edge(self):
        """The increment of the previous cycle carried the ToD into a new second.

        After a STEP this compares ToD(c - 1) + step with ToD(c), and a SET makes no edge.
        """
        if self.previous_increment is None or self.set_last:
            return False
        return (self.tod.ns << FRAC_BITS | self.tod.frac) < self.previous_increment

    def _apply_begin(self, kind, value, events):
        periodic = self.periodic
        if kind == "snapshot":
            self.snapshot = (self.tod, self.sys)
        elif kind == "armed":
            self.armed_flag = True
        elif kind == "arm":
            periodic.load(value)
            periodic.fire_from = self.cycle
            periodic.armed = True
        elif kind in ("disarm", "step_disarm"):
            # A SET or STEP of cycle k reports every arm it ends, also one of k - 1 that
            # has not set ARMED yet, but an ARM of k itself wins
            if kind == "step_disarm" and value not in self.arm_cycles:
                if self.armed_at.get(value, False) or value - 1 in self.arm_cycles:
                    events.perout_disarmed = True
            periodic.armed = False
            periodic.fire_from = None
            self.armed_flag = False

    def records_due(self):
        """External event records entering their source queues in this cycle."""
        return self.pending_records.pop(self.cycle, [])

    def end_cycle(self, events=None):
        """Apply this cycle's step and increment and move to the next cycle."""
        events = events or ClockEvents()
        c = self.cycle
        increment = self.increment()
        step = None
        actions = self.end_actions.pop(c, [])
        for kind, value in actions:
            if kind in ("set", "step"):
                step = (kind, value)
        stepped = step is not None
        if step is None:
            next_tod = add_step(self.tod, increment)
        elif step[0] == "set":
            next_tod = normalize(*step[1])
        else:
            next_tod = add_step(self.tod, increment, *step[1])
        if stepped:
            self.epoch = (self.epoch + 1) % EPOCH_MOD
            self.step_pulse_at.add(c + 1)
            events.applied_sw_step = True
        for kind, value in actions:
            if kind == "word":
                self.word = value
            elif kind == "nominal":
                self.nominal = value
            elif kind == "freq_max":
                self.freq_max = value
        self.step_pulse_at.discard(c)

        self.previous_increment = increment
        self.set_last = stepped and step[0] == "set"
        self.tod = next_tod
        self.sys = (self.sys + increment) % SYS_MOD
        self.cycle = c + 1
        return events
