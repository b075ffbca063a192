# =============================================================================
# test_ptp_regs.py : build and run the PTP register testbench
# =============================================================================

import re
import sys
from pathlib import Path

import pytest
from cocotb_tools.check_results import get_results
from cocotb_tools.runner import get_runner

import sim_options

TB_DIR = Path(__file__).resolve().parent
ROOT = TB_DIR.parents[2]
BUILD_DIR = sim_options.build_root() / "ptp_regs"

SOURCES = [
    ROOT / "rtl/ptp/sps_ptp_pkg.sv",
    ROOT / "rtl/ptp/sps_ptp_reg_pkg.sv",
    ROOT / "rtl/ptp/sps_ptp_regs_pkg.sv",
    ROOT / "rtl/common/sps_fifo.sv",
    ROOT / "rtl/common/sps_ram_1r1w.sv",
    ROOT / "rtl/common/sps_axil_slave.sv",
    ROOT / "rtl/ptp/sps_ptp_records.sv",
    ROOT / "rtl/ptp/sps_ptp_counters.sv",
    ROOT / "rtl/ptp/sps_ptp_regs_events.sv",
    ROOT / "rtl/ptp/sps_ptp_regs_refuse.sv",
    ROOT / "rtl/ptp/sps_ptp_regs.sv",
    TB_DIR / "tb_ptp_regs.sv",
]

TESTS = re.findall(r"@cocotb\.test\([^)]*\)\nasync def (\w+)", (TB_DIR / "tb_ptp_regs.py").read_text())


def build():
    runner = get_runner("verilator")
    runner.build(
        sources=SOURCES,
        includes=[ROOT / "rtl/common"],
        hdl_toplevel="tb_ptp_regs",
        build_dir=BUILD_DIR / "sim",
        build_args=sim_options.build_args("-Wno-fatal", "-O2"),
    )
    return runner


def run(testcase=None, seed=None):
    if str(TB_DIR) not in sys.path:
        sys.path.insert(0, str(TB_DIR))
    runner = build()
    results = runner.test(
        hdl_toplevel="tb_ptp_regs",
        test_module="tb_ptp_regs",
        test_dir=TB_DIR,
        results_xml=str(BUILD_DIR / f"results_{testcase or 'all'}.xml"),
        build_dir=BUILD_DIR / "sim",
        testcase=testcase,
        seed=seed if seed is not None else sim_options.seed(),
        plusargs=sim_options.plusargs(f"ptp_regs_{testcase or 'all'}"),
    )
    total, failed = get_results(results)
    assert total > 0, "no test ran"
    assert failed == 0, f"{failed} of {total} PTP register tests failed"


@pytest.mark.parametrize("testcase", TESTS)
def test_ptp_regs(testcase):
    run(testcase=testcase)


if __name__ == "__main__":
    run()
