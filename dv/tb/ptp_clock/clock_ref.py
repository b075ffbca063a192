# =============================================================================
# clock_ref.py : cycle reference of the PTP clock in exact arithmetic
# =============================================================================

from dataclasses import dataclass, field
from fractions import Fraction

# =============================================================================
# Formats
# =============================================================================

NS_PER_SEC = 10**9
FRAC_ONE = 1 << 32
SEC_MOD = 1 << 48
SECOND = NS_PER_SEC * FRAC_ONE
TOD_MOD = SEC_MOD * SECOND
SYS_MOD = 1 << 80
INC_MAX = (1 << 40) - 1
FREQ_LIMIT = 1 << 24
EPOCH_MOD = 16
SEQ_MOD = 1 << 16
TS_ONE = 1 << 16
TS_SECOND = NS_PER_SEC * TS_ONE

# 2.0833333 ns, the register's reset value
NOMINAL_INC_RESET = (2 << 32) | 0x1555_5555

CMD_SET = 0
CMD_STEP = 1
CMD_FREQ = 2
CMD_SNAPSHOT = 3

# Cycles from a command at the inputs to its effect
JUMP_APPLY = 3        # a set or step accepted in cycle i is applied in i + 3
INC_DELAY = 3         # inc(k) comes from the configuration and word of k - 3
RECORD_DELAY = 2      # an edge in cycle c gives a record in c + 2


def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def tod_value(sec, ns, frac):
    """ToD in 2^-32 ns; an ns field of 10^9 or more carries into the seconds."""
    return (sec * SECOND + ns * FRAC_ONE + frac) % TOD_MOD


def tod_fields(tod):
    sec, rest = divmod(tod % TOD_MOD, SECOND)
    ns, frac = divmod(rest, FRAC_ONE)
    return sec, ns, frac


def tod_ns(tod):
    """Exact ns since the epoch of the timescale."""
    return Fraction(tod, FRAC_ONE)


def effective_increment(nominal, freq_word, freq_max):
    limit = min(freq_max, FREQ_LIMIT)
    freq = max(-limit, min(limit, signed(freq_word, 32)))
    return max(0, min(INC_MAX, nominal + freq))


def stamp_of(tod, correction):
    """ToD less a signed 24.16 correction, truncated to 16 fraction bits."""
    sec, ns, frac = tod_fields(tod)
    total = sec * TS_SECOND + ns * TS_ONE + (frac >> 16) - signed(correction, 40)
    stamp_sec, rest = divmod(total, TS_SECOND)
    stamp_ns, stamp_frac = divmod(rest, TS_ONE)
    return stamp_sec % SEC_MOD, stamp_ns, stamp_frac


# =============================================================================
# Inputs and outputs of one cycle
# =============================================================================

@dataclass
class ClockCfg:
    nominal_inc: int = NOMINAL_INC_RESET
    freq_max: int = FREQ_LIMIT
    pps_width: int = 48_000
    servo_enable: int = 0


@dataclass
class PeroutCfg:
    start_sec: int = 0
    start_ns: int = 0
    period_ns: int = 0
    num: int = 0
    den: int = 0
    width: int = 0


@dataclass
class ExtCfg:
    enable: int = 0
    correction: list = field(default_factory=lambda: [0, 0])


@dataclass
class Inputs:
    cfg: ClockCfg = field(default_factory=ClockCfg)
    perout_cfg: PeroutCfg = field(default_factory=PeroutCfg)
    ext_cfg: ExtCfg = field(default_factory=ExtCfg)
    sw_cmd: tuple = None        # (cmd, sec, ns, frac, freq)
    servo_step: tuple = None    # (sec, ns, frac, epoch)
    servo_freq: tuple = None    # (word, epoch)
    arm: bool = False
    disarm: bool = False
    ext_level: tuple = (0, 0)


@dataclass
class Record:
    index: int
    seq_id: int
    sec: int
    ns: int
    frac: int


@dataclass
class Outputs:
    tod: int
    epoch: int
    tod_next: int
    epoch_next: int
    sys: int
    freq: int
    pps: int
    perout: int
    armed: int
    step: int
    events: tuple               # applied, stale, overridden, fired, disarmed
    snapshot: tuple = None      # (tod, sys) in the cycle it is valid
    records: list = field(default_factory=list)


# =============================================================================
# Reference
# =============================================================================

class ClockRef:
    """Expected outputs of every cycle, from the clock's definition.

    Cycle 0 is the first cycle with reset released. outputs() gives the
    outputs of the current cycle, which depend on earlier inputs only, and
    apply() takes the inputs of the current cycle and moves to the next.
    """

    def __init__(self):
        self.reset()

    def reset(self):
        self.cycle = 0
        self.tod = 0
        self.epoch = 0
        self.sys = 0
        self.inc = {0: NOMINAL_INC_RESET, 1: NOMINAL_INC_RESET, 2: NOMINAL_INC_RESET}
        self.jumps = {}
        self.jump_accepts = set()
        self.accepted_epoch = 0
        self.freq = 0
        self.pps_left = 0
        self.step = 0
        self.events = (0, 0, 0, 0, 0)
        self.snapshot_request = False
        self.snapshot = {}
        # Periodic output
        self.armed = False
        self.arming = False
        self.target = Fraction(0)
        self.period = Fraction(0)
        self.width = 0
        self.pulse_left = 0
        # External events
        self.levels = [1, 1]
        self.counts = [0, 0]
        self.records = {}

    # -------------------------------------------------------------------------
    # Time
    # -------------------------------------------------------------------------

    def tod_after(self):
        """ToD and epoch of the next cycle."""
        jump = self.jumps.get(self.cycle)
        increment = self.inc[self.cycle]
        if jump is None:
            return (self.tod + increment) % TOD_MOD, self.epoch
        is_set, value, epoch = jump
        if is_set:
            return value, epoch
        return (self.tod + increment + value) % TOD_MOD, epoch

    def outputs(self):
        tod_next, epoch_next = self.tod_after()
        return Outputs(tod=self.tod, epoch=self.epoch, tod_next=tod_next, epoch_next=epoch_next,
                       sys=self.sys, freq=self.freq, pps=int(self.pps_left > 0),
                       perout=int(self.pulse_left > 0), armed=int(self.armed), step=self.step,
                       events=self.events, snapshot=self.snapshot.get(self.cycle),
                       records=self.records.get(self.cycle, []))

    # -------------------------------------------------------------------------
    # Inputs of this cycle
    # -------------------------------------------------------------------------

    def apply(self, inputs):
        k = self.cycle
        cfg = inputs.cfg
        tod_next, epoch_next = self.tod_after()

        # Commands and servo results
        sw_jump = sw_freq = sw_snapshot = False
        if inputs.sw_cmd is not None:
            cmd = inputs.sw_cmd[0]
            sw_jump = cmd in (CMD_SET, CMD_STEP)
            sw_freq = cmd == CMD_FREQ
            sw_snapshot = cmd == CMD_SNAPSHOT
        step_current = (inputs.servo_step is not None and cfg.servo_enable
                        and inputs.servo_step[3] == self.accepted_epoch)
        freq_current = (inputs.servo_freq is not None and cfg.servo_enable
                        and inputs.servo_freq[1] == self.accepted_epoch)
        step_take = step_current and not sw_jump
        step_overridden = step_current and sw_jump
        step_stale = inputs.servo_step is not None and not step_current
        freq_take = freq_current and not sw_freq
        freq_stale = inputs.servo_freq is not None and not freq_take

        jump = sw_jump or step_take
        if jump:
            self.accepted_epoch = (self.accepted_epoch + 1) % EPOCH_MOD
            self.jump_accepts.add(k)
            if sw_jump:
                cmd, sec, ns, frac, _ = inputs.sw_cmd
                value = (cmd == CMD_SET, tod_value(sec, ns, frac), self.accepted_epoch)
            else:
                sec, ns, frac, _ = inputs.servo_step
                value = (False, tod_value(signed(sec, 48), ns, frac), self.accepted_epoch)
            self.jumps[k + JUMP_APPLY] = value

        self.inc[k + INC_DELAY] = effective_increment(cfg.nominal_inc, self.freq, cfg.freq_max)
        new_freq = self.freq
        if sw_freq:
            new_freq = inputs.sw_cmd[4] & 0xFFFF_FFFF
        elif freq_take:
            new_freq = inputs.servo_freq[0] & 0xFFFF_FFFF

        # Snapshot of the cycle after the command
        if self.snapshot_request:
            self.snapshot[k + 1] = (self.tod, self.sys)
        self.snapshot_request = sw_snapshot

        # Periodic output: the compare of this cycle looks at the next ToD
        hold = (k - 1) in self.jump_accepts or (k - 2) in self.jump_accepts
        fire = self.armed and not hold and tod_ns(tod_next) >= self.target
        disarmed = jump and not inputs.arm and (self.armed or self.arming)
        old_width = self.width
        if inputs.arm:
            pc = inputs.perout_cfg
            self.armed, self.arming = False, True
            self.target = Fraction(pc.start_sec * NS_PER_SEC + pc.start_ns)
            self.period = Fraction(pc.period_ns)
            if pc.num < pc.den:
                self.period += Fraction(pc.num, pc.den)
            self.width = pc.width
        elif inputs.disarm or jump:
            self.armed = self.arming = False
        elif self.arming:
            self.armed, self.arming = True, False
        elif fire:
            self.target += self.period
        if fire:
            self.pulse_left = old_width
        else:
            self.pulse_left = max(0, self.pulse_left - 1)

        # External events, stamped with the ToD of this cycle
        records = []
        for index in range(2):
            level = inputs.ext_level[index]
            if level and not self.levels[index] and (inputs.ext_cfg.enable >> index) & 1:
                sec, ns, frac = stamp_of(self.tod, inputs.ext_cfg.correction[index])
                records.append(Record(index, self.counts[index], sec, ns, frac))
                self.counts[index] = (self.counts[index] + 1) % SEQ_MOD
            self.levels[index] = level
        if records:
            self.records[k + RECORD_DELAY] = records

        # PPS when the increment carries the ToD, after any step, into a new second
        jump = self.jumps.get(k)
        applied = jump is not None
        if jump is None:
            base = self.tod
        elif jump[0]:
            base = None
        else:
            base = (self.tod + jump[1]) % TOD_MOD
        opens_second = base is not None and tod_fields(tod_next)[0] != tod_fields(base)[0]
        if opens_second:
            self.pps_left = cfg.pps_width
        else:
            self.pps_left = max(0, self.pps_left - 1)

        # Next cycle
        self.events = (int(step_take), int(step_stale or freq_stale), int(step_overridden),
                       int(fire), int(disarmed))
        self.step = int(applied)
        self.sys = (self.sys + self.inc[k]) % SYS_MOD
        self.tod, self.epoch = tod_next, epoch_next
        self.freq = new_freq
        self.jumps.pop(k, None)
        self.inc.pop(k, None)
        self.jump_accepts.discard(k - 2)
        self.snapshot.pop(k, None)
        self.records.pop(k, None)
        self.cycle = k + 1

    def with_sys(self, value):
        """The system time counter is written by the testbench in this cycle."""
        self.sys = value % SYS_MOD
