#!/usr/bin/env python3
# =============================================================================
# test_ingress.py : builds and runs the ingress unit testbenches
# =============================================================================

import argparse
import sys
from pathlib import Path

import pytest
from cocotb_tools.check_results import get_results
from cocotb_tools.runner import get_runner

import sim_options

HERE = Path(__file__).resolve().parent
REPO = HERE.parents[2]
BUILD = sim_options.build_root() / "ingress"

SOURCES = [
    "rtl/pkg/sps_pkg.sv",
    "rtl/pkg/sps_h3_pkg.sv",
    "rtl/common/sps_ram_1r1w.sv",
    "rtl/common/sps_fifo.sv",
    "rtl/ingress/sps_ram_fifo.sv",
    "formal/sps_fifo_sva.sv",
    "formal/sps_ram_fifo_sva.sv",
    "formal/sps_buffer_writer_sva.sv",
]

UNITS = {
    "rx_parser": ("sps_rx_parser", "test_rx_parser", {"LEG": 1}),
    "flow_lookup": ("sps_flow_lookup", "test_flow_lookup", {}),
    "buffer_writer": ("sps_buffer_writer", "test_buffer_writer", {}),
}


def run_unit(unit, testcase=None, waves=False):
    top, module, parameters = UNITS[unit]
    build_dir = BUILD / unit
    runner = get_runner("verilator")
    runner.build(
        sources=[REPO / path for path in SOURCES] + [REPO / "rtl" / "ingress" / f"{top}.sv"],
        includes=[REPO / "rtl" / "common"],
        hdl_toplevel=top,
        parameters=parameters,
        build_args=sim_options.build_args("-O2"),
        build_dir=build_dir,
        timescale=("1ns", "1ps"),
        waves=waves,
    )
    results = runner.test(
        test_module=module,
        hdl_toplevel=top,
        build_dir=build_dir,
        test_dir=build_dir,
        testcase=testcase,
        seed=sim_options.seed(),
        plusargs=sim_options.plusargs(f"ingress_{unit}"),
        extra_env={"PYTHONPATH": str(HERE)},
        waves=waves,
    )
    tests, failures = get_results(results)
    return tests, failures


@pytest.mark.parametrize("unit", sorted(UNITS))
def test_unit(unit):
    tests, failures = run_unit(unit)
    assert tests > 0, "no test ran"
    assert failures == 0, f"{failures} of {tests} {unit} tests failed"


def main():
    parser = argparse.ArgumentParser(description="ingress unit testbenches")
    parser.add_argument("units", nargs="*", help=", ".join(sorted(UNITS)))
    parser.add_argument("--test", help="one test of the unit")
    parser.add_argument("--waves", action="store_true")
    args = parser.parse_args()
    failed = 0
    for unit in args.units or sorted(UNITS):
        tests, failures = run_unit(unit, args.test, args.waves)
        print(f"{unit}: {tests - failures} passed, {failures} failed")
        failed += failures
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
