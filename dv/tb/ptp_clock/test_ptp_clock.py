# =============================================================================
# test_ptp_clock.py : build and run the PTP clock testbench
# =============================================================================

import os
import re
import sys
from pathlib import Path

import pytest
from cocotb_tools.check_results import get_results
from cocotb_tools.runner import get_runner

import sim_options

TB_DIR = Path(__file__).resolve().parent
ROOT = TB_DIR.parents[2]
BUILD_DIR = Path(os.environ.get("PTP_CLOCK_BUILD_DIR", sim_options.build_root() / "ptp_clock"))

SOURCES = [
    ROOT / "rtl/ptp/sps_ptp_pkg.sv",
    ROOT / "rtl/ptp/sps_ptp_clock_tod.sv",
    ROOT / "rtl/ptp/sps_ptp_perout.sv",
    ROOT / "rtl/ptp/sps_ptp_events.sv",
    ROOT / "rtl/ptp/sps_ptp_clock.sv",
    ROOT / "formal/sps_ptp_clock_sva.sv",
]

TESTS = re.findall(r"@cocotb\.test\([^)]*\)\nasync def (\w+)",
                   (TB_DIR / "tb_ptp_clock.py").read_text())


def build():
    runner = get_runner("verilator")
    runner.build(
        sources=SOURCES,
        includes=[ROOT / "rtl/common"],
        hdl_toplevel="sps_ptp_clock",
        build_dir=BUILD_DIR / "sim",
        build_args=sim_options.build_args("-Wno-fatal", "-Wno-lint", "-Wno-style", "-O2"),
    )
    return runner


def run(testcase=None):
    if str(TB_DIR) not in sys.path:
        sys.path.insert(0, str(TB_DIR))
    runner = build()
    tag = testcase or "all"
    results = runner.test(
        hdl_toplevel="sps_ptp_clock",
        test_module="tb_ptp_clock",
        test_dir=TB_DIR,
        build_dir=BUILD_DIR / "sim",
        testcase=testcase,
        seed=sim_options.seed(),
        plusargs=sim_options.plusargs(f"ptp_clock_{tag}"),
        results_xml=str(BUILD_DIR / f"results_{tag}.xml"),
    )
    total, failed = get_results(results)
    assert total > 0, "no test ran"
    assert failed == 0, f"{failed} of {total} clock tests failed"


@pytest.mark.parametrize("testcase", TESTS)
def test_ptp_clock(testcase):
    run(testcase)


if __name__ == "__main__":
    run(sys.argv[1] if len(sys.argv) > 1 else None)
