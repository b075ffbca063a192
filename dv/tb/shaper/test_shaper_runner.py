# =============================================================================
# test_shaper_runner.py : builds the queue and the shaper and runs their tests
# =============================================================================

import os
import sys
from pathlib import Path

import pytest
from cocotb_tools.runner import get_runner

TB_DIR = Path(__file__).resolve().parent
ROOT = TB_DIR.parents[2]
BUILD_DIR = Path(os.environ.get("SHAPER_BUILD_DIR", ROOT / "build" / "shaper"))

PQUEUE_SOURCES = [
    "rtl/common/sps_ram_1r1w.sv",
    "rtl/shaper/sps_pqueue.sv",
]

SHAPER_SOURCES = [
    "rtl/pkg/sps_pkg.sv",
    "rtl/shaper/sps_shaper_pkg.sv",
    "rtl/common/sps_ram_1r1w.sv",
    "rtl/common/sps_fifo.sv",
    "rtl/ingress/sps_ram_fifo.sv",
    "rtl/shaper/sps_pqueue.sv",
    "rtl/shaper/sps_shaper_mul.sv",
    "rtl/shaper/sps_shaper_release.sv",
    "rtl/shaper/sps_regulator.sv",
    "rtl/shaper/sps_scheduler.sv",
    "rtl/shaper/sps_shaper.sv",
]

BUILD_ARGS = ["--assert", "-Wno-fatal", "-Wno-UNUSEDPARAM", "-Wno-SYNCASYNCNET", "-O2",
              "--x-assign", "unique", "--x-initial", "unique"]


def _check(results):
    text = results.read_text()
    assert "<failure" not in text and "<error" not in text, f"failures in {results}"


def _run(top, sources, module, build_dir, parameters=None, env=None, test_filter=None):
    sys.path.insert(0, str(TB_DIR))
    runner = get_runner("verilator")
    runner.build(
        sources=[ROOT / s for s in sources],
        includes=[ROOT / "rtl" / "common"],
        hdl_toplevel=top,
        build_dir=build_dir,
        build_args=BUILD_ARGS,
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
        plusargs=[os.environ.get("SHAPER_RAND_RESET", "+verilator+rand+reset+2")],
        extra_env=env or {},
        seed=1,
    )
    _check(Path(results))


@pytest.mark.parametrize("leaves,key_w", [(512, 48), (64, 81)])
def test_pqueue(leaves, key_w):
    _run("sps_pqueue", PQUEUE_SOURCES, "tb_pqueue", BUILD_DIR / f"pqueue_{leaves}_{key_w}",
         parameters={"LEAVES": leaves, "KEY_W": key_w},
         env={"PQUEUE_LEAVES": str(leaves), "PQUEUE_KEY_W": str(key_w)})


def test_shaper():
    _run("sps_shaper", SHAPER_SOURCES, "tb_shaper", BUILD_DIR / "shaper")


# Cycle tests listed in the known issues run as nodes of their own, so that
# the list names them without hiding a failure of the others.
CYCLE_OWN_NODES = ["release_after_departure", "port_rate_change"]


@pytest.mark.parametrize("case", ["agreement"] + CYCLE_OWN_NODES)
def test_shaper_cycle(case):
    if case == "agreement":
        test_filter = "^(?!.*(" + "|".join(CYCLE_OWN_NODES) + ")$)"
    else:
        test_filter = f"\\.{case}$"
    _run("sps_shaper", SHAPER_SOURCES, "tb_shaper_cycle", BUILD_DIR / "shaper",
         test_filter=test_filter)


if __name__ == "__main__":
    test_pqueue(512, 48)
