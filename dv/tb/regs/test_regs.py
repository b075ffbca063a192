# =============================================================================
# test_regs.py : build and run the register testbench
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
BUILD_DIR = sim_options.build_root() / "regs"

SOURCES = [
    ROOT / "rtl/pkg/sps_pkg.sv",
    ROOT / "rtl/pkg/sps_reg_pkg.sv",
    ROOT / "rtl/pkg/sps_h3_pkg.sv",
    ROOT / "rtl/regs/sps_regs_pkg.sv",
    ROOT / "rtl/common/sps_ram_1rw.sv",
    ROOT / "rtl/common/sps_ram_1r1w.sv",
    ROOT / "rtl/common/sps_axil_slave.sv",
    ROOT / "rtl/regs/sps_regs.sv",
    ROOT / "rtl/regs/sps_counter_bank.sv",
    ROOT / "rtl/regs/sps_stats.sv",
    TB_DIR / "tb_regs.sv",
    ROOT / "formal/sps_counter_bank_sva.sv",
]

TESTS = re.findall(r"@cocotb\.test\([^)]*\)\nasync def (\w+)", (TB_DIR / "tb_regs.py").read_text())


def run(sources=SOURCES, testcase=None, seed=None):
    if str(TB_DIR) not in sys.path:
        sys.path.insert(0, str(TB_DIR))
    runner = get_runner("verilator")
    runner.build(
        sources=sources,
        includes=[ROOT / "rtl/common"],
        hdl_toplevel="tb_regs",
        build_dir=BUILD_DIR / "sim",
        # Random values for explicit X assignments take the simulator past
        # 11 GB on this build, so they are left out here
        build_args=sim_options.build_args("-Wno-fatal", "-O2", x_assign=False),
    )
    results = runner.test(
        hdl_toplevel="tb_regs",
        test_module="tb_regs",
        test_dir=BUILD_DIR,
        results_xml=str(BUILD_DIR / f"results_{testcase or 'all'}.xml"),
        build_dir=BUILD_DIR / "sim",
        testcase=testcase,
        seed=seed if seed is not None else sim_options.seed(),
        plusargs=sim_options.plusargs(f"regs_{testcase or 'all'}"),
    )
    total, failed = get_results(results)
    assert total > 0, "no test ran"
    assert failed == 0, f"{failed} of {total} register tests failed"


@pytest.mark.parametrize("testcase", TESTS)
def test_regs(testcase):
    run(testcase=testcase)


if __name__ == "__main__":
    run()
