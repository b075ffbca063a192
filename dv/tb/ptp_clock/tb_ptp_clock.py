# =============================================================================
# tb_ptp_clock.py : PTP clock tests against the cycle reference
# =============================================================================

import random
from collections import Counter
from dataclasses import replace
from fractions import Fraction

import cocotb
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer

from clock_ref import (CMD_FREQ, CMD_SET, CMD_SNAPSHOT, CMD_STEP, FRAC_ONE, FREQ_LIMIT, INC_MAX,
                       JUMP_APPLY, NOMINAL_INC_RESET, NS_PER_SEC, SEC_MOD, SECOND, SYS_MOD, ClockCfg,
                       ClockRef, ExtCfg, Inputs, PeroutCfg, effective_increment, tod_fields, tod_ns,
                       tod_value)

CLOCK_PS = 2_000

# Every test fails after its own number of cycles, so that a wait for the
# design that never ends is a failure and not a hang
WATCHDOG_CYCLES = 2_000_000
WATCHDOG_PS = WATCHDOG_CYCLES * CLOCK_PS

EPOCH_W = 4
LAT_MOD = 1 << 40
LAT_MIN = -(1 << 39)
LAT_MAX = (1 << 39) - 1

# =============================================================================
# Port layouts, most significant field first
# =============================================================================

CFG_FIELDS = (("nominal_inc", 40), ("freq_max", 25), ("pps_width", 16), ("servo_enable", 1))
PEROUT_FIELDS = (("start_sec", 48), ("start_ns", 30), ("period_ns", 32), ("num", 16), ("den", 16),
                 ("width", 16))
RECORD_W = 2 + 3 + 4 + 8 + 16 + 80 + 48 + 30 + 16


def pack(pairs):
    value = 0
    for field_value, width in pairs:
        value = (value << width) | (field_value & ((1 << width) - 1))
    return value


def pack_fields(obj, layout):
    return pack((getattr(obj, name), width) for name, width in layout)


def pack_tod(tod):
    sec, ns, frac = tod_fields(tod)
    return pack(((sec, 48), (ns, 30), (frac, 32)))


def pack_time(tod, epoch):
    return (pack_tod(tod) << EPOCH_W) | epoch


def unpack_time(value):
    epoch = value & 0xF
    tod = value >> EPOCH_W
    return tod >> 62, (tod >> 32) & ((1 << 30) - 1), tod & 0xFFFF_FFFF, epoch


def unpack_record(value):
    stamp_frac = value & 0xFFFF
    stamp_ns = (value >> 16) & ((1 << 30) - 1)
    stamp_sec = (value >> 46) & ((1 << 48) - 1)
    rest = value >> 94
    source_port = rest & ((1 << 80) - 1)
    rest >>= 80
    seq_id = rest & 0xFFFF
    rest >>= 16
    domain = rest & 0xFF
    msg_type = (rest >> 8) & 0xF
    index = (rest >> 12) & 0x7
    source = (rest >> 15) & 0x3
    return dict(source=source, index=index, msg_type=msg_type, domain=domain, seq_id=seq_id,
                source_port=source_port, sec=stamp_sec, ns=stamp_ns, frac=stamp_frac)


def split_step(delta):
    """A signed step in 2^-32 ns as the command fields: seconds, ns, fraction."""
    sec, rest = divmod(delta, SECOND)
    ns, frac = divmod(rest, FRAC_ONE)
    return sec % SEC_MOD, ns, frac


# =============================================================================
# Testbench
# =============================================================================

class ClockBench:
    """Drives the clock one cycle at a time and checks every output of every
    cycle against the reference."""

    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.ref = ClockRef()
        self.inputs = Inputs()
        self.seen = Counter()
        self.pps = 0
        self.written = {}

    # -------------------------------------------------------------------------
    # Clock and reset
    # -------------------------------------------------------------------------

    async def start(self, inputs=None):
        dut = self.dut
        self.inputs = inputs or Inputs()
        dut.rst_ni.set(Immediate(0))
        dut.clk_i.set(Immediate(0))
        self.written = {}
        self.drive(self.inputs)
        await Timer(1, unit="ns")
        cocotb.start_soon(Clock(dut.clk_i, CLOCK_PS, unit="ps").start())
        for _ in range(3):
            await RisingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        self.ref.reset()

    async def reset(self, cycles, offset_ps):
        """Reset asserted between two edges for a number of edges."""
        dut = self.dut
        await Timer(offset_ps, unit="ps")
        dut.rst_ni.value = 0
        for _ in range(cycles):
            await RisingEdge(dut.clk_i)
        # Released at the falling edge, because a release in the time step of
        # the rising edge races the disable condition of the properties, and
        # the second simulator then checks the last edge of a one-edge reset.
        await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        self.ref.reset()

    # -------------------------------------------------------------------------
    # Inputs
    # -------------------------------------------------------------------------

    def write(self, name, value):
        if self.written.get(name) != value:
            getattr(self.dut, name).value = value
            self.written[name] = value

    def drive(self, inputs):
        self.write("cfg_i", pack_fields(inputs.cfg, CFG_FIELDS))
        self.write("perout_cfg_i", pack_fields(inputs.perout_cfg, PEROUT_FIELDS))
        ext = inputs.ext_cfg
        self.write("ext_cfg_i", pack(((ext.enable, 2), (ext.correction[1], 40),
                                      (ext.correction[0], 40))))
        if inputs.sw_cmd is None:
            self.write("sw_cmd_valid_i", 0)
        else:
            cmd, sec, ns, frac, freq = inputs.sw_cmd
            self.write("sw_cmd_valid_i", 1)
            self.write("sw_cmd_i", pack(((cmd, 2), (sec, 48), (ns, 30), (frac, 32), (freq, 32))))
        if inputs.servo_step is None:
            self.write("servo_step_valid_i", 0)
        else:
            sec, ns, frac, epoch = inputs.servo_step
            self.write("servo_step_valid_i", 1)
            self.write("servo_step_i", pack(((sec, 48), (ns, 30), (frac, 32), (epoch, 4))))
        if inputs.servo_freq is None:
            self.write("servo_freq_valid_i", 0)
        else:
            word, epoch = inputs.servo_freq
            self.write("servo_freq_valid_i", 1)
            self.write("servo_freq_i", pack(((word, 32), (epoch, 4))))
        self.write("perout_arm_i", int(inputs.arm))
        self.write("perout_disarm_i", int(inputs.disarm))
        self.write("ext_event_i", inputs.ext_level[0] | (inputs.ext_level[1] << 1))

    def idle(self):
        """The inputs of a cycle without commands, keeping the configuration."""
        return replace(self.inputs, sw_cmd=None, servo_step=None, servo_freq=None, arm=False,
                       disarm=False)

    # -------------------------------------------------------------------------
    # Cycles
    # -------------------------------------------------------------------------

    async def cycle(self, inputs=None):
        """One cycle: drive, check the outputs, move the reference on."""
        dut = self.dut
        inputs = inputs or self.idle()
        self.inputs = inputs
        self.drive(inputs)
        await ReadOnly()
        self.check(self.ref.outputs())
        self.ref.apply(inputs)
        await RisingEdge(dut.clk_i)

    async def run(self, cycles, stimulus=None):
        for _ in range(cycles):
            await self.cycle(stimulus(self) if stimulus else None)

    async def command(self, cmd, sec=0, ns=0, frac=0, freq=0):
        await self.cycle(replace(self.idle(), sw_cmd=(cmd, sec, ns, frac, freq)))

    async def set_time(self, tod):
        sec, ns, frac = tod_fields(tod)
        await self.command(CMD_SET, sec, ns, frac)

    def configure(self, **changes):
        self.inputs = replace(self.inputs, cfg=replace(self.inputs.cfg, **changes))

    # -------------------------------------------------------------------------
    # Checks
    # -------------------------------------------------------------------------

    def check(self, want):
        dut = self.dut
        cycle = self.ref.cycle
        time_now = dut.time_o.value.to_unsigned()
        time_next = dut.time_next_o.value.to_unsigned()
        sec, ns, frac, epoch = unpack_time(time_now)
        assert ns < NS_PER_SEC, f"cycle {cycle}: ToD ns {ns} not below 10^9"
        assert unpack_time(time_next)[1] < NS_PER_SEC, f"cycle {cycle}: next ToD ns not below 10^9"
        assert time_now == pack_time(want.tod, want.epoch), (
            f"cycle {cycle}: time_o {sec}.{ns:09d}+{frac:#x} epoch {epoch}, expected "
            f"{tod_fields(want.tod)} epoch {want.epoch}")
        assert time_next == pack_time(want.tod_next, want.epoch_next), (
            f"cycle {cycle}: time_next_o {unpack_time(time_next)}, expected "
            f"{tod_fields(want.tod_next)} epoch {want.epoch_next}")
        sys_time = dut.sys_time_o.value.to_unsigned()
        assert sys_time == want.sys, f"cycle {cycle}: sys_time_o {sys_time:#x}, expected {want.sys:#x}"
        freq = dut.freq_o.value.to_unsigned()
        assert freq == want.freq, f"cycle {cycle}: freq_o {freq:#x}, expected {want.freq:#x}"
        outputs = (int(dut.pps_o.value), int(dut.perout_o.value), int(dut.perout_armed_o.value),
                   int(dut.step_o.value))
        expected = (want.pps, want.perout, want.armed, want.step)
        assert outputs == expected, f"cycle {cycle}: pps, perout, armed, step {outputs}, expected {expected}"
        events = dut.events_o.value.to_unsigned()
        want_events = pack((bit, 1) for bit in want.events)
        assert events == want_events, f"cycle {cycle}: events_o {events:05b}, expected {want_events:05b}"
        self.check_snapshot(want)
        self.check_records(want)
        self.seen["pps"] += int(want.pps and not self.pps)
        self.pps = want.pps
        self.seen["fired"] += want.events[3]
        self.seen["steps"] += want.step

    def check_snapshot(self, want):
        dut = self.dut
        valid = int(dut.snapshot_valid_o.value)
        assert valid == int(want.snapshot is not None), f"cycle {self.ref.cycle}: snapshot_valid_o {valid}"
        if valid:
            tod, sys_time = want.snapshot
            assert dut.snapshot_tod_o.value.to_unsigned() == pack_tod(tod), "snapshot ToD"
            assert dut.snapshot_sys_o.value.to_unsigned() == sys_time, "snapshot system time"
            self.seen["snapshots"] += 1

    def check_records(self, want):
        dut = self.dut
        valid = dut.ext_record_valid_o.value.to_unsigned()
        want_valid = sum(1 << record.index for record in want.records)
        assert valid == want_valid, f"cycle {self.ref.cycle}: ext_record_valid_o {valid:02b}, expected {want_valid:02b}"
        if not valid:
            return
        packed = dut.ext_record_o.value.to_unsigned()
        for record in want.records:
            got = unpack_record(packed >> (record.index * RECORD_W))
            expected = dict(source=2, index=record.index, msg_type=0, domain=0, seq_id=record.seq_id,
                            source_port=0, sec=record.sec, ns=record.ns, frac=record.frac)
            assert got == expected, f"cycle {self.ref.cycle}: record {got}, expected {expected}"
            self.seen["records"] += 1


# =============================================================================
# Stimulus helpers
# =============================================================================

def step_to(bench, landing):
    """The step, given in this cycle, that makes the ToD of the cycle after
    its application equal to landing. The ToD up to that cycle comes from the
    reference, with the jumps and increments it already holds."""
    ref = bench.ref
    tod = ref.tod
    for cycle in range(ref.cycle, ref.cycle + JUMP_APPLY):
        jump = ref.jumps.get(cycle)
        if jump is None:
            tod += ref.inc[cycle]
        elif jump[0]:
            tod = jump[1]
        else:
            tod += ref.inc[cycle] + jump[1]
    cfg = bench.inputs.cfg
    tod += effective_increment(cfg.nominal_inc, ref.freq, cfg.freq_max)
    return split_step(landing - tod)


def random_tod(rng, near_second=False):
    sec = rng.choice((0, 1, rng.randrange(1 << 32), SEC_MOD - 1, rng.randrange(SEC_MOD)))
    if near_second:
        ns = rng.choice((NS_PER_SEC - 1, NS_PER_SEC - rng.randint(1, 3000), rng.randint(0, 3000)))
    else:
        ns = rng.randrange(NS_PER_SEC)
    return tod_value(sec, ns, rng.randrange(FRAC_ONE))


def random_step(rng):
    sec = rng.choice((0, 0, 1, -1, rng.randint(-5, 5), rng.randint(-(1 << 47), (1 << 47) - 1)))
    ns = rng.choice((0, NS_PER_SEC - 1, rng.randrange(NS_PER_SEC), rng.randrange(1 << 30)))
    return sec % SEC_MOD, ns, rng.randrange(FRAC_ONE)


# =============================================================================
# Tests
# =============================================================================

@cocotb.test(timeout_time=WATCHDOG_PS, timeout_unit="ps")
async def test_reset_and_increment(dut):
    """ToD and system time from reset, the nominal increment from its reset value, then the configured one."""
    bench = ClockBench(dut, 11)
    await bench.start(Inputs(cfg=ClockCfg(nominal_inc=(3 << 32) | 0x8000_0001)))
    await bench.run(400)
    bench.configure(nominal_inc=(200 << 32) | 0xFFFF_FFFF)
    await bench.run(200)
    bench.configure(nominal_inc=1)
    await bench.run(50)


@cocotb.test(timeout_time=WATCHDOG_PS, timeout_unit="ps")
async def test_rollover_with_steps(dut):
    """Steps and writes landing next to the rollover, alone and back to back, keep ns below 10^9."""
    bench = ClockBench(dut, 12)
    rng = bench.rng
    await bench.start(Inputs(cfg=ClockCfg(pps_width=2)))
    await bench.run(5)
    for trial in range(60):
        sec = rng.choice((7, SEC_MOD - 1, rng.randrange(SEC_MOD)))
        await bench.set_time(tod_value(sec, 500_000_000, rng.randrange(FRAC_ONE)))
        await bench.run(4)
        # A step lands the ToD just below the second, at the second or past it
        landing_ns = rng.choice((NS_PER_SEC - 1, NS_PER_SEC - 2, NS_PER_SEC, NS_PER_SEC + 1))
        landing = tod_value(sec, landing_ns, rng.choice((0, FRAC_ONE - 1, rng.randrange(FRAC_ONE))))
        await bench.command(CMD_STEP, *step_to(bench, landing))
        # A second step follows at a random distance, often back to back
        for _ in range(rng.choice((0, 1, 2))):
            await bench.run(rng.choice((0, 0, 1, 2, 5)))
            landing = tod_value(sec + rng.choice((0, 1)), NS_PER_SEC - rng.randint(0, 5),
                                rng.randrange(FRAC_ONE))
            await bench.command(CMD_STEP, *step_to(bench, landing))
        # A write just below the second, or a step back across it
        if trial % 3 == 0:
            await bench.set_time(tod_value(sec, NS_PER_SEC - 1, FRAC_ONE - rng.randint(1, 1 << 31)))
        elif trial % 3 == 1:
            await bench.run(8)
            await bench.command(CMD_STEP, *split_step(-rng.randint(1, 20) * FRAC_ONE))
        await bench.run(12)
    assert bench.seen["pps"] > 20, f"only {bench.seen['pps']} PPS edges"


@cocotb.test(timeout_time=WATCHDOG_PS, timeout_unit="ps")
async def test_random_steps_and_writes(dut):
    """Random software and servo steps and writes, with ns fields up to 2^30 - 1, keep ns below 10^9."""
    bench = ClockBench(dut, 13)
    rng = bench.rng
    await bench.start(Inputs(cfg=ClockCfg(servo_enable=1, pps_width=3)))

    def stimulus(bench):
        inputs = bench.idle()
        roll = rng.random()
        if roll < 0.15:
            cmd = rng.choice((CMD_SET, CMD_STEP, CMD_STEP, CMD_FREQ, CMD_SNAPSHOT))
            if cmd == CMD_SET:
                sec, ns, frac = tod_fields(random_tod(rng, near_second=rng.random() < 0.5))
                if rng.random() < 0.2:
                    ns = rng.randrange(NS_PER_SEC, 1 << 30)
            else:
                sec, ns, frac = random_step(rng)
            inputs.sw_cmd = (cmd, sec, ns, frac, rng.randrange(1 << 32))
        elif roll < 0.25:
            sec, ns, frac = random_step(rng)
            inputs.servo_step = (sec, ns % NS_PER_SEC, frac, bench.ref.accepted_epoch)
        return inputs

    await bench.run(12_000, stimulus)
    assert bench.seen["steps"] > 1000


@cocotb.test(timeout_time=WATCHDOG_PS, timeout_unit="ps")
async def test_system_time_wrap(dut):
    """The system time wraps modulo 2^80 and keeps the increment, from a counter written near the end."""
    bench = ClockBench(dut, 14)
    rng = bench.rng
    await bench.start(Inputs(cfg=ClockCfg(nominal_inc=INC_MAX)))
    for trial in range(4):
        # The counter is written in the first cycle after a reset, the one
        # cycle whose advance the assertions do not check
        await bench.run(rng.randint(3, 30))
        await bench.reset(2, CLOCK_PS // 2)
        nominal = bench.inputs.cfg.nominal_inc
        start = SYS_MOD - rng.randint(20, 400) * nominal - rng.randrange(1 << 32)
        dut.u_tod.sys_q.value = start
        bench.ref.with_sys(start)
        wrapped = False
        for _ in range(600):
            inputs = bench.idle()
            if rng.random() < 0.05:
                inputs.sw_cmd = (CMD_FREQ, 0, 0, 0, rng.choice((FREQ_LIMIT, -FREQ_LIMIT, 12345)))
            elif rng.random() < 0.02:
                inputs.sw_cmd = (CMD_STEP, *random_step(rng), 0)
            before = bench.ref.sys
            await bench.cycle(inputs)
            wrapped = wrapped or bench.ref.sys < before
        assert wrapped, f"trial {trial}: the system time did not wrap"
        bench.configure(nominal_inc=rng.choice((NOMINAL_INC_RESET, INC_MAX, 1 << 32)))


@cocotb.test(timeout_time=WATCHDOG_PS, timeout_unit="ps")
async def test_pps(dut):
    """PPS in the cycle the increment opens a second, for its width, and never on a step or write across one."""
    bench = ClockBench(dut, 15)
    rng = bench.rng
    await bench.start()
    await bench.run(4)
    for width in (1, 0, 2, 37, 500, 1, 65535):
        bench.configure(pps_width=width)
        for _ in range(3):
            sec = rng.randrange(SEC_MOD)
            await bench.set_time(tod_value(sec, NS_PER_SEC - rng.randint(100, 900), rng.randrange(FRAC_ONE)))
            await bench.run(rng.randint(40, 600))
            choice = rng.random()
            if choice < 0.3:
                # A write across the second makes no edge
                await bench.set_time(tod_value(sec + 1, rng.randint(0, 50), 0))
            elif choice < 0.6:
                # A step across the second makes no edge, the increment after it does
                await bench.command(CMD_STEP, *step_to(bench, tod_value(sec + 2, NS_PER_SEC - 1, 0)))
            await bench.run(rng.randint(10, 700))
    assert bench.seen["pps"] >= 12


def tod_at_apply(bench):
    """ToD of the cycle in which a step given in this cycle is applied."""
    ref = bench.ref
    tod = ref.tod
    for cycle in range(ref.cycle, ref.cycle + JUMP_APPLY):
        jump = ref.jumps.get(cycle)
        if jump is None:
            tod += ref.inc[cycle]
        elif jump[0]:
            tod = jump[1]
        else:
            tod += ref.inc[cycle] + jump[1]
    return tod


async def step_at(bench, before, step):
    """A STEP by step (2^-32 ns) applied in the cycle whose ToD is before."""
    for _ in range(64):
        if tod_at_apply(bench) == before:
            await bench.command(CMD_STEP, *split_step(step))
            return
        await bench.cycle()
    raise AssertionError(f"ToD {tod_fields(before)} not met")


@cocotb.test(timeout_time=WATCHDOG_PS, timeout_unit="ps")
async def test_pps_after_small_steps(dut):
    """Q8: a step applied in c - 1 makes an edge in c when the increment alone carries ToD(c - 1) + step into a new second."""
    bench = ClockBench(dut, 25)
    await bench.start(Inputs(cfg=ClockCfg(pps_width=3)))
    await bench.run(4)
    inc = NOMINAL_INC_RESET
    ns = FRAC_ONE
    cases = [
        # ToD in the cycle the step is applied, step, edge at the next second
        (NS_PER_SEC * ns - ns, -ns, True),
        (NS_PER_SEC * ns - ns, ns // 2, True),
        (NS_PER_SEC * ns - inc, inc // 2, True),
        (NS_PER_SEC * ns - inc - ns, -ns, False),
        (NS_PER_SEC * ns - 10 * ns, 20 * ns, False),
        (NS_PER_SEC * ns - ns, -(NS_PER_SEC - 10) * ns, False),
        (NS_PER_SEC * ns - ns, 3 * SECOND - ns // 4, True),
    ]
    for index, (ns_before, step, edge) in enumerate(cases):
        sec = 1_000 + index * 10
        before = sec * SECOND + ns_before
        await bench.set_time(before - 40 * inc)
        await bench.run(4)
        seen = bench.seen["pps"]
        await step_at(bench, before, step)
        for _ in range(JUMP_APPLY + 1):
            await bench.cycle()
        assert bench.seen["pps"] - seen == int(edge), f"case {index}: PPS edges {bench.seen['pps'] - seen}"
        await bench.run(8)


@cocotb.test(timeout_time=WATCHDOG_PS, timeout_unit="ps")
async def test_perout_disarmed_while_arming(dut):
    """Q5: a step that reaches the clock in the cycle after an ARM disarms the output and sets PEROUT_DISARMED."""
    bench = ClockBench(dut, 26)
    await bench.start(Inputs(cfg=ClockCfg(servo_enable=1)))
    await bench.set_time(tod_value(60, 0, 0))
    await bench.run(6)
    for use_servo in (False, True):
        start = int(tod_ns(bench.ref.tod)) + 5_000
        await arm(bench, start, 1_000, 0, 1, 2)
        assert bench.ref.arming and not bench.ref.armed
        inputs = bench.idle()
        if use_servo:
            inputs.servo_step = (0, 100, 0, bench.ref.accepted_epoch)
        else:
            inputs.sw_cmd = (CMD_STEP, 0, 100, 0, 0)
        await bench.cycle(inputs)
        assert bench.ref.events[4] == 1, "PEROUT_DISARMED not expected"
        await bench.cycle()
        assert not bench.ref.armed
        fired = bench.seen["fired"]
        await bench.run(4_000)
        assert bench.seen["fired"] == fired


@cocotb.test(timeout_time=WATCHDOG_PS, timeout_unit="ps")
async def test_frequency_clamp(dut):
    """Frequency words beyond the limit are clamped, the limit is at most 2^24 and the sum saturates."""
    bench = ClockBench(dut, 16)
    rng = bench.rng
    await bench.start()
    await bench.set_time(tod_value(3, NS_PER_SEC - 30_000, 0))
    words = [0, 1, -1, FREQ_LIMIT, FREQ_LIMIT + 1, -FREQ_LIMIT, -FREQ_LIMIT - 1, (1 << 31) - 1,
             -(1 << 31), 1 << 30, -(1 << 30)]
    limits = [0, 1, 1000, FREQ_LIMIT - 1, FREQ_LIMIT, FREQ_LIMIT + 1, (1 << 25) - 1]
    nominals = [NOMINAL_INC_RESET, 0, 5, FREQ_LIMIT - 3, INC_MAX, INC_MAX - 5, 1 << 39]
    for _ in range(120):
        bench.configure(freq_max=rng.choice(limits), nominal_inc=rng.choice(nominals))
        word = rng.choice(words + [rng.randint(-(1 << 31), (1 << 31) - 1)])
        await bench.command(CMD_FREQ, freq=word)
        await bench.run(rng.randint(0, 8))
        if rng.random() < 0.1:
            await bench.set_time(random_tod(rng, near_second=True))


@cocotb.test(timeout_time=WATCHDOG_PS, timeout_unit="ps")
async def test_servo_results(dut):
    """Servo steps and frequency words apply only with the current epoch and enabled; software wins a shared cycle."""
    bench = ClockBench(dut, 17)
    rng = bench.rng
    await bench.start(Inputs(cfg=ClockCfg(servo_enable=1)))
    await bench.run(4)

    def stimulus(bench):
        inputs = bench.idle()
        ref = bench.ref
        if rng.random() < 0.01:
            inputs.cfg = replace(inputs.cfg, servo_enable=1 - inputs.cfg.servo_enable)
        epochs = (ref.accepted_epoch, ref.accepted_epoch, ref.epoch, (ref.accepted_epoch - 1) % 16,
                  rng.randrange(16))
        if rng.random() < 0.2:
            sec, ns, frac = random_step(rng)
            inputs.servo_step = (sec, ns % NS_PER_SEC, frac, rng.choice(epochs))
        if rng.random() < 0.2:
            inputs.servo_freq = (rng.randrange(1 << 32), rng.choice(epochs))
        if rng.random() < 0.15:
            cmd = rng.choice((CMD_SET, CMD_STEP, CMD_FREQ, CMD_SNAPSHOT))
            sec, ns, frac = random_step(rng)
            inputs.sw_cmd = (cmd, sec, ns % NS_PER_SEC, frac, rng.randrange(1 << 32))
        return inputs

    await bench.run(8_000, stimulus)


@cocotb.test(timeout_time=WATCHDOG_PS, timeout_unit="ps")
async def test_software_and_servo_step_in_one_cycle(dut):
    """A software set or step in the cycle of a servo step applies alone and the servo step is counted."""
    bench = ClockBench(dut, 18)
    rng = bench.rng
    await bench.start(Inputs(cfg=ClockCfg(servo_enable=1)))
    await bench.run(4)
    for trial in range(40):
        inputs = bench.idle()
        cmd = CMD_SET if trial % 2 else CMD_STEP
        inputs.sw_cmd = (cmd, *random_step(rng), 0)
        inputs.servo_step = (*split_step(rng.randint(1, 10**6) * FRAC_ONE), bench.ref.accepted_epoch)
        if trial % 4 == 0:
            inputs.servo_freq = (rng.randrange(1 << 32), bench.ref.accepted_epoch)
        await bench.cycle(inputs)
        # The servo's result of the old epoch, a cycle later, is stale
        inputs = bench.idle()
        inputs.servo_step = (*split_step(FRAC_ONE), (bench.ref.accepted_epoch - 1) % 16)
        await bench.cycle(inputs)
        await bench.run(rng.randint(0, 6))


@cocotb.test(timeout_time=WATCHDOG_PS, timeout_unit="ps")
async def test_external_events(dut):
    """External event stamps with corrections at their largest next to a second, and their sequence counts."""
    bench = ClockBench(dut, 19)
    rng = bench.rng
    corrections = [0, LAT_MAX, LAT_MIN, LAT_MAX - 1, LAT_MIN + 1, 1, -1, 65535, -65536]
    await bench.start(Inputs(ext_cfg=ExtCfg(enable=3, correction=[LAT_MAX % LAT_MOD, LAT_MIN % LAT_MOD])))
    levels = [0, 0]

    def stimulus(bench):
        inputs = bench.idle()
        if rng.random() < 0.02:
            correction = [rng.choice(corrections + [rng.randint(LAT_MIN, LAT_MAX)]) % LAT_MOD
                          for _ in range(2)]
            enable = rng.choice((3, 3, 3, 1, 2, 0))
            inputs.ext_cfg = ExtCfg(enable=enable, correction=correction)
        for index in range(2):
            if rng.random() < 0.3:
                levels[index] ^= 1
        inputs.ext_level = tuple(levels)
        return inputs

    for _ in range(40):
        # Around a second boundary, and around second 0 where a borrow wraps
        sec = rng.choice((0, 1, rng.randrange(SEC_MOD), SEC_MOD - 1))
        ns = rng.choice((NS_PER_SEC - rng.randint(1, 400), rng.randint(0, 400),
                         NS_PER_SEC - (1 << 23) + rng.randint(-300, 300),
                         (1 << 23) + rng.randint(-300, 300)))
        await bench.set_time(tod_value(sec, ns, rng.randrange(FRAC_ONE)))
        await bench.run(300, stimulus)
    assert bench.seen["records"] > 2000


@cocotb.test(timeout_time=WATCHDOG_PS, timeout_unit="ps")
async def test_snapshot(dut):
    """A snapshot holds the ToD and the system time of one cycle, also next to steps."""
    bench = ClockBench(dut, 20)
    rng = bench.rng
    await bench.start()
    for _ in range(200):
        if rng.random() < 0.5:
            await bench.command(CMD_STEP, *random_step(rng))
            await bench.run(rng.randint(0, 4))
        await bench.command(CMD_SNAPSHOT)
        await bench.run(rng.randint(0, 3))
    await bench.run(3)
    assert bench.seen["snapshots"] == 200


# -----------------------------------------------------------------------------
# Periodic output
# -----------------------------------------------------------------------------

async def arm(bench, start_tod_ns, period_ns, num, den, width):
    sec, ns = divmod(start_tod_ns, NS_PER_SEC)
    inputs = bench.idle()
    inputs.perout_cfg = PeroutCfg(start_sec=sec, start_ns=ns, period_ns=period_ns, num=num, den=den,
                                  width=width)
    inputs.arm = True
    await bench.cycle(inputs)


@cocotb.test(timeout_time=WATCHDOG_PS, timeout_unit="ps")
async def test_perout_fraction(dut):
    """Periodic output with a num/den period, cycle exact against exact fractions over thousands of periods."""
    bench = ClockBench(dut, 21)
    rng = bench.rng
    await bench.start()
    cases = [
        # increment, period ns, num, den, width, cycles
        (1 << 32, 7, 1, 3, 2, 9_000),
        (1 << 30, 3, 2, 3, 1, 6_000),
        (NOMINAL_INC_RESET, 33, 20011, 30000, 5, 9_000),
        (NOMINAL_INC_RESET, 1001, 2, 3, 100, 6_000),
        ((5 << 32) | 0x9999_999A, 17, 65534, 65535, 3, 6_000),
    ]
    for inc, period_ns, num, den, width, cycles in cases:
        bench.configure(nominal_inc=inc)
        await bench.run(5)
        base = rng.randrange(SEC_MOD // 2) * NS_PER_SEC + NS_PER_SEC - 5_000
        await bench.set_time(base * FRAC_ONE)
        await bench.run(6)
        await arm(bench, int(tod_ns(bench.ref.tod)) + 40, period_ns, num, den, width)
        fired = bench.seen["fired"]
        await bench.run(cycles)
        edges = Fraction(cycles * inc, FRAC_ONE) / (period_ns + Fraction(num, den))
        assert bench.seen["fired"] - fired > 0.9 * edges - 5, "too few edges"
        await bench.cycle(replace(bench.idle(), disarm=True))


@cocotb.test(timeout_time=WATCHDOG_PS, timeout_unit="ps")
async def test_perout_arm_and_disarm(dut):
    """Arm, re-arm, disarm, a start in the past, a period below one increment, width 0, and disarm by steps."""
    bench = ClockBench(dut, 22)
    rng = bench.rng
    await bench.start(Inputs(cfg=ClockCfg(servo_enable=1)))
    await bench.set_time(tod_value(50, 0, 0))
    await bench.run(5)

    def stimulus(bench):
        inputs = bench.idle()
        roll = rng.random()
        now = tod_ns(bench.ref.tod)
        if roll < 0.03:
            start = int(now) + rng.choice((-100, 0, 3, 8, 40, 500, rng.randint(-5, 5)))
            sec, ns = divmod(start, NS_PER_SEC)
            period = rng.choice((1, 2, 3, 10, 57, 300, 1_000_000_000, 3_999_999_999, 4_294_967_295))
            den = rng.choice((0, 1, 3, 7, 65535))
            num = rng.choice((0, 1, den - 1 if den else 0, den, den + 1))
            if rng.random() < 0.1:
                ns += NS_PER_SEC - 1 if ns < 70_000_000 else 0
            inputs.perout_cfg = PeroutCfg(start_sec=sec, start_ns=ns, period_ns=period, num=num, den=den,
                                          width=rng.choice((0, 1, 2, 4, 30)))
            inputs.arm = True
        if roll > 0.985:
            inputs.disarm = True
        if rng.random() < 0.01:
            inputs.sw_cmd = (CMD_STEP, 0, rng.randint(0, 50), 0, 0)
        elif rng.random() < 0.01:
            inputs.sw_cmd = (CMD_SET, 50, max(0, int(now) % NS_PER_SEC + rng.randint(-30, 30)), 0, 0)
        elif rng.random() < 0.01:
            inputs.servo_step = (0, rng.randint(0, 50), 0, bench.ref.accepted_epoch)
        return inputs

    await bench.run(15_000, stimulus)
    assert bench.seen["fired"] > 500


@cocotb.test(timeout_time=WATCHDOG_PS, timeout_unit="ps")
async def test_perout_frame_period(dut):
    """A 1001/30000 s period at the largest increment over many periods, each edge against exact fractions."""
    bench = ClockBench(dut, 23)
    await bench.start(Inputs(cfg=ClockCfg(nominal_inc=INC_MAX)))
    await bench.run(5)
    start = 1234 * NS_PER_SEC + 999_000_000
    await bench.set_time((start - 20_000) * FRAC_ONE)
    await bench.run(6)
    period = Fraction(10**9 * 1001, 30000)
    assert period == 33_366_666 + Fraction(2, 3)
    await arm(bench, start, 33_366_666, 2, 3, 4)

    # The design now runs alone; each edge is read where it occurs
    dut.perout_arm_i.value = 0
    increment = Fraction(INC_MAX, FRAC_ONE)
    periods = 8
    for index in range(periods):
        target = start + index * period
        for _ in range(2):
            await RisingEdge(dut.perout_o)
            await ReadOnly()
            if dut.perout_o.value:
                break
        sec, ns, frac, _ = unpack_time(dut.time_o.value.to_unsigned())
        tod = sec * NS_PER_SEC + ns + Fraction(frac, FRAC_ONE)
        assert tod >= target > tod - increment, (
            f"edge {index}: ToD {float(tod)} ns for the target {float(target)} ns")
    dut._log.info("%d edges of a 1001/30000 s period, each in the first cycle at or past its target",
                  periods)


# -----------------------------------------------------------------------------
# Reset
# -----------------------------------------------------------------------------

@cocotb.test(timeout_time=WATCHDOG_PS, timeout_unit="ps")
async def test_reset_mid_run(dut):
    """Reset in mid-run with steps, frequency words, periodic output and events in flight."""
    bench = ClockBench(dut, 24)
    rng = bench.rng
    await bench.start(Inputs(cfg=ClockCfg(servo_enable=1, pps_width=5),
                             ext_cfg=ExtCfg(enable=3, correction=[1000, LAT_MIN % LAT_MOD])))
    levels = [0, 0]

    def stimulus(bench):
        inputs = bench.idle()
        roll = rng.random()
        if roll < 0.1:
            cmd = rng.choice((CMD_SET, CMD_STEP, CMD_FREQ, CMD_SNAPSHOT))
            sec, ns, frac = random_step(rng)
            if cmd == CMD_SET:
                ns = NS_PER_SEC - rng.randint(1, 2000)
            inputs.sw_cmd = (cmd, sec, ns, frac, rng.randint(-FREQ_LIMIT, FREQ_LIMIT))
        elif roll < 0.13:
            start = int(tod_ns(bench.ref.tod)) + rng.randint(10, 200)
            inputs.perout_cfg = PeroutCfg(start_sec=start // NS_PER_SEC, start_ns=start % NS_PER_SEC,
                                          period_ns=rng.randint(5, 60), num=1, den=3, width=2)
            inputs.arm = True
        elif roll < 0.18:
            inputs.servo_freq = (rng.randrange(1 << 32), bench.ref.accepted_epoch)
        for index in range(2):
            if rng.random() < 0.2:
                levels[index] ^= 1
        inputs.ext_level = tuple(levels)
        return inputs

    for trial in range(5):
        await bench.run(rng.randint(300, 1500), stimulus)
        # An event line held high across the reset makes no event after it
        levels[0] = 1
        bench.drive(replace(bench.idle(), ext_level=tuple(levels)))
        await bench.reset(rng.randint(1, 4), rng.randint(100, CLOCK_PS - 100))
        bench.written = {}
        await bench.run(rng.randint(5, 50), stimulus)
