# =============================================================================
# tb_shaper_rate.py : long-run rate of one flow over 200 ms, outside CI
# =============================================================================

"""The long-run rate check of the cycle testbench, run long enough to resolve
0.01 ppm: one backlogged flow of 1,250-byte frames with TAU 34 ns, its
departures against the exact schedule of its 14.32 rate. sps_shaper_rate_tb
runs the flow in the simulator without Python in each cycle and writes every
ADT to a file, which is read here. Run as a script on such a file, it prints
the figures of a run that was stopped early.
"""

import math
import os
import sys
from fractions import Fraction
from pathlib import Path

ONE = 1 << 32
RATE_FRAME = 1250
RATE_TAU = 34
TARGET_PPM = Fraction(1, 100)
GRANULARITY_NS = 33
RESULT_FILE = "long_run_rate_200ms.txt"


def rate(ns_per_byte):
    """Nearest 14.32 value of a rate in ns per byte."""
    return math.floor(Fraction(ns_per_byte) * ONE + Fraction(1, 2))


def rate_for_bps(bits_per_second):
    return rate(Fraction(8_000_000_000, bits_per_second))


def rate_text(bits):
    for scale, unit in ((10**9, "Gb/s"), (10**6, "Mb/s")):
        if bits >= scale:
            return f"{bits // scale} {unit}"
    return f"{bits} b/s"


def ppm(value):
    return float(value * 10**6)


def analyse(adts, bits):
    """Band, drift, resolution and 14.32 error of a list of ADTs, as the cycle check."""
    # The first departure starts the recursion, so the schedule starts at the second
    settled = adts[1:]
    rate_t = rate_for_bps(bits)
    period_fx = RATE_FRAME * rate_t
    period = Fraction(period_fx, ONE)
    first = settled[0]
    half = len(settled) // 2
    bands = []
    for part in (range(0, half), range(half, len(settled))):
        offsets = [((settled[index] - first) << 32) - index * period_fx for index in part]
        bands.append((Fraction(min(offsets), ONE), Fraction(max(offsets), ONE)))
    (low_first, high_first), (low_second, high_second) = bands
    half_time = half * period
    drift = (low_second + high_second - low_first - high_first) / 2 / half_time
    resolution = 1 / half_time
    quantization = Fraction(8_000_000_000, bits) / Fraction(rate_t, ONE) - 1
    return {
        "departures": len(settled),
        "span": settled[-1] - settled[0],
        "low": min(low_first, low_second),
        "high": max(high_first, high_second),
        "bands": bands,
        "drift": drift,
        "resolution": resolution,
        "quantization": quantization,
    }


def report_lines(bits, figures):
    low, high = figures["low"], figures["high"]
    return [f"Long-run rate of one uncontended flow, {RATE_FRAME}-byte frames, TAU {RATE_TAU} ns",
            f"{'Rate':<10} {'Departures':>10} {'Span (s)':>12} {'Band (ns)':>24} "
            f"{'Drift (ppm)':>12} {'Resolution (ppm)':>17} {'14.32 error (ppm)':>18}",
            f"{rate_text(bits):<10} {figures['departures']:>10} {figures['span'] / 1e9:>12.6f} "
            f"{f'{float(low):+.6f} to {float(high):+.6f}':>24} "
            f"{ppm(figures['drift']):>+12.6f} {ppm(figures['resolution']):>17.6f} "
            f"{ppm(figures['quantization']):>+18.6f}"]


def failures_of(bits, figures):
    failures = []
    if figures["high"] - figures["low"] >= GRANULARITY_NS:
        failures.append(f"{rate_text(bits)}: band {float(figures['high'] - figures['low']):.3f} "
                        f"ns wide")
    if abs(figures["drift"]) > TARGET_PPM / 10**6:
        failures.append(f"{rate_text(bits)}: drift {ppm(figures['drift']):+.6f} ppm")
    if abs(figures["quantization"]) > TARGET_PPM / 10**6:
        failures.append(f"{rate_text(bits)}: 14.32 error {ppm(figures['quantization']):+.6f} ppm")
    if figures["resolution"] > TARGET_PPM / 10**6:
        failures.append(f"{rate_text(bits)}: resolution {ppm(figures['resolution']):.6f} ppm, "
                        f"the run is too short")
    return failures


def read_adts(path):
    return [int(line) for line in Path(path).read_text().split()]


# =============================================================================
# Test
# =============================================================================

if "cocotb" in sys.modules or os.environ.get("COCOTB_TEST_MODULES"):
    import cocotb
    from cocotb.clock import Clock
    from cocotb.handle import Immediate
    from cocotb.triggers import ClockCycles, First, RisingEdge, Timer

    @cocotb.test()
    async def long_run_rate_200ms(dut):
        """One backlogged flow for SPS_RATE_SPAN_NS (200 ms) against its exact schedule."""
        bits = int(os.environ.get("SPS_RATE_BPS", "100000000000"))
        span_ns = int(os.environ.get("SPS_RATE_SPAN_NS", "200000000"))
        rate_t = rate_for_bps(bits)
        period = Fraction(RATE_FRAME * rate_t, ONE)
        count = math.ceil(span_ns / period) + 2
        # Reset and clock are written before the first evaluation, so no
        # property sees the random state of the flops
        dut.rst_ni.value = Immediate(0)
        dut.clk_i.value = Immediate(0)
        dut.start_i.value = 0
        dut.port_rate_i.value = rate(Fraction(1, 32))
        dut.port_overhead_i.value = 24
        dut.rate_x_i.value = rate_for_bps(bits * 4)
        dut.rate_t_i.value = rate_t
        dut.tau_i.value = RATE_TAU
        dut.length_i.value = RATE_FRAME - 14
        dut.count_i.value = count
        await Timer(1, unit="ns")
        cocotb.start_soon(Clock(dut.clk_i, 2, unit="ns").start())
        await ClockCycles(dut.clk_i, 4)
        dut.rst_ni.value = 1
        dut.start_i.value = 1
        dut._log.info("%s: %d departures over %d ns of simulated time", rate_text(bits), count,
                      span_ns)
        while not int(dut.done_o.value):
            await First(RisingEdge(dut.done_o), Timer(10_000_000, unit="ns"))
            dut._log.info("now %d ns, %d departures", int(dut.now_o.value),
                          int(dut.departed_o.value))
        await ClockCycles(dut.clk_i, 4)
        figures = analyse(read_adts("adt.txt"), bits)
        lines = report_lines(bits, figures)
        Path(RESULT_FILE).write_text("\n".join(lines) + "\n")
        for line in lines:
            dut._log.info(line)
        failures = failures_of(bits, figures)
        assert not failures, "; ".join(failures)


if __name__ == "__main__":
    # tb_shaper_rate.py ADT_FILE [BITS]: figures of a run, finished or not
    rate_bits = int(sys.argv[2]) if len(sys.argv) > 2 else 100_000_000_000
    result = analyse(read_adts(sys.argv[1]), rate_bits)
    print("\n".join(report_lines(rate_bits, result)))
    for failure in failures_of(rate_bits, result):
        print("FAIL", failure)
