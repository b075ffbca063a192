# =============================================================================
# test_shaper_places.py : builds the shaper and runs the buffer place tests
# =============================================================================

import os
import sys
from pathlib import Path

from cocotb_tools.runner import get_runner

import sim_options

TB_DIR = Path(__file__).resolve().parent
ROOT = TB_DIR.parents[2]
BUILD_DIR = Path(os.environ.get("SHAPER_BUILD_DIR", ROOT / "build" / "shaper"))

SOURCES = [
    "rtl/pkg/sps_pkg.sv",
    "rtl/shaper/sps_shaper_pkg.sv",
    "rtl/common/sps_ram_1r1w.sv",
    "rtl/common/sps_fifo.sv",
    "rtl/ingress/sps_ram_fifo.sv",
    "rtl/shaper/sps_pqueue.sv",
    "rtl/shaper/sps_shaper_mul.sv",
    "rtl/shaper/sps_shaper_release.sv",
    "rtl/shaper/sps_regulator_issue.sv",
    "rtl/shaper/sps_regulator_pipe.sv",
    "rtl/shaper/sps_regulator_timer.sv",
    "rtl/shaper/sps_regulator.sv",
    "rtl/shaper/sps_scheduler_bypass.sv",
    "rtl/shaper/sps_scheduler.sv",
    "rtl/shaper/sps_shaper.sv",
    "formal/sps_fifo_sva.sv",
    "formal/sps_ram_fifo_sva.sv",
    "formal/sps_regulator_pipe_sva.sv",
]


def test_shaper_places():
    sys.path.insert(0, str(TB_DIR))
    # The build of the other shaper tests is shared
    build_dir = BUILD_DIR / "shaper"
    runner = get_runner("verilator")
    runner.build(
        sources=[ROOT / source for source in SOURCES],
        includes=[ROOT / "rtl" / "common"],
        hdl_toplevel="sps_shaper",
        build_dir=build_dir,
        build_args=sim_options.build_args("-Wno-fatal", "-Wno-UNUSEDPARAM", "-Wno-SYNCASYNCNET", "-O2"),
        timescale=("1ns", "1ps"),
    )
    runner.test(
        hdl_toplevel="sps_shaper",
        test_module="tb_shaper_places",
        build_dir=build_dir,
        test_dir=build_dir,
        plusargs=sim_options.plusargs("shaper_places"),
        seed=sim_options.seed(),
    )
