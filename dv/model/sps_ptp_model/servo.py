# =============================================================================
# servo.py : delay filter, PI controller and lock states, bit exact
# =============================================================================

from collections import deque
from dataclasses import dataclass

from .match import CF_W, COUNTER_MAX, EPOCH_W, NS_PER_SEC, NS_W, SAMPLE_SYNC, SEC_W, signed, wrap

FREQ_W = 32
FREQ_MAX_LIMIT = 1 << 24
SYS_OUT_W = 64
HOLDOVER_UNIT_SHIFT = 26
RUN_LIMIT = 8
LOCK_RUN_MAX = 255

# ptp_servo_state_e
DISABLED = 0
UNLOCKED = 1
LOCKING = 2
LOCKED = 3
HOLDOVER = 4

STATE_NAMES = {DISABLED: "DISABLED", UNLOCKED: "UNLOCKED", LOCKING: "LOCKING",
               LOCKED: "LOCKED", HOLDOVER: "HOLDOVER"}

SERVO_EVENTS = ("sample_taken", "sample_replaced", "sample_stale", "delay_outlier",
                "delay_negative", "far_sample", "step", "state_change", "unlock")

# Register reset values
KP_RESET = 25_655
KI_RESET = 10_995
GAIN_SHIFT_RESET = 24
FILTER_SHIFT_RESET = 2
STEP_THRESHOLD_RESET = 20_000
LOCK_THRESHOLD_RESET = 100
UNLOCK_THRESHOLD_RESET = 1_000
OUTLIER_THRESHOLD_RESET = 1_000
LOCK_COUNT_RESET = 16
HOLDOVER_TIMEOUT_RESET = 1_953_125
INITIAL_DELAY_RESET = 0


# =============================================================================
# Configuration and results
# =============================================================================

@dataclass
class ServoConfig:
    """Servo registers (ptp_servo_cfg_t); the defaults are the register reset values.

    Thresholds and initial_delay are whole ns, holdover_timeout is in units of 1,024 ns,
    freq_max is the FREQ_MAX register (the clamp is min(freq_max, 2^24)). enable is set
    through Servo.set_enable so that its edges act.
    """

    step_in_lock: bool = False
    kp: int = KP_RESET
    ki: int = KI_RESET
    gain_shift: int = GAIN_SHIFT_RESET
    filter_shift: int = FILTER_SHIFT_RESET
    step_threshold: int = STEP_THRESHOLD_RESET
    lock_threshold: int = LOCK_THRESHOLD_RESET
    unlock_threshold: int = UNLOCK_THRESHOLD_RESET
    outlier_threshold: int = OUTLIER_THRESHOLD_RESET
    lock_count: int = LOCK_COUNT_RESET
    holdover_timeout: int = HOLDOVER_TIMEOUT_RESET
    initial_delay: int = INITIAL_DELAY_RESET
    freq_max: int = FREQ_MAX_LIMIT

    @property
    def clamp(self):
        return min(self.freq_max, FREQ_MAX_LIMIT)


@dataclass(frozen=True)
class Step:
    """Servo step (ptp_step_t): signed seconds, ns in [0, 10^9), 32-bit fraction, epoch."""

    sec: int
    ns: int
    frac: int
    epoch: int

    def fields(self):
        return {"sec": wrap(self.sec, SEC_W), "ns": wrap(self.ns, NS_W), "frac": self.frac,
                "epoch": self.epoch}

    @property
    def units(self):
        """Value of the step in 2^-32 ns."""
        return ((self.sec * NS_PER_SEC + self.ns) << 32) + self.frac


@dataclass(frozen=True)
class FreqUpdate:
    """Frequency update (ptp_freq_t): signed 32-bit word in 2^-32 ns per cycle, epoch."""

    word: int
    epoch: int

    def fields(self):
        return {"word": wrap(self.word, FREQ_W), "epoch": self.epoch}


def beyond(value, threshold):
    return abs(value) > (threshold << 16)


def saturate(value, limit):
    return max(-limit, min(limit, value))


def step_for_offset(offset, epoch):
    """Step by -offset (offset in 2^-16 ns)."""
    value = -offset
    sec, ns = divmod(value >> 16, NS_PER_SEC)
    return Step(sec, ns, (value & 0xFFFF) << 16, epoch)


def step_for_far(far_sec, far_ns, epoch):
    """Step by -(far_sec, far_ns) of a far sync sample."""
    far_sec = signed(far_sec, SEC_W)
    if far_ns == 0:
        return Step(-far_sec, 0, 0, epoch)
    return Step(-far_sec - 1, NS_PER_SEC - far_ns, 0, epoch)


# =============================================================================
# Servo
# =============================================================================

@dataclass
class Transition:
    before: int
    after: int


class Servo:
    """Servo (sps_ptp_servo), one call per sample.

    receive(sample, epoch) places a matcher Sample in the waiting slot. take(sys_time,
    epoch) takes and processes it, with the 48.16 system time and the clock epoch of the
    cycle of the take, and returns its results: a list holding at most one Step or one
    FreqUpdate. process() does both at once. poll(sys_time, epoch) applies the holdover
    rule and returns the holdover FreqUpdate when it fires; holdover_due() gives the
    system time at which it will. clear(), set_enable() and set_epoch() act as the clear
    pulse, the enable bit and an epoch change; set_epoch() returns the f = i update that
    HOLDOVER sends again on an epoch change.

    The state is public: state, filter, loaded, reject_run, integral, freq_word, lock_run,
    beyond_run, last_sync_time, and the status offset and delay (D of the last sync
    sample). events holds the names (SERVO_EVENTS) pulsed by the last call, counters
    their saturating counts, sticky the sticky bits (state_change, step, unlock) and
    transitions every state change in order.
    """

    def __init__(self, config=None):
        self.config = config or ServoConfig()
        self.state = DISABLED
        self.filter = 0
        self.loaded = False
        self.reject_run = 0
        self.integral = 0
        self.freq_word = 0
        self.lock_run = 0
        self.beyond_run = 0
        self.last_sync_time = 0
        self.offset = 0
        self.delay = 0
        self.waiting = None
        self.previous_epoch = 0
        self.counters = {name: 0 for name in SERVO_EVENTS}
        self.events = frozenset()
        self.sticky = set()
        self.transitions = []
        self._events = set()

    @property
    def state_name(self):
        return STATE_NAMES[self.state]

    # =========================================================================
    # Event bookkeeping
    # =========================================================================

    def _begin(self):
        self._events = set()

    def _end(self):
        self.events = frozenset(self._events)
        for name in self._events:
            self.counters[name] = min(self.counters[name] + 1, COUNTER_MAX)

    def _goto(self, state):
        if state != self.state:
            self.transitions.append(Transition(self.state, state))
            self.state = state
            self._events.add("state_change")
            self.sticky.add("state_change")

    def _unlock(self):
        self._goto(UNLOCKED)
        self._events.add("unlock")
        self.sticky.add("unlock")

    def _step(self, step):
        self._events.add("step")
        self.sticky.add("step")
        return [step]

    def _epoch(self, epoch):
        epoch = wrap(epoch, EPOCH_W)
        if epoch != self.previous_epoch and self.waiting is not None:
            self.waiting = None
            self._events.add("sample_stale")
        self.previous_epoch = epoch
        return epoch

    # =========================================================================
    # Control
    # =========================================================================

    def set_epoch(self, epoch):
        """Epoch change; in HOLDOVER it returns the FreqUpdate f = i sent again, else None."""
        self._begin()
        changed = wrap(epoch, EPOCH_W) != self.previous_epoch
        epoch = self._epoch(epoch)
        self._end()
        if changed and self.state == HOLDOVER:
            return FreqUpdate(self.integral, epoch)
        return None

    def clear(self):
        self.apply_changes(clear=True)

    def set_enable(self, enable, clock_freq=0):
        """Enable level; clock_freq is the clock's frequency word, loaded into the integral
        when the level rises. A 1 while enabled changes nothing."""
        if enable:
            self.apply_changes(enable=self.state == DISABLED, clock_freq=clock_freq)
        else:
            self.apply_changes(disable=self.state != DISABLED)

    def apply_changes(self, disable=False, enable=False, clear=False, clock_freq=0, clamp=None):
        """Disable, enable and clear of one cycle in that order, one pulse per event.

        clamp is the limit of the integral at the enable, min(FREQ_MAX, 2^24) of the cycle
        before; the configuration's own by default.
        """
        self._begin()
        if disable and self.state != DISABLED:
            self._goto(DISABLED)
            self.waiting = None
        if enable and self.state == DISABLED:
            self._goto(UNLOCKED)
            self.loaded = False
            self.reject_run = 0
            limit = self.config.clamp if clamp is None else clamp
            self.integral = saturate(signed(clock_freq, FREQ_W), limit)
            self.lock_run = 0
            self.beyond_run = 0
        if clear:
            self.loaded = False
            self.reject_run = 0
            self.waiting = None
            self.lock_run = 0
            self.beyond_run = 0
            if self.state != DISABLED:
                self._goto(UNLOCKED)
        self._end()

    # =========================================================================
    # Samples
    # =========================================================================

    def receive(self, sample, epoch):
        self._begin()
        self._epoch(epoch)
        if self.state != DISABLED:
            if self.waiting is not None:
                self._events.add("sample_replaced")
            self.waiting = sample
        self._end()

    def take(self, sys_time, epoch):
        """Take the waiting sample; returns its results ([] if none), or None if nothing waits.

        A sample of another epoch is dropped (sample_stale) and not counted as taken.
        """
        self._begin()
        epoch = self._epoch(epoch)
        sample = self.waiting
        if sample is None or self.state == DISABLED:
            self._end()
            return None

        self.waiting = None
        if wrap(sample.epoch, EPOCH_W) != epoch:
            self._events.add("sample_stale")
            self._end()
            return []

        self._events.add("sample_taken")
        if sample.kind == SAMPLE_SYNC:
            results = self._sync(sample, wrap(sys_time, SYS_OUT_W))
        else:
            results = self._delay(sample)
        self._end()
        return results

    def process(self, sample, sys_time, epoch):
        """receive() and take() in one; events and counters cover both."""
        self.receive(sample, epoch)
        received = self.events
        results = self.take(sys_time, epoch)
        self.events = received | self.events
        return results

    # =========================================================================
    # Delay sample
    # =========================================================================

    def _delay(self, sample):
        config = self.config
        if sample.far:
            self._events.add("far_sample")
            return []

        delay = signed(sample.value, CF_W)
        if delay < 0:
            if self.state == LOCKED:
                self._events.add("delay_negative")
                return []
            delay = 0

        if not self.loaded:
            self.filter = delay
            self.loaded = True
            self.reject_run = 0
        elif delay - self.filter > (config.outlier_threshold << 16):
            self._events.add("delay_outlier")
            self.reject_run += 1
            if self.reject_run >= RUN_LIMIT:
                self.loaded = False
                self.reject_run = 0
        else:
            self.filter += (delay - self.filter) >> config.filter_shift
            self.reject_run = 0
        return []

    # =========================================================================
    # Sync sample
    # =========================================================================

    def _sync(self, sample, sys_time):
        config = self.config
        epoch = wrap(sample.epoch, EPOCH_W)
        self.last_sync_time = sys_time
        if self.state == HOLDOVER:
            self._goto(LOCKING)

        # Far sample
        if sample.far:
            self._events.add("far_sample")
            if self.state in (LOCKING, LOCKED):
                self._unlock()
            self.lock_run = 0
            self.beyond_run = 0
            return self._step(step_for_far(sample.far_sec, sample.far_ns, epoch))

        # Offset
        delay = self.filter if self.loaded else config.initial_delay << 16
        offset = signed(signed(sample.value, CF_W) - delay, CF_W)
        self.offset = offset
        self.delay = delay
        beyond_step = beyond(offset, config.step_threshold)

        # Run of offsets beyond the step threshold
        if self.state in (LOCKING, LOCKED) and beyond_step:
            self.beyond_run += 1
            if self.beyond_run >= RUN_LIMIT:
                self._unlock()
                self.beyond_run = 0
                self.lock_run = 0
        elif not beyond_step:
            self.beyond_run = 0

        # UNLOCKED
        if self.state == UNLOCKED:
            if beyond_step:
                return self._step(step_for_offset(offset, epoch))
            if not self.loaded:
                return self._pi(offset, epoch)
            self._goto(LOCKING)
            self.lock_run = 0
            if beyond(offset, config.lock_threshold):
                return self._step(step_for_offset(offset, epoch))
            results = self._pi(offset, epoch)
            self._lock_accounting(offset)
            return results

        # LOCKING or LOCKED
        if config.step_in_lock and beyond_step:
            self.lock_run = 0
            return self._step(step_for_offset(offset, epoch))
        results = self._pi(offset, epoch)
        self._lock_accounting(offset)
        return results

    def _pi(self, offset, epoch):
        config = self.config
        proportional = (config.kp * offset) >> config.gain_shift
        integral_step = (config.ki * offset) >> config.gain_shift
        self.integral = saturate(self.integral - integral_step, config.clamp)
        self.freq_word = saturate(self.integral - proportional, config.clamp)
        return [FreqUpdate(self.freq_word, epoch)]

    def _lock_accounting(self, offset):
        config = self.config
        if self.state == LOCKING:
            if beyond(offset, config.lock_threshold):
                self.lock_run = 0
            else:
                self.lock_run = min(self.lock_run + 1, LOCK_RUN_MAX)
            if self.lock_run >= config.lock_count:
                self._goto(LOCKED)
        elif self.state == LOCKED and beyond(offset, config.unlock_threshold):
            self._goto(LOCKING)
            self.lock_run = 0

    # =========================================================================
    # Holdover
    # =========================================================================

    def holdover_due(self):
        """48.16 system time (mod 2^64) at which holdover starts, or None if it cannot."""
        if self.state not in (LOCKING, LOCKED):
            return None
        return wrap(self.last_sync_time + (self.config.holdover_timeout << HOLDOVER_UNIT_SHIFT),
                    SYS_OUT_W)

    def poll(self, sys_time, epoch):
        """Holdover check; the FreqUpdate if it fires.

        sys_time is the system time that the check compares (that of three cycles before
        the checking cycle in the RTL), and epoch the epoch of the cycle in which the
        clock receives the update.
        """
        self._begin()
        epoch = self._epoch(epoch)
        update = None
        if self.state in (LOCKING, LOCKED):
            elapsed = wrap(sys_time - self.last_sync_time, SYS_OUT_W)
            if elapsed >= self.config.holdover_timeout << HOLDOVER_UNIT_SHIFT:
                self._goto(HOLDOVER)
                self.freq_word = self.integral
                update = FreqUpdate(self.integral, epoch)
        self._end()
        return update


# =============================================================================
# Servo with its cycle timing
# =============================================================================

STEP_AFTER_TAKE = 5
FREQ_AFTER_TAKE = 11
TAKE_INTERVAL = 64
HOLDOVER_LAG = 3


@dataclass
class Pending:
    """A result on its way to the clock; take is None for a holdover update."""

    due: int
    result: object
    take: int = None


class ServoCycles:
    """Servo (sps_ptp_servo) cycle by cycle, one call of cycle() for every cycle.

    A sample is processed in its take cycle t and stays in processing in t + 1 .. t + 11.
    Its step reaches the clock in t + 5 and its frequency update in t + 11. The inputs of
    cycle() are those the servo sees in that cycle: the ENABLE level, the clear, the
    epoch, sys_time_o, the clock's frequency word and the sample leaving the matcher.
    config is read at the take, so writes with a command cycle up to t are made before
    the call for t.

    presented lists every result in the cycle it reached the clock, withheld the results
    of samples whose processing saw ENABLE clear, and counters the servo events, one per
    name and cycle. A step event is raised in the cycle the step reaches the clock, so a
    withheld step is not counted.
    """

    def __init__(self, config=None):
        self.servo = Servo(config)
        self.enabled = False
        self.last_take = None
        self.clear_held = False
        self.fall_held = False
        self.sys_history = deque([0] * HOLDOVER_LAG, maxlen=HOLDOVER_LAG)
        self.previous_clamp = self.servo.config.clamp
        self.pending = []
        self.presented = []
        self.withheld = []
        self.refreshes = 0
        self.counters = {name: 0 for name in SERVO_EVENTS}
        self.events = frozenset()

    @property
    def config(self):
        return self.servo.config

    def busy(self, cycle):
        return self.last_take is not None and 0 < cycle - self.last_take <= FREQ_AFTER_TAKE

    def cycle(self, cycle, enable, epoch, sys_time, clock_freq=0, clear=False, sample=None):
        """One cycle; returns the results presented to the clock in it."""
        servo = self.servo
        epoch = wrap(epoch, EPOCH_W)
        events = set()
        busy = self.busy(cycle)
        state_before = servo.state

        # Results withheld once ENABLE is seen clear before they are due
        if not enable:
            for entry in [entry for entry in self.pending if entry.take is not None and entry.due > cycle]:
                self.pending.remove(entry)
                self.withheld.append(entry)

        # Results reaching the clock
        presented = []
        for entry in [entry for entry in self.pending if entry.due == cycle]:
            self.pending.remove(entry)
            result = entry.result
            if entry.take is None:
                result = FreqUpdate(result.word, epoch)
            elif isinstance(result, Step):
                events.add("step")
            presented.append(result)
            self.presented.append((cycle, result))

        # Clear, enable and disable, held back while a sample is in processing
        fall = self.enabled and not enable
        rise = enable and not self.enabled
        self.enabled = enable
        if clear or not enable:
            servo.waiting = None
        applied = False
        if busy:
            self.clear_held |= clear
            self.fall_held |= fall
        else:
            disable = self.fall_held or (not enable and servo.state != DISABLED)
            raise_enable = enable and (rise or disable or servo.state == DISABLED)
            clear = clear or self.clear_held
            if disable or raise_enable or clear:
                servo.apply_changes(disable=disable, enable=raise_enable, clear=clear,
                                    clock_freq=clock_freq, clamp=self.previous_clamp)
                events |= servo.events
                applied = True
            self.clear_held = False
            self.fall_held = False

        # Epoch change drops the waiting sample
        epoch_change = epoch != servo.previous_epoch
        servo.set_epoch(epoch)
        events |= servo.events

        if not busy:
            # f = i again after a SET or STEP, which may have dropped the last update
            if epoch_change and state_before == HOLDOVER and servo.state == HOLDOVER:
                self.pending.append(Pending(cycle + 1, FreqUpdate(servo.integral, 0)))
                self.refreshes += 1

            # Holdover check on the system time of three cycles before
            update = servo.poll(self.sys_history[0], epoch)
            events |= servo.events
            if update is not None:
                self.pending.append(Pending(cycle + 1, update))

        # Take
        spaced = self.last_take is None or cycle - self.last_take >= TAKE_INTERVAL
        if (servo.waiting is not None and not busy and not applied and spaced and enable
                and servo.state != DISABLED):
            stale = wrap(servo.waiting.epoch, EPOCH_W) != epoch
            results = servo.take(sys_time, epoch)
            events |= servo.events - {"step"}
            if not stale:
                self.last_take = cycle
                for result in results:
                    due = STEP_AFTER_TAKE if isinstance(result, Step) else FREQ_AFTER_TAKE
                    self.pending.append(Pending(cycle + due, result, cycle))

        # Arrival, taken from the next cycle on
        if sample is not None and enable:
            servo.receive(sample, epoch)
            events |= servo.events

        self.sys_history.append(wrap(sys_time, SYS_OUT_W))
        self.previous_clamp = self.config.clamp
        self.events = frozenset(events)
        for name in events:
            self.counters[name] = min(self.counters[name] + 1, COUNTER_MAX)
        return presented
