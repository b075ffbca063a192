# =============================================================================
# servo_env.py : servo bench on the model plant, matcher and servo
# =============================================================================

import re
import sys
from collections import deque
from dataclasses import dataclass, field
from fractions import Fraction
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import ReadOnly, RisingEdge, Timer

ROOT = Path(__file__).resolve().parents[3]
MODEL_DIR = ROOT / "dv" / "model"
if str(MODEL_DIR) not in sys.path:
    sys.path.insert(0, str(MODEL_DIR))

from sps_ptp_model import match as m  # noqa: E402
from sps_ptp_model import servo as s  # noqa: E402
from sps_ptp_model.plant import Grandmaster, Plant, Tod, delay_req  # noqa: E402

NS = 1 << 16
SECOND = 1_000_000_000
CLOCK_NS = 2

# Servo schedule after a take (rtl/ptp/sps_ptp_servo.sv)
STEP_AFTER_TAKE = 5
FREQ_AFTER_TAKE = 11
TAKE_GAP = 64
HOLD_LAG = 3
MATCH_LATENCY = 9

# Exchange of one Sync interval
INTERVAL_NS = 62_500_000
DELAY_REQ_NS = 30_000_000
FOLLOW_UP_NS = 20_000
RESPONSE_NS = 20_000
MASTER_START = 1_700_000_000 * SECOND

# Designs whose clock runs; a test may restart its bench
CLOCKED = set()

PARENT = m.port_identity(0x0011_22FF_FE33_4455, 1)
OTHER_PARENT = m.port_identity(0x0066_77FF_FE88_99AA, 3)
OWN = m.port_identity(0x00AA_BBFF_FECC_DDEE, 2)


# =============================================================================
# Packed structures, most significant field first
# =============================================================================

CFG_FIELDS = (("enable", 1), ("step_in_lock", 1), ("kp", 16), ("ki", 16), ("gain_shift", 6),
              ("filter_shift", 3), ("step_threshold", 32), ("lock_threshold", 32),
              ("unlock_threshold", 32), ("outlier_threshold", 32), ("lock_count", 8),
              ("holdover_timeout", 32), ("initial_delay", 32), ("freq_max", 25))
SAMPLE_FIELDS = (("kind", 1), ("far", 1), ("value", 64), ("far_sec", 48), ("far_ns", 30),
                 ("epoch", 4))
STEP_FIELDS = (("sec", 48), ("ns", 30), ("frac", 32), ("epoch", 4))
FREQ_FIELDS = (("word", 32), ("epoch", 4))
EVENT_NAMES = s.SERVO_EVENTS


def pack(layout, values):
    word = 0
    for name, width in layout:
        word = (word << width) | (int(values.get(name) or 0) & ((1 << width) - 1))
    return word


def unpack(layout, word):
    values = {}
    for name, width in reversed(layout):
        values[name] = word & ((1 << width) - 1)
        word >>= width
    return values


def sample_word(sample):
    return pack(SAMPLE_FIELDS, {"kind": sample.kind, "far": int(sample.far), "value": sample.value,
                                "far_sec": sample.far_sec, "far_ns": sample.far_ns,
                                "epoch": sample.epoch})


# =============================================================================
# Register reset values, read from the register package
# =============================================================================

def register_defaults():
    text = (ROOT / "rtl" / "ptp" / "sps_ptp_reg_pkg.sv").read_text()

    def value(name):
        found = re.search(rf"{name}\s*=\s*32'd([\d_]+);", text)
        return int(found.group(1).replace("_", ""))

    shift = re.search(r"SERVO_SHIFT_RESET\s*=\s*\{21'd0, 3'd(\d+), 2'd0, 6'd(\d+)\};", text)
    return dict(kp=value("SERVO_KP_RESET"), ki=value("SERVO_KI_RESET"),
                gain_shift=int(shift.group(2)), filter_shift=int(shift.group(1)),
                step_threshold=value("STEP_THRESHOLD_RESET"),
                lock_threshold=value("LOCK_THRESHOLD_RESET"),
                unlock_threshold=value("UNLOCK_THRESHOLD_RESET"),
                outlier_threshold=value("OUTLIER_THRESHOLD_RESET"),
                lock_count=value("LOCK_COUNT_RESET"),
                holdover_timeout=value("HOLDOVER_TIMEOUT_RESET"), initial_delay=0,
                freq_max=1 << 24, step_in_lock=False)


def default_config(**changes):
    values = register_defaults()
    values.update(changes)
    return s.ServoConfig(**values)


# =============================================================================
# Bench
# =============================================================================

@dataclass
class Expected:
    cycle: int
    kind: str
    result: object
    holdover: bool = False


@dataclass
class Record:
    index: int
    cycle: int
    state: int
    offset: int
    error: Fraction
    far: bool
    steps: int


class ServoBench:
    """sps_ptp_servo on the model plant, every output against the model servo.

    One RTL cycle is one plant cycle. Between exchanges the bench jumps the plant
    cycle ahead without clocking the design, so a Sync interval costs tens of
    clocks. The model servo follows the timing rules of the servo's exact
    definition (take, processing, held-back clear and enable), so that takes,
    results, status and counts are compared in every cycle.
    """

    def __init__(self, dut, config=None, ppm=0, offset_ns=0, path_ns=1_000, two_step=False,
                 delay_req_ns=DELAY_REQ_NS, sys_time=123 << 40):
        self.dut = dut
        self.config = config or default_config()
        self.enable = True
        self.model = s.Servo(s.ServoConfig(**vars(self.config)))
        self.plant = Plant(ppm=ppm, tod=Tod.of_ns(MASTER_START + offset_ns), sys_time=sys_time)
        self.master = Grandmaster(offset=MASTER_START, port=PARENT)
        self.matcher = m.Matcher(m.MatchConfig(domain=0, parent_port=PARENT, own_port=OWN))
        self.path = Fraction(path_ns)
        self.two_step = two_step
        self.delay_req_ns = delay_req_ns
        self.master_time = MASTER_START + SECOND
        self.sequence = 0

        self.cycle = 0
        self.clocks = 0
        self.sys_driven = deque([0] * (HOLD_LAG + 1), maxlen=HOLD_LAG + 1)
        self.last_take = None
        self.last_epoch = 0
        self.refreshes = 0
        self.withheld = 0
        self.clear_pending = False
        self.disable_pending = False
        self.expected = deque()
        self.deliveries = []
        self.counts = {name: 0 for name in EVENT_NAMES}
        self.model_counts = {name: 0 for name in EVENT_NAMES}
        self.steps_applied = 0
        self.records = []
        self.results_seen = 0

    # =========================================================================
    # Start
    # =========================================================================

    async def start(self):
        dut = self.dut
        dut.rst_ni.set(Immediate(0))
        if id(dut) not in CLOCKED:
            dut.clk_i.set(Immediate(0))
        dut.sample_valid_i.set(Immediate(0))
        dut.clear_i.set(Immediate(0))
        dut.cfg_i.set(Immediate(self.cfg_word(enable=False)))
        dut.epoch_i.set(Immediate(0))
        dut.sys_time_i.set(Immediate(0))
        dut.freq_i.set(Immediate(0))
        dut.sample_i.set(Immediate(0))
        await Timer(1, unit="ns")
        if id(dut) not in CLOCKED:
            CLOCKED.add(id(dut))
            cocotb.start_soon(Clock(dut.clk_i, CLOCK_NS, unit="ns").start())
        for _ in range(4):
            await ReadOnly()
            self._check_quiet("in reset")
            await RisingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        await ReadOnly()
        self._check_quiet("in the cycle of release")
        await RisingEdge(dut.clk_i)

    def cfg_word(self, enable=None):
        values = vars(self.config).copy()
        values["enable"] = int(self.enable if enable is None else enable)
        values["step_in_lock"] = int(values["step_in_lock"])
        return pack(CFG_FIELDS, values)

    def busy(self):
        return self.last_take is not None and 0 < self.clocks - self.last_take <= FREQ_AFTER_TAKE

    def idle(self):
        return not self.busy() and not self.expected and self.model.waiting is None

    # =========================================================================
    # One cycle
    # =========================================================================

    async def tick(self, sample=None, clear=False):
        dut = self.dut
        plant = self.plant
        cycle = self.cycle
        epoch = plant.epoch(cycle)
        sys_time = plant.sys_time(cycle)
        freq = plant.freq_word(cycle)

        dut.epoch_i.value = epoch
        dut.sys_time_i.value = sys_time
        dut.freq_i.value = freq & 0xFFFF_FFFF
        dut.clear_i.value = int(clear)
        dut.cfg_i.value = self.cfg_word()
        dut.sample_valid_i.value = int(sample is not None)
        if sample is not None:
            dut.sample_i.value = sample_word(sample)
        self.sys_driven.append(sys_time)

        # The status registers of this cycle show the model after the last one
        status = self.model_status() if not self.busy() else None
        self._model_cycle(sample, clear, epoch, sys_time, freq)

        await ReadOnly()
        self._check_outputs(status)
        await RisingEdge(dut.clk_i)
        self.cycle += 1
        self.clocks += 1

    def _model_cycle(self, sample, clear, epoch, sys_time, freq):
        model = self.model
        busy = self.busy()
        applied = False

        # Results of a sample whose processing sees ENABLE clear are withheld;
        # one due in this cycle is judged by the clock. The model counted its
        # step at the take, so a withheld step is taken back off the count.
        if not self.enable:
            withheld = [entry for entry in self.expected
                        if not entry.holdover and entry.cycle > self.clocks]
            self.expected = deque(entry for entry in self.expected
                                  if entry.holdover or entry.cycle <= self.clocks)
            self.model_counts["step"] -= sum(entry.kind == "step" for entry in withheld)
            self.withheld += len(withheld)

        # Clear and enable, held back while a sample is in processing
        if busy:
            if clear:
                self.clear_pending = True
                model.waiting = None
            if not self.enable:
                self.disable_pending = True
                model.waiting = None
        else:
            # A sample that arrived after the held-back changes stays waiting
            waiting = model.waiting if self.enable and not clear else None
            changes = set()
            if (not self.enable or self.disable_pending) and model.state != s.DISABLED:
                model.set_enable(False)
                changes |= model.events
                applied = True
            if self.enable and model.state == s.DISABLED:
                model.set_enable(True, freq)
                changes |= model.events
                applied = True
            if clear or self.clear_pending:
                model.clear()
                changes |= model.events
                applied = True
            if applied:
                model.waiting = waiting
            for name in changes:
                self.model_counts[name] += 1
            self.clear_pending = False
            self.disable_pending = False
        if not self.enable:
            model.waiting = None

        # Epoch change drops the waiting sample, and in HOLDOVER sends f = i again
        epoch_change = epoch != self.last_epoch
        self.last_epoch = epoch
        self._model_call(model.set_epoch, epoch)
        if epoch_change and not busy and model.state == s.HOLDOVER:
            self.expected.append(Expected(self.clocks + 1, "freq", s.FreqUpdate(model.integral, 0),
                                          holdover=True))
            self.refreshes += 1

        # Holdover on the system time of three cycles before
        if not busy and model.state in (s.LOCKING, s.LOCKED):
            update = self._model_call(model.poll, self.sys_driven[0], epoch)
            if update is not None:
                self.expected.append(Expected(self.clocks + 1, "freq", update, holdover=True))

        # Take
        gap = self.last_take is None or self.clocks - self.last_take >= TAKE_GAP
        if (model.waiting is not None and not busy and not applied and gap and self.enable
                and model.state != s.DISABLED):
            stale = model.waiting.epoch != epoch
            results = self._model_call(model.take, sys_time, epoch)
            if not stale:
                self.last_take = self.clocks
                for result in results or []:
                    if isinstance(result, s.Step):
                        due, kind = self.clocks + STEP_AFTER_TAKE, "step"
                    else:
                        due, kind = self.clocks + FREQ_AFTER_TAKE, "freq"
                    self.expected.append(Expected(due, kind, result))

        # Arrival
        if sample is not None and self.enable:
            self._model_call(model.receive, sample, epoch)

    def _model_call(self, method, *args):
        result = method(*args)
        for name in self.model.events:
            self.model_counts[name] += 1
        return result

    def _check_quiet(self, when):
        """No result before the model has taken a sample."""
        dut = self.dut
        got = dict(step=int(dut.step_valid_o.value), freq=int(dut.freq_valid_o.value),
                   pi_freq=int(dut.u_pi.freq_valid_o.value))
        assert not any(got.values()), f"{when}: results {got}, model none"

    def _check_outputs(self, status):
        dut = self.dut
        events = unpack(tuple((name, 1) for name in EVENT_NAMES), int(dut.events_o.value))
        for name, value in events.items():
            self.counts[name] += value

        due = [entry for entry in self.expected if entry.cycle == self.clocks]
        for entry in due:
            self.expected.remove(entry)
        late = [entry for entry in self.expected if entry.cycle < self.clocks]
        assert not late, f"cycle {self.cycle}: result not seen: {late}"

        step_valid = int(dut.step_valid_o.value)
        freq_valid = int(dut.freq_valid_o.value)
        want_step = [entry for entry in due if entry.kind == "step"]
        want_freq = [entry for entry in due if entry.kind == "freq"]
        assert step_valid == len(want_step), (
            f"cycle {self.cycle}: step_valid_o {step_valid}, model {want_step}")
        assert freq_valid == len(want_freq), (
            f"cycle {self.cycle}: freq_valid_o {freq_valid}, model {want_freq}")

        if step_valid:
            got = unpack(STEP_FIELDS, int(dut.step_o.value))
            want = want_step[0].result.fields()
            assert got == want, f"cycle {self.cycle}: step {got}, model {want}"
            step = s.Step(m.signed(got["sec"], 48), got["ns"], got["frac"], got["epoch"])
            before = self.plant.counters["servo_step_applied"]
            self.plant.servo_step(self.cycle, step)
            self.steps_applied += self.plant.counters["servo_step_applied"] - before
            self.results_seen += 1
        if freq_valid:
            got = unpack(FREQ_FIELDS, int(dut.freq_o.value))
            entry = want_freq[0]
            want = entry.result.fields()
            if entry.holdover:
                want["epoch"] = self.plant.epoch(self.cycle)
            assert got == want, f"cycle {self.cycle}: freq {got}, model {want}"
            self.plant.servo_freq(self.cycle, s.FreqUpdate(m.signed(got["word"], 32), got["epoch"]))
            self.results_seen += 1

        # The PI result of every take, whether or not the decision uses it
        pi_valid = int(dut.u_pi.freq_valid_o.value)
        want_pi = self.last_take is not None and self.clocks - self.last_take == FREQ_AFTER_TAKE - 1
        assert pi_valid == int(want_pi), (
            f"cycle {self.cycle}: PI frequency valid {pi_valid}, last take in clock {self.last_take}, "
            f"clock {self.clocks}")

        if status is not None:
            got = dict(state=int(dut.state_o.value), loaded=int(dut.filter_loaded_o.value),
                       offset=int(dut.offset_o.value), delay=int(dut.delay_o.value),
                       integral=int(dut.integral_o.value), freq_word=int(dut.freq_word_o.value))
            assert got == status, f"cycle {self.cycle}: status {got}, model {status}"

    def model_status(self):
        model = self.model
        return dict(state=model.state, loaded=int(model.loaded), offset=m.wrap(model.offset, 64),
                    delay=m.wrap(model.delay, 64), integral=m.wrap(model.integral, 32),
                    freq_word=m.wrap(model.freq_word, 32))

    def check_counts(self):
        assert self.counts == self.model_counts, (
            f"event counts {self.counts}, model {self.model_counts}")

    # =========================================================================
    # Time
    # =========================================================================

    async def settle(self, cycles=4):
        """Clock until no sample waits or is in processing and no result is due."""
        for _ in range(200):
            if self.idle():
                break
            await self.tick()
        else:
            raise AssertionError(f"cycle {self.cycle}: servo not idle after 200 cycles")
        for _ in range(cycles):
            await self.tick()

    async def advance_to(self, cycle):
        """Reach the plant cycle, jumping over idle stretches."""
        if cycle - self.cycle > 64:
            await self.settle()
        if cycle - self.cycle > HOLD_LAG + 2:
            self.cycle = cycle - (HOLD_LAG + 2)
        while self.cycle < cycle:
            await self.tick()

    async def deliver(self, sample):
        """Present a matcher sample in the current cycle."""
        self.deliveries.append((self.cycle, sample))
        await self.tick(sample=sample)

    async def clear(self):
        await self.tick(clear=True)

    async def set_enable(self, enable):
        self.enable = enable
        self.plant.set_servo_enable(max(self.cycle - 1, self.plant.segments[-1].start), enable)
        await self.tick()

    # =========================================================================
    # Closed loop
    # =========================================================================

    async def message(self, cycle, rx=None, tx=None):
        """A message of the slave port reaches the matcher in the cycle."""
        await self.advance_to(cycle)
        sample = self.matcher.cycle(self.plant.epoch(cycle), rx=rx, tx=tx)
        if sample is not None:
            await self.advance_to(cycle + MATCH_LATENCY)
            await self.deliver(sample)
        return sample

    async def sync(self):
        send = self.master_time
        self.master_time += INTERVAL_NS
        self.sequence = (self.sequence + 1) & 0xFFFF
        arrival = self.master.true_time(send) + self.path
        cycle = self.plant.cycle_at(arrival)
        await self.advance_to(cycle)
        sync, follow_up = self.master.sync(send, self.sequence, self.two_step,
                                           self.plant.stamp(cycle), self.plant.epoch(cycle))
        sample = await self.message(cycle, rx=sync)
        if follow_up is not None:
            sample = await self.message(self.plant.cycle_at(arrival + FOLLOW_UP_NS),
                                        rx=follow_up)
        await self.settle()
        self.records.append(Record(len(self.records), cycle, self.model.state, self.model.offset,
                                   self.plant.error(cycle, self.master),
                                   bool(sample is not None and sample.far), self.steps_applied))
        return cycle

    async def delay(self, sync_cycle):
        if self.delay_req_ns is None:
            return
        cycle = self.plant.cycle_at(self.plant.true_time(sync_cycle) + self.delay_req_ns)
        await self.advance_to(cycle)
        request = delay_req(self.plant.stamp(cycle), self.plant.epoch(cycle), self.sequence, OWN)
        await self.message(cycle, tx=request)
        arrival = self.plant.true_time(cycle) + self.path
        response = self.master.delay_resp(self.master.time(arrival), self.sequence, OWN)
        await self.message(self.plant.cycle_at(arrival + RESPONSE_NS + self.path), rx=response)
        await self.settle()

    async def run(self, samples):
        for _ in range(samples):
            cycle = await self.sync()
            await self.delay(cycle)
        self.check_counts()
        return self.records

    def change_master(self, offset_ns=0, path_ns=None, port=None):
        self.master = Grandmaster(offset=self.master.offset + offset_ns,
                                  port=self.master.port if port is None else port)
        self.master_time += offset_ns
        if path_ns is not None:
            self.path = Fraction(path_ns)
        self.matcher.configure(parent_port=self.master.port)


# =============================================================================
# Lock figures
# =============================================================================

@dataclass
class LockFigures:
    locked: int
    steps: int
    offset_ns: float
    error_ns: float
    held: int
    states: set = field(default_factory=set)


def lock_figures(records, start=0, span=1_000, steps_before=0):
    locked = None
    for record in records[start:]:
        if record.state == s.LOCKED:
            locked = record.index
            break
    assert locked is not None, "never LOCKED"
    held = records[locked + 1:locked + 1 + span]
    return LockFigures(
        locked=locked - start + 1,
        steps=records[-1].steps - steps_before,
        offset_ns=max(abs(record.offset) for record in held) / NS,
        error_ns=float(max(abs(record.error) for record in held)),
        held=len(held),
        states={s.STATE_NAMES[record.state] for record in held})
