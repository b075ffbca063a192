# =============================================================================
# test_ptp_top.py : builds the PTP core harness and runs each testcase
# =============================================================================

import ast
import os
import xml.etree.ElementTree as tree
from pathlib import Path

import pytest
from cocotb_tools.runner import Verilator

import sim_options

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[2]
MODEL = ROOT / "dv" / "model"
TOPLEVEL = "tb_ptp_top"

# Longest first, so that parallel sessions finish together
MODULES = ["test_closed_loop", "test_ptp_top_streams", "test_ptp_top_random", "test_ptp_top_one_step",
           "test_ptp_top_records", "test_ptp_top_clock", "test_ptp_top_counter_reads", "test_ptp_top_matcher",
           "test_ptp_top_reset", "test_ptp_top_registers"]


# =============================================================================
# Build
# =============================================================================

class TopVerilator(Verilator):
    """Verilator runner that makes only the harness ports visible to cocotb."""

    def _build_command(self):
        commands = super()._build_command()
        first = []
        for argument in commands[0]:
            if argument == "--public-flat-rw":
                first += ["--public-depth", "1"]
            else:
                first.append(argument)
        return [first] + list(commands[1:])


def rtl_root():
    return Path(os.environ.get("SPS_RTL_ROOT", ROOT / "rtl")).resolve()


def build_dir():
    base = Path(os.environ.get("SPS_BUILD_DIR", ROOT / "build")).resolve()
    return base / "ptp_top"


def cocotb_testcases(module):
    """Names of the cocotb tests of a module, read without importing it."""
    source = (HERE / f"{module}.py").read_text()
    names = []
    for node in ast.parse(source).body:
        if not isinstance(node, ast.AsyncFunctionDef):
            continue
        for decorator in node.decorator_list:
            target = decorator.func if isinstance(decorator, ast.Call) else decorator
            if isinstance(target, ast.Attribute) and target.attr == "test":
                names.append(node.name)
    return names


def cases(modules):
    return [(module, name) for module in modules if (HERE / f"{module}.py").exists()
            for name in cocotb_testcases(module)]


def build_top():
    directory = build_dir()
    rtl = rtl_root()
    runner = TopVerilator()
    # Units that the file list does not name yet are found in their folders
    runner.build(
        sources=[HERE / "tb_ptp_top.sv"],
        hdl_toplevel=TOPLEVEL,
        build_args=sim_options.build_args("-F", str(rtl / "sps_ptp_top.f"), "-y", str(rtl / "ptp"),
                                          "-y", str(rtl / "common"), "-I" + str(rtl / "common"),
                                          "-Wno-fatal", "-Wno-lint", "-Wno-style", "-O2"),
        build_dir=directory,
        waves=bool(os.environ.get("SPS_WAVES")),
        always=False,
        timescale=("1ns", "1ps"),
    )
    return runner, directory


@pytest.fixture(scope="session")
def top_build():
    # Sessions that run one module each share a build made beforehand
    if os.environ.get("SPS_TOP_PREBUILT", "") not in ("", "0"):
        return TopVerilator(), build_dir()
    return build_top()


# =============================================================================
# Testcases
# =============================================================================

def run_case(top_build, module, name):
    runner, directory = top_build
    python_path = os.pathsep.join([str(HERE), str(MODEL), str(ROOT / "dv"), os.environ.get("PYTHONPATH", "")])
    results = runner.test(
        test_module=module,
        hdl_toplevel=TOPLEVEL,
        hdl_toplevel_lang="verilog",
        testcase=name,
        test_dir=directory / "runs" / f"{module}.{name}",
        build_dir=directory,
        results_xml=str(directory / f"{module}.{name}.xml"),
        waves=bool(os.environ.get("SPS_WAVES")),
        seed=sim_options.seed(),
        plusargs=sim_options.plusargs(f"ptp_top_{module}.{name}"),
        extra_env={"PYTHONPATH": python_path, "SPS_BUILD": str(directory)},
    )
    ran = 0
    failures = []
    for case in tree.parse(results).getroot().iter("testcase"):
        ran += 1
        for outcome in ("failure", "error"):
            element = case.find(outcome)
            if element is not None:
                failures.append(f"{case.get('name')}: {element.get('message') or outcome}")
    assert ran, f"{module}.{name} did not run"
    assert not failures, "; ".join(failures)


@pytest.mark.parametrize("module,name", cases(MODULES))
def test_ptp_top(top_build, module, name):
    run_case(top_build, module, name)


if __name__ == "__main__":
    import sys

    if sys.argv[1:] == ["--modules"]:
        print(" ".join(MODULES))
    elif sys.argv[1:] == ["--cases"]:
        # One session per testcase spreads the longer modules over the cores
        print(" ".join(f"{module}-{name}" for module, name in cases(MODULES)))
    else:
        build_top()
