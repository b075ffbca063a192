# =============================================================================
# test_shaper_runner.py : builds the queue and the shaper and runs their tests
# =============================================================================

import os
import sys
from pathlib import Path

import pytest
from cocotb_tools.runner import get_runner

import sim_options

TB_DIR = Path(__file__).resolve().parent
ROOT = TB_DIR.parents[2]
BUILD_DIR = Path(os.environ.get("SHAPER_BUILD_DIR", ROOT / "build" / "shaper"))

PQUEUE_SOURCES = [
    "rtl/common/sps_ram_1r1w.sv",
    "rtl/shaper/sps_pqueue.sv",
    "formal/sps_pqueue_ref.sv",
    "formal/sps_pqueue_sva.sv",
]

# The queue's checker keeps a reference heap of every leaf, which makes the
# shaper runs many times slower, so it is bound in the queue's own build only
SHAPER_SOURCES = [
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

BUILD_ARGS = sim_options.build_args("-Wno-fatal", "-Wno-UNUSEDPARAM", "-Wno-SYNCASYNCNET", "-O2")


def _check(results):
    text = results.read_text()
    assert "<failure" not in text and "<error" not in text, f"failures in {results}"


def _run(top, sources, module, build_dir, parameters=None, env=None, test_filter=None,
         build_args=None):
    sys.path.insert(0, str(TB_DIR))
    runner = get_runner("verilator")
    runner.build(
        sources=[ROOT / s for s in sources],
        includes=[ROOT / "rtl" / "common"],
        hdl_toplevel=top,
        build_dir=build_dir,
        build_args=build_args or BUILD_ARGS,
        parameters=parameters or {},
        timescale=("1ns", "1ps"),
    )
    results = runner.test(
        hdl_toplevel=top,
        test_module=module,
        build_dir=build_dir,
        test_dir=build_dir,
        testcase=os.environ.get("SHAPER_TESTCASE") or None,
        test_filter=None if os.environ.get("SHAPER_TESTCASE") else test_filter,
        plusargs=sim_options.plusargs(f"shaper_{module}", *os.environ.get("SHAPER_RAND_RESET", "").split()),
        extra_env=env or {},
        seed=sim_options.seed(),
    )
    _check(Path(results))


# CI runs the size of the regulator timer. The wide EDD key at a small size
# runs with the long runs.
LONG_RUN = os.environ.get("SPS_LONG", "") not in ("", "0")
PQUEUE_POINTS = [(512, 48), pytest.param(64, 81, marks=pytest.mark.skipif(
    not LONG_RUN, reason="long run, set SPS_LONG=1"))]


@pytest.mark.parametrize("leaves,key_w", PQUEUE_POINTS)
def test_pqueue(leaves, key_w):
    _run("sps_pqueue", PQUEUE_SOURCES, "tb_pqueue", BUILD_DIR / f"pqueue_{leaves}_{key_w}",
         parameters={"LEAVES": leaves, "KEY_W": key_w},
         env={"PQUEUE_LEAVES": str(leaves), "PQUEUE_KEY_W": str(key_w)})


def test_shaper():
    _run("sps_shaper", SHAPER_SOURCES, "tb_shaper", BUILD_DIR / "shaper")


# Cycle tests that have failed before, the long random case and the cases of
# the bypass registers run as nodes of their own, so that a failure is
# reported alone and the known issues can name it without hiding a failure of
# the others.
CYCLE_OWN_NODES = ["release_after_departure", "port_rate_change", "random_mixed",
                   "release_after_timer_entry", "backlogged_flow_spacing",
                   "buffered_pair_spacing", "registers_full", "bypass_due_against_root",
                   "bypass_peak_hold", "root_change", "class_two_in_register",
                   "equal_keys_register_and_root", "held_register_passed",
                   "register_waits_for_queue", "bypass_exact_hold", "register_entry_guard"]


@pytest.mark.parametrize("case", ["agreement"] + CYCLE_OWN_NODES)
def test_shaper_cycle(case):
    if case == "agreement":
        test_filter = "^(?!.*(" + "|".join(CYCLE_OWN_NODES) + ")$)"
    else:
        test_filter = f"\\.{case}$"
    _run("sps_shaper", SHAPER_SOURCES, "tb_shaper_cycle", BUILD_DIR / "shaper",
         test_filter=test_filter)


# The long-run rate over 200 ms runs outside CI (make test-rate-long), on a
# harness that needs no Python in each cycle. Its build leaves out the
# assertions, which the other shaper runs check, and is compiled for speed.
RATE_LONG = os.environ.get("SPS_RATE_LONG", "") not in ("", "0")
RATE_SOURCES = [source for source in SHAPER_SOURCES if not source.startswith("formal/")]
RATE_BUILD_ARGS = ["--x-initial", "unique", "--x-assign", "unique", "-Wno-fatal",
                   "-Wno-UNUSEDPARAM", "-Wno-SYNCASYNCNET", "-O3", "-CFLAGS", "-O2"]


@pytest.mark.skipif(not RATE_LONG, reason="long run, set SPS_RATE_LONG=1 or make test-rate-long")
def test_shaper_rate_long():
    _run("sps_shaper_rate_tb", RATE_SOURCES + ["dv/tb/shaper/sps_shaper_rate_tb.sv"],
         "tb_shaper_rate", BUILD_DIR / "rate", build_args=RATE_BUILD_ARGS)


if __name__ == "__main__":
    test_pqueue(512, 48)
