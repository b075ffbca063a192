# =============================================================================
# test_sync.py : two-flop synchronizer wrapper
# =============================================================================

import os
import random
import sys
from collections import deque
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import ReadOnly, RisingEdge, Timer

TB_DIR = Path(__file__).resolve().parent
ROOT = TB_DIR.parents[2]

STAGES = 3
WIDTH = 2
RESET_VALUE = 0b10
CLOCK_PS = 2_000
WATCHDOG_PS = 20_000 * CLOCK_PS


# =============================================================================
# Test
# =============================================================================

@cocotb.test(timeout_time=WATCHDOG_PS, timeout_unit="ps")
async def test_sync_delay_and_reset(dut):
    """Each bit shows STAGES edges after it is sampled, and the reset value while and after reset."""
    rng = random.Random(31)
    dut.rst_ni.set(Immediate(0))
    dut.d_i.set(Immediate(0))
    await Timer(1, unit="ns")
    cocotb.start_soon(Clock(dut.clk_i, CLOCK_PS, unit="ps").start())
    for trial in range(6):
        for _ in range(3):
            await RisingEdge(dut.clk_i)
            await ReadOnly()
            assert dut.q_o.value.to_unsigned() == RESET_VALUE, "output not at its reset value in reset"
        await RisingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        sampled = deque([RESET_VALUE] * STAGES)
        for cycle in range(rng.randint(50, 2000)):
            value = rng.randrange(1 << WIDTH)
            dut.d_i.value = value
            await ReadOnly()
            got = dut.q_o.value.to_unsigned()
            assert got == sampled[0], f"trial {trial} cycle {cycle}: q_o {got:02b}, expected {sampled[0]:02b}"
            sampled.popleft()
            sampled.append(value)
            await RisingEdge(dut.clk_i)
        # Reset asserted between edges
        await Timer(rng.randint(100, CLOCK_PS - 100), unit="ps")
        dut.rst_ni.value = 0
        await ReadOnly()
        assert dut.q_o.value.to_unsigned() == RESET_VALUE, "reset is not asynchronous"


# =============================================================================
# Runner
# =============================================================================

def test_sync():
    from cocotb_tools.check_results import get_results
    from cocotb_tools.runner import get_runner

    import sim_options
    build_dir = Path(os.environ.get("PTP_CLOCK_BUILD_DIR", sim_options.build_root() / "ptp_clock")) / "sync"
    runner = get_runner("verilator")
    runner.build(sources=[ROOT / "rtl/common/sps_sync.sv"],
                 includes=[ROOT / "rtl/common"],
                 hdl_toplevel="sps_sync",
                 parameters={"STAGES": STAGES, "WIDTH": WIDTH, "RESET_VALUE": f"{WIDTH}'d{RESET_VALUE}"},
                 build_args=sim_options.build_args("-Wno-fatal", "-Wno-lint", "-Wno-style"),
                 build_dir=build_dir)
    results = runner.test(hdl_toplevel="sps_sync",
                          test_module="test_sync",
                          test_dir=TB_DIR,
                          build_dir=build_dir,
                          seed=sim_options.seed(),
                          plusargs=sim_options.plusargs("sync"),
                          results_xml=str(build_dir / "results.xml"))
    total, failed = get_results(results)
    assert total > 0, "no test ran"
    assert failed == 0, f"{failed} of {total} synchronizer tests failed"


if __name__ == "__main__":
    sys.path.insert(0, str(ROOT / "dv"))
    test_sync()
