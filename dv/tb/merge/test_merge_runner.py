# =============================================================================
# test_merge_runner.py : builds sps_merge and runs its testbench
# =============================================================================

import os
import sys
from pathlib import Path

from cocotb_tools.check_results import get_results
from cocotb_tools.runner import get_runner

import sim_options

TB_DIR = Path(__file__).resolve().parent
ROOT = TB_DIR.parents[2]
BUILD_DIR = ROOT / os.environ.get("MERGE_BUILD_DIR", "build/merge")

SOURCES = [
    "rtl/pkg/sps_pkg.sv",
    "rtl/merge/sps_merge_pkg.sv",
    "rtl/common/sps_ram_1r1w.sv",
    "rtl/merge/sps_merge_rules.sv",
    "rtl/merge/sps_merge_state.sv",
    "rtl/merge/sps_merge_order.sv",
    "rtl/merge/sps_slot_manager.sv",
    "rtl/merge/sps_merge.sv",
    "formal/sps_slot_manager_sva.sv",
]


def test_merge():
    sys.path.insert(0, str(TB_DIR))
    runner = get_runner("verilator")
    runner.build(
        sources=[ROOT / s for s in SOURCES],
        includes=[ROOT / "rtl" / "common"],
        hdl_toplevel="sps_merge",
        build_dir=BUILD_DIR,
        build_args=sim_options.build_args("-Wno-fatal", "-Wno-UNUSEDPARAM", "-Wno-SYNCASYNCNET", "-O2"),
        timescale=("1ns", "1ps"),
    )
    results = runner.test(
        hdl_toplevel="sps_merge",
        test_module="test_merge",
        build_dir=BUILD_DIR,
        test_dir=BUILD_DIR,
        testcase=os.environ.get("MERGE_TESTCASE") or None,
        plusargs=sim_options.plusargs("merge", default_seed=7),
        seed=sim_options.seed(),
    )
    total, failed = get_results(Path(results))
    assert total > 0, "no test ran"
    assert failed == 0, f"{failed} of {total} merge tests failed"


if __name__ == "__main__":
    test_merge()
