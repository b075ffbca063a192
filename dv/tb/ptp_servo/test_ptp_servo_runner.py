# =============================================================================
# test_ptp_servo_runner.py : builds sps_ptp_servo and runs its testbench
# =============================================================================

import os
import sys
from pathlib import Path

import pytest
from cocotb_tools.check_results import get_results
from cocotb_tools.runner import get_runner

import sim_options

TB_DIR = Path(__file__).resolve().parent
ROOT = TB_DIR.parents[2]

SOURCES = [
    "rtl/ptp/sps_ptp_pkg.sv",
    "rtl/ptp/sps_ptp_servo_mul.sv",
    "rtl/ptp/sps_ptp_servo_pi.sv",
    "rtl/ptp/sps_ptp_servo_step.sv",
    "rtl/ptp/sps_ptp_servo_control.sv",
    "rtl/ptp/sps_ptp_servo_offset.sv",
    "rtl/ptp/sps_ptp_servo.sv",
    "formal/sps_ptp_servo_sva.sv",
]

TESTS = ["lock_plus_100ppm", "lock_minus_100ppm", "late_delay_req_paths", "holdover_integral",
         "holdover_across_wrap", "parent_seconds_away", "master_jumps_seconds",
         "parent_longer_path", "software_set_during_step", "disable_during_update",
         "random_rules", "stale_at_take", "enable_integral_saturates", "eight_offsets_beyond",
         "outliers_reload_filter", "negative_delay_locked", "frequency_clamp",
         "holdover_refresh_after_step", "holdover_take_near_timeout", "reenable_during_processing",
         "configuration_at_take", "enable_written_over_enable", "disable_at_step_slot",
         "disable_before_step"]


def build_dir():
    return sim_options.build_root() / "ptp_servo"


@pytest.fixture(scope="module")
def built():
    sys.path.insert(0, str(TB_DIR))
    runner = get_runner("verilator")
    runner.build(
        sources=[ROOT / source for source in SOURCES],
        includes=[ROOT / "rtl" / "common"],
        hdl_toplevel="sps_ptp_servo",
        build_dir=build_dir(),
        build_args=sim_options.build_args("-Wno-fatal", "-Wno-UNUSEDPARAM", "-Wno-SYNCASYNCNET",
                                          "-O2"),
        timescale=("1ns", "1ps"),
    )
    return runner


@pytest.mark.parametrize("test", TESTS)
def test_ptp_servo(built, test):
    results = built.test(
        hdl_toplevel="sps_ptp_servo",
        test_module="tb_ptp_servo",
        build_dir=build_dir(),
        test_dir=build_dir() / test,
        testcase=test,
        plusargs=sim_options.plusargs(f"ptp_servo_{test}"),
        seed=sim_options.seed(),
        extra_env={"PYTHONPATH": os.pathsep.join([str(TB_DIR), str(ROOT / "dv"),
                                                  os.environ.get("PYTHONPATH", "")])},
    )
    total, failed = get_results(Path(results))
    assert total > 0, "no test ran"
    assert failed == 0, f"{test} failed"
