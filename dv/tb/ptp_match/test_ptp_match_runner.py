# =============================================================================
# test_ptp_match_runner.py : builds sps_ptp_match and runs its testbench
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
    "rtl/ptp/sps_ptp_match.sv",
    "formal/sps_ptp_match_sva.sv",
]

TESTS = ["random_exchanges", "back_to_back", "epoch_inside_exchange", "configuration_writes",
         "stale_in_both_directions", "stale_pairs_in_a_row", "bad_origin",
         "clear_discards_pipeline"]


def build_dir():
    return sim_options.build_root() / "ptp_match"


@pytest.fixture(scope="module")
def built():
    sys.path.insert(0, str(TB_DIR))
    runner = get_runner("verilator")
    runner.build(
        sources=[ROOT / source for source in SOURCES],
        includes=[ROOT / "rtl" / "common"],
        hdl_toplevel="sps_ptp_match",
        build_dir=build_dir(),
        build_args=sim_options.build_args("-Wno-fatal", "-Wno-UNUSEDPARAM", "-Wno-SYNCASYNCNET",
                                          "-O2"),
        timescale=("1ns", "1ps"),
    )
    return runner


@pytest.mark.parametrize("test", TESTS)
def test_ptp_match(built, test):
    results = built.test(
        hdl_toplevel="sps_ptp_match",
        test_module="tb_ptp_match",
        build_dir=build_dir(),
        test_dir=build_dir() / test,
        testcase=test,
        plusargs=sim_options.plusargs(f"ptp_match_{test}"),
        seed=sim_options.seed(),
        extra_env={"PYTHONPATH": os.pathsep.join([str(TB_DIR), str(ROOT / "dv"),
                                                  os.environ.get("PYTHONPATH", "")])},
    )
    total, failed = get_results(Path(results))
    assert total > 0, "no test ran"
    assert failed == 0, f"{test} failed"
