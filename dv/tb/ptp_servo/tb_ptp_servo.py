# =============================================================================
# tb_ptp_servo.py : servo in a closed loop with the model plant
# =============================================================================

import random

import cocotb

import sim_options
from servo_env import (NS, OTHER_PARENT, SECOND, STEP_AFTER_TAKE, ServoBench, default_config,
                       lock_figures, m, s)
from sps_ptp_model.plant import Tod

# Every test fails after WATCHDOG_CYCLES clocks, so that a wait for the design
# that never ends is reported
CLOCK_NS = 2
WATCHDOG_CYCLES = 2_000_000
WATCHDOG_NS = WATCHDOG_CYCLES * CLOCK_NS

LOCK_SAMPLES = 64
HOLD_SAMPLES = 1_000
OFFSET_LIMIT_NS = 10
MAX_STEPS = 2


def report(dut, name, figures):
    dut._log.info(f"{name}: LOCKED at sample {figures.locked}, {figures.steps} steps, "
                  f"|offset| <= {figures.offset_ns:.3f} ns, |ToD - master| <= "
                  f"{figures.error_ns:.3f} ns over {figures.held} samples")


async def locked_bench(dut, ppm=100, path_ns=1_000, **options):
    bench = ServoBench(dut, ppm=ppm, offset_ns=1_000_000, path_ns=path_ns, **options)
    await bench.start()
    await bench.run(LOCK_SAMPLES)
    assert bench.model.state == s.LOCKED
    return bench


# =============================================================================
# Lock target with the default gains
# =============================================================================

async def lock_target(dut, ppm, path_ns, two_step=False):
    bench = ServoBench(dut, ppm=ppm, offset_ns=1_000_000, path_ns=path_ns, two_step=two_step)
    await bench.start()
    records = await bench.run(LOCK_SAMPLES + HOLD_SAMPLES)
    figures = lock_figures(records, span=HOLD_SAMPLES)
    report(dut, f"{ppm:+} ppm, path {path_ns} ns", figures)
    assert figures.steps <= MAX_STEPS
    assert figures.locked <= LOCK_SAMPLES
    assert figures.held == HOLD_SAMPLES
    assert figures.states == {"LOCKED"}
    assert figures.offset_ns <= OFFSET_LIMIT_NS
    return bench


@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def lock_plus_100ppm(dut):
    await lock_target(dut, 100, 1_000)


@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def lock_minus_100ppm(dut):
    await lock_target(dut, -100, 1_000)


# P1: a Delay_Req 30 ms after its Sync, on short and long paths, two-step Sync
@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def late_delay_req_paths(dut):
    for ppm in (100, -100):
        for path_ns in (1_000, 100):
            bench = ServoBench(dut, ppm=ppm, offset_ns=1_000_000, path_ns=path_ns, two_step=True)
            await bench.start()
            records = await bench.run(LOCK_SAMPLES + 100)
            figures = lock_figures(records, span=100)
            report(dut, f"P1 {ppm:+} ppm, path {path_ns} ns", figures)
            assert figures.steps <= MAX_STEPS
            assert figures.locked <= LOCK_SAMPLES
            assert figures.states == {"LOCKED"}
            assert figures.offset_ns <= OFFSET_LIMIT_NS
            assert bench.model.counters["delay_negative"] == 0
            assert abs(float(records[-1].error)) < 2


# =============================================================================
# Holdover
# =============================================================================

async def holdover(dut, sys_time):
    bench = await locked_bench(dut, sys_time=sys_time)
    integral = bench.model.integral
    timeout_ns = bench.config.holdover_timeout << 10

    # No Sync for four timeouts; the word is the integral term throughout
    last = bench.cycle
    for step in range(1, 9):
        await bench.advance_to(last + step * (timeout_ns // 2 * 480 // 1000))
        if bench.model.state == s.HOLDOVER:
            assert int(dut.freq_word_o.value) == m.wrap(integral, 32)
            assert bench.plant.freq_word(bench.cycle) == integral
        assert int(dut.integral_o.value) == m.wrap(integral, 32)
    assert bench.model.state == s.HOLDOVER
    assert bench.model.counters["state_change"] >= 1

    # The next Sync returns to LOCKING and the loop locks again
    start = len(bench.records)
    steps = bench.steps_applied
    bench.master_time += 8 * (timeout_ns // 2)
    records = await bench.run(LOCK_SAMPLES + 50)
    assert records[start].state in (s.LOCKING, s.LOCKED, s.UNLOCKED)
    figures = lock_figures(records, start, span=50, steps_before=steps)
    report(dut, "after holdover", figures)
    assert figures.offset_ns <= OFFSET_LIMIT_NS


@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def holdover_integral(dut):
    await holdover(dut, 123 << 40)


# The timeout straddles the wrap of the 48.16 system time
@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def holdover_across_wrap(dut):
    start = (1 << 80) - (5 * SECOND << 32)
    await holdover(dut, start)


# =============================================================================
# P3: parent changes
# =============================================================================

@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def parent_seconds_away(dut):
    bench = await locked_bench(dut)
    integral = bench.model.integral
    steps = bench.steps_applied
    bench.change_master(offset_ns=37 * SECOND + 123_456, port=OTHER_PARENT)
    await bench.clear()
    await bench.settle()
    assert bench.model.state == s.UNLOCKED and not bench.model.loaded
    assert bench.model.integral == integral

    start = len(bench.records)
    records = await bench.run(LOCK_SAMPLES + 100)
    assert records[start].far
    figures = lock_figures(records, start, span=100, steps_before=steps)
    report(dut, "P3 parent 37 s away", figures)
    assert figures.steps <= 3
    assert figures.locked <= LOCK_SAMPLES
    assert figures.offset_ns <= OFFSET_LIMIT_NS
    assert abs(float(records[-1].error)) < 2


@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def master_jumps_seconds(dut):
    bench = await locked_bench(dut)
    steps = bench.steps_applied
    bench.master = type(bench.master)(offset=bench.master.offset - 37 * SECOND,
                                      port=bench.master.port)
    bench.master_time -= 37 * SECOND
    start = len(bench.records)
    records = await bench.run(1)
    assert records[start].far
    assert bench.model.state == s.UNLOCKED
    assert bench.counts["unlock"] == 1 and bench.counts["far_sample"] == 1
    records = await bench.run(LOCK_SAMPLES + 100)
    figures = lock_figures(records, start, span=100, steps_before=steps)
    report(dut, "P3 master jumps 37 s", figures)
    assert figures.locked <= LOCK_SAMPLES
    assert figures.offset_ns <= OFFSET_LIMIT_NS


@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def parent_longer_path(dut):
    bench = await locked_bench(dut, path_ns=1_000)
    steps = bench.steps_applied
    bench.change_master(path_ns=5_000, port=OTHER_PARENT)
    await bench.clear()
    start = len(bench.records)
    records = await bench.run(LOCK_SAMPLES + 200)
    figures = lock_figures(records, start, span=200, steps_before=steps)
    report(dut, "P3 path 1 us to 5 us", figures)
    assert figures.locked <= LOCK_SAMPLES
    assert figures.states == {"LOCKED"}
    assert figures.steps <= 3
    assert figures.offset_ns <= OFFSET_LIMIT_NS
    assert abs(float(records[-1].error)) < 2


# =============================================================================
# P4: software writes while a sample is in the servo
# =============================================================================

@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def software_set_during_step(dut):
    bench = await locked_bench(dut)
    bench.config.step_in_lock = True
    bench.model.config.step_in_lock = True
    await bench.settle(70)

    # A sync sample 0.6 s off decides a step; software sets the ToD before it lands
    epoch = bench.plant.epoch(bench.cycle)
    offset = 600_000_000 * NS + 12_345
    delay = bench.model.filter
    await bench.deliver(m.Sample(m.SAMPLE_SYNC, False, offset + delay, None, None, epoch))
    await bench.tick()
    target = Tod(1_800_000_000, 5)
    set_cycle = bench.cycle
    bench.plant.set_tod(set_cycle, target)
    stale = bench.plant.counters["result_stale"]
    applied = bench.plant.counters["servo_step_applied"]
    await bench.settle()
    assert bench.plant.counters["result_stale"] == stale + 1
    assert bench.plant.counters["servo_step_applied"] == applied
    assert bench.plant.tod_units(bench.cycle) == (
        target.units + (bench.cycle - set_cycle - 1) * bench.plant.increment(bench.cycle))
    bench.check_counts()


@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def disable_during_update(dut):
    bench = await locked_bench(dut)
    await bench.settle(70)

    # A sync sample is taken; software disables the servo and writes the frequency
    epoch = bench.plant.epoch(bench.cycle)
    await bench.deliver(m.Sample(m.SAMPLE_SYNC, False, bench.model.filter + 40 * NS, None, None,
                                 epoch))
    await bench.tick()
    await bench.tick()
    await bench.set_enable(False)
    word = 123_456
    bench.plant.write_freq(bench.cycle, word)
    stale = bench.plant.counters["result_stale"]
    await bench.settle()
    assert bench.model.state == s.DISABLED
    assert int(dut.state_o.value) == s.DISABLED
    assert bench.withheld == 1
    assert bench.plant.counters["result_stale"] == stale
    assert bench.plant.freq_word(bench.cycle) == word

    # Enable loads the software's word into the integral term
    await bench.set_enable(True)
    await bench.settle()
    assert bench.model.state == s.UNLOCKED
    assert int(dut.integral_o.value) == word
    bench.check_counts()


# =============================================================================
# Rules against the model, random
# =============================================================================

def random_config(rng):
    return default_config(
        kp=rng.choice((0, 1, rng.randrange(1 << 16), 0xFFFF)),
        ki=rng.choice((0, 1, rng.randrange(1 << 16), 0xFFFF)),
        gain_shift=rng.choice((0, 10, 24, 40, 63, rng.randrange(64))),
        filter_shift=rng.randrange(8),
        step_threshold=rng.choice((0, 1, rng.randrange(1, 5_000), 20_000)),
        lock_threshold=rng.choice((0, rng.randrange(1, 2_000))),
        unlock_threshold=rng.choice((0, rng.randrange(1, 3_000))),
        outlier_threshold=rng.choice((0, rng.randrange(1, 3_000))),
        lock_count=rng.choice((0, 1, 2, 5, 255)),
        holdover_timeout=rng.choice((0, 1, rng.randrange(1, 100))),
        initial_delay=rng.choice((0, rng.randrange(5_000), (1 << 32) - 1, rng.randrange(1 << 32))),
        step_in_lock=rng.random() < 0.5)


def near_value(rng, base, thresholds):
    thr = rng.choice(thresholds) << 16
    offset = rng.choice((thr, thr + 1, thr - 1, -thr, -thr - 1, -thr + 1,
                         rng.randrange(-(1 << 30), 1 << 30), rng.randrange(-thr - 4, thr + 4)))
    value = base + offset
    return max(-(1 << 47), min((1 << 47) - 1, value))


def random_sample(rng, bench):
    model = bench.model
    config = model.config
    epoch = bench.plant.epoch(bench.cycle)
    if rng.random() < 0.55:
        if rng.random() < 0.06:
            return m.Sample(m.SAMPLE_SYNC, True, None, rng.randrange(1 << 48),
                            rng.choice((0, rng.randrange(m.NS_PER_SEC))), epoch)
        delay = model.filter if model.loaded else config.initial_delay << 16
        thresholds = (config.step_threshold, config.lock_threshold, config.unlock_threshold)
        return m.Sample(m.SAMPLE_SYNC, False, near_value(rng, delay, thresholds), None, None,
                        epoch)
    if rng.random() < 0.06:
        return m.Sample(m.SAMPLE_DELAY, True, None, None, None, epoch)
    if rng.random() < 0.15:
        value = -rng.randrange(1, 1 << 40)
    else:
        value = max(0, near_value(rng, model.filter, (config.outlier_threshold,)))
    return m.Sample(m.SAMPLE_DELAY, False, value, None, None, epoch)


@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def random_rules(dut):
    rng = random.Random(sim_options.seed() * 7919 + 11)
    for run in range(6):
        bench = ServoBench(dut, config=random_config(rng), path_ns=1_000)
        await bench.start()
        for _ in range(250):
            choice = rng.random()
            if choice < 0.55:
                await bench.deliver(random_sample(rng, bench))
                if rng.random() < 0.1:
                    await bench.deliver(random_sample(rng, bench))
                for _ in range(rng.randrange(0, 80)):
                    await bench.tick()
            elif choice < 0.63:
                await bench.clear()
            elif choice < 0.69:
                await bench.set_enable(False)
                for _ in range(rng.randrange(0, 20)):
                    await bench.tick()
                await bench.set_enable(True)
            elif choice < 0.75:
                # Software step changes the epoch, also during processing
                bench.plant.step_tod(bench.cycle, rng.randrange(-(1 << 40), 1 << 40))
                await bench.tick()
            elif choice < 0.80 and bench.idle():
                # Configuration changes while no sample is in the servo
                changed = random_config(rng)
                for name in ("kp", "ki", "gain_shift", "filter_shift", "step_threshold",
                             "lock_threshold", "unlock_threshold", "outlier_threshold",
                             "lock_count", "step_in_lock", "initial_delay"):
                    if rng.random() < 0.3:
                        setattr(bench.config, name, getattr(changed, name))
                        setattr(bench.model.config, name, getattr(changed, name))
                await bench.tick()
            elif choice < 0.86 and bench.model.state in (s.LOCKING, s.LOCKED):
                due = bench.model.holdover_due()
                await bench.advance_to(bench.plant.first_cycle_sys_time(due, bench.cycle) + 8)
            else:
                await bench.settle(rng.randrange(0, 70))
        await bench.settle()
        bench.check_counts()
        dut._log.info(f"run {run}: {bench.counts}")


# =============================================================================
# Take and enable rules
# =============================================================================

@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def stale_at_take(dut):
    # A sample that arrives with an old epoch is dropped at its take and is not
    # counted as taken
    bench = ServoBench(dut)
    await bench.start()
    await bench.settle(70)
    old = bench.plant.epoch(bench.cycle)
    bench.plant.step_tod(bench.cycle, 1 << 32)
    await bench.tick()
    await bench.tick()
    await bench.deliver(m.Sample(m.SAMPLE_SYNC, False, 5_000 * NS, None, None, old))
    await bench.settle()
    assert bench.counts["sample_stale"] == 1
    assert bench.counts["sample_taken"] == 0
    bench.check_counts()


@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def enable_integral_saturates(dut):
    # The integral term takes the clock's word clamped to the frequency limit
    bench = ServoBench(dut, config=default_config(freq_max=1 << 20))
    await bench.start()
    await bench.set_enable(False)
    await bench.settle()
    for word, integral in ((-(1 << 24) - 5_000, -(1 << 20)), ((1 << 20) + 1, 1 << 20)):
        bench.plant.write_freq(bench.cycle, word)
        await bench.tick()
        await bench.set_enable(True)
        await bench.settle()
        assert int(dut.integral_o.value) == m.wrap(integral, 32)
        await bench.set_enable(False)
        await bench.settle()
    bench.check_counts()


# =============================================================================
# Runs, rejections and saturation
# =============================================================================

@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def eight_offsets_beyond(dut):
    # A master 500 us away without a clear: seven offsets beyond the step
    # threshold count, the eighth unlocks and steps
    bench = await locked_bench(dut)
    steps = bench.steps_applied
    bench.master = type(bench.master)(offset=bench.master.offset - 500_000,
                                      port=bench.master.port)
    bench.master_time -= 500_000
    for count in range(7):
        await bench.run(1)
        assert bench.model.state in (s.LOCKING, s.LOCKED)
        assert bench.model.beyond_run == count + 1
    assert bench.steps_applied == steps
    start = len(bench.records)
    await bench.run(1)
    assert bench.model.state == s.UNLOCKED and bench.counts["unlock"] == 1
    assert bench.steps_applied == steps + 1
    records = await bench.run(LOCK_SAMPLES + 50)
    figures = lock_figures(records, start, span=50, steps_before=steps)
    assert figures.offset_ns <= OFFSET_LIMIT_NS


@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def outliers_reload_filter(dut):
    # A longer path without a clear: eight outliers in a row reload the filter
    bench = await locked_bench(dut, path_ns=1_000)
    bench.path = 5_000
    await bench.run(12)
    assert bench.counts["delay_outlier"] == 8
    start = len(bench.records)
    records = await bench.run(LOCK_SAMPLES + 50)
    figures = lock_figures(records, start, span=50)
    assert figures.offset_ns <= OFFSET_LIMIT_NS
    assert abs(bench.model.filter / NS - 5_000) < 2


@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def negative_delay_locked(dut):
    # In LOCKED a negative delay sample is rejected, elsewhere it counts as zero
    bench = await locked_bench(dut)
    await bench.settle(70)
    epoch = bench.plant.epoch(bench.cycle)
    await bench.deliver(m.Sample(m.SAMPLE_DELAY, False, -3 * NS, None, None, epoch))
    await bench.settle(70)
    assert bench.counts["delay_negative"] == 1
    bench.check_counts()


@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def frequency_clamp(dut):
    # A clamp far below the oscillator's error keeps the word and the integral
    # term saturated; the loop steps but never locks
    for ppm in (100, -100):
        bench = ServoBench(dut, config=default_config(freq_max=1 << 12), ppm=ppm,
                           offset_ns=1_000_000)
        bench.plant = type(bench.plant)(ppm=ppm, freq_max=1 << 12, tod=bench.plant.tod(0),
                                        sys_time=123 << 40)
        await bench.start()
        await bench.run(24)
        sign = -1 if ppm > 0 else 1
        assert bench.model.integral == sign * (1 << 12)
        assert bench.model.freq_word == sign * (1 << 12)
        assert bench.model.state != s.LOCKED


# =============================================================================
# Review rows Q1 and Q3 to Q7
# =============================================================================

async def offset_sample(bench, offset_ns):
    """A near sync sample offset_ns from the filtered delay, of the current epoch."""
    epoch = bench.plant.epoch(bench.cycle)
    value = bench.model.filter + offset_ns * NS
    await bench.deliver(m.Sample(m.SAMPLE_SYNC, False, value, None, None, epoch))


def holdover_cycle(bench):
    """First cycle whose system time meets the holdover timeout."""
    return bench.plant.first_cycle_sys_time(bench.model.holdover_due(), bench.cycle)


@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def holdover_refresh_after_step(dut):
    # Q1: the clock dropped the holdover update as stale because a STEP was on
    # its way, and kept the last PI word. The plant applies results without
    # the command latency of the clock, so the bench writes that word itself;
    # the epoch change of the STEP makes the servo send f = i again.
    bench = await locked_bench(dut)
    for delay in (0, 1, 5):
        await bench.settle(70)
        await offset_sample(bench, 10)
        await bench.settle(70)
        integral = bench.model.integral
        pi_word = bench.plant.freq_word(bench.cycle)
        assert pi_word != integral
        await bench.advance_to(holdover_cycle(bench) + 6)
        assert bench.model.state == s.HOLDOVER
        bench.plant.write_freq(bench.cycle, pi_word)
        for _ in range(delay):
            await bench.tick()
        refreshes = bench.refreshes
        bench.plant.step_tod(bench.cycle, 1 << 32)
        for _ in range(4):
            await bench.tick()
        assert bench.refreshes == refreshes + 1
        assert bench.model.state == s.HOLDOVER
        assert bench.plant.freq_word(bench.cycle) == integral
        assert int(dut.freq_word_o.value) == m.wrap(integral, 32)
    bench.check_counts()


@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def holdover_take_near_timeout(dut):
    # Q3: the check of cycle c + 3 uses the system time of c; a sync sample
    # taken in c to c + 2 is still in processing then, so no HOLDOVER
    bench = await locked_bench(dut)
    for delta in (0, 1, 2, 3):
        await bench.settle(70)
        await offset_sample(bench, 3)
        await bench.settle(70)
        start = holdover_cycle(bench)
        await bench.advance_to(start + delta - 1)
        changes = bench.counts["state_change"]
        await offset_sample(bench, 3)
        seen = set()
        for _ in range(20):
            seen.add(int(dut.state_o.value))
            await bench.tick()
        await bench.settle()
        if delta < 3:
            assert s.HOLDOVER not in seen and bench.counts["state_change"] == changes
        else:
            assert s.HOLDOVER in seen
        assert bench.model.state in (s.LOCKING, s.LOCKED)
    bench.check_counts()


@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def reenable_during_processing(dut):
    # Q4: ENABLE clear in t + 2 and set again in t + 8; the update of the
    # sample taken in t is withheld, so the word software wrote stays
    bench = await locked_bench(dut)
    await bench.settle(70)
    await offset_sample(bench, 40)
    await bench.tick()
    await bench.tick()
    await bench.set_enable(False)
    await bench.tick()
    await bench.tick()
    word = -54_321
    bench.plant.write_freq(bench.cycle, word)
    for _ in range(3):
        await bench.tick()
    stale = bench.plant.counters["result_stale"]
    await bench.set_enable(True)
    await bench.settle()
    assert bench.withheld == 1
    assert bench.plant.counters["result_stale"] == stale
    assert bench.plant.freq_word(bench.cycle) == word
    assert bench.model.state == s.UNLOCKED
    assert int(dut.integral_o.value) == m.wrap(word, 32)
    bench.check_counts()


@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def configuration_at_take(dut):
    # Q6: a sample is processed with the configuration of its take cycle
    bench = await locked_bench(dut)
    await bench.settle(70)
    await offset_sample(bench, 1_000)
    await bench.tick()
    for _ in range(4):
        await bench.tick()
    for config in (bench.config, bench.model.config):
        config.kp = 2_566
        config.unlock_threshold = 0
        config.filter_shift = 7
    await bench.settle()
    p = (25_655 * 1_000 * NS) >> 24
    assert p == 100_214
    assert bench.plant.freq_word(bench.cycle) == bench.model.integral - p
    assert bench.model.state == s.LOCKED
    bench.check_counts()


@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def enable_written_over_enable(dut):
    # Q7: a write of ENABLE = 1 while it is set changes nothing
    bench = await locked_bench(dut)
    await bench.settle(70)
    before = (bench.model.state, bench.model.loaded, bench.model.filter, bench.model.integral)
    changes = bench.counts["state_change"]
    bench.config.step_in_lock = True
    bench.model.config.step_in_lock = True
    await bench.set_enable(True)
    await bench.settle(70)
    after = (bench.model.state, bench.model.loaded, bench.model.filter, bench.model.integral)
    assert after == before and bench.counts["state_change"] == changes
    assert int(dut.state_o.value) == s.LOCKED
    bench.check_counts()


@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def disable_at_step_slot(dut):
    # Q4: ENABLE clear from t + 5, the cycle in which a step of the sample taken
    # in t reaches the clock. A PI update is still withheld without a count,
    # while a step is already out, so the clock drops it as stale.
    bench = await locked_bench(dut)
    for config in (bench.config, bench.model.config):
        config.step_in_lock = True
    await bench.settle(70)

    for offset_ns, steps, withheld, stale in ((40, 0, 1, 0), (50_000, 1, 0, 1)):
        counters = bench.plant.counters
        before = (bench.counts["step"], bench.withheld, bench.results_seen)
        word = bench.plant.freq_word(bench.cycle)
        await offset_sample(bench, offset_ns)
        for _ in range(5):
            await bench.tick()
        await bench.set_enable(False)
        await bench.settle()
        after = bench.plant.counters
        assert bench.counts["step"] - before[0] == steps
        assert bench.withheld - before[1] == withheld
        assert bench.results_seen - before[2] == steps
        assert after["result_stale"] - counters["result_stale"] == stale
        assert after["servo_step_applied"] == counters["servo_step_applied"]
        assert after["servo_freq_applied"] == counters["servo_freq_applied"]
        assert bench.plant.freq_word(bench.cycle) == word
        assert int(dut.state_o.value) == s.DISABLED
        await bench.set_enable(True)
        await bench.settle(70)
    bench.check_counts()


@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def disable_before_step(dut):
    # ENABLE clear in t + d after a take in t that steps by -500 us. Up to
    # t + 4 the step is withheld and raises no step event. From t + 5 it is
    # sent and counted, and the clock drops it as stale.
    bench = ServoBench(dut, config=default_config(initial_delay=800))
    await bench.start()
    await bench.settle(70)

    for delay in range(1, STEP_AFTER_TAKE + 1):
        sent = int(delay == STEP_AFTER_TAKE)
        assert bench.model.state == s.UNLOCKED and not bench.model.loaded
        counts = dict(bench.counts)
        model_counts = dict(bench.model_counts)
        counters = dict(bench.plant.counters)
        withheld = bench.withheld
        epoch = bench.plant.epoch(bench.cycle)

        await bench.deliver(m.Sample(m.SAMPLE_SYNC, False, (800 + 500_000) * NS, None, None,
                                     epoch))
        for _ in range(delay):
            await bench.tick()
        await bench.set_enable(False)
        await bench.settle()

        assert bench.counts["step"] - counts["step"] == sent, f"ENABLE clear in t + {delay}"
        assert bench.model_counts["step"] - model_counts["step"] == sent
        assert bench.withheld - withheld == 1 - sent
        assert bench.plant.counters["result_stale"] - counters["result_stale"] == sent
        assert bench.plant.counters["servo_step_applied"] == counters["servo_step_applied"]
        assert bench.plant.epoch(bench.cycle) == epoch
        assert int(dut.state_o.value) == s.DISABLED

        await bench.set_enable(True)
        await bench.settle(70)
    bench.check_counts()
