# =============================================================================
# test_top.py : builds sps_top and runs each top-level testcase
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

# Longest first, so that parallel sessions finish together
QUICK_MODULES = ["test_port_lag", "test_line_rate", "test_performance", "test_full_scale",
                 "test_merge_cases", "test_errors", "test_review_cases", "test_datapath",
                 "test_reset", "test_scheduling", "test_registers"]


# =============================================================================
# Build
# =============================================================================

class TopVerilator(Verilator):
    """Verilator runner that makes only the top-level ports visible to cocotb.

    Making every signal public multiplies the memory and build time of this
    design many times over, and the testbench touches only the top ports.
    """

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


def file_list():
    listed = os.environ.get("SPS_FILELIST")
    return Path(listed).resolve() if listed else rtl_root() / "sps_top.f"


def build_dir():
    base = Path(os.environ.get("SPS_BUILD_DIR", ROOT / "build")).resolve()
    tag = os.environ.get("SPS_BUILD_TAG")
    return base / (f"top_{tag}" if tag else "top")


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
    runner = TopVerilator()
    runner.build(
        sources=[],
        hdl_toplevel="sps_top",
        build_args=sim_options.build_args("-F", str(file_list()), "-I" + str(rtl_root() / "common"),
                                          "-Wno-fatal", "-Wno-lint", "-Wno-style", "-O2"),
        build_dir=directory,
        waves=bool(os.environ.get("SPS_WAVES")),
        always=False,
        timescale=("1ns", "1ps"),
    )
    return runner, directory


@pytest.fixture(scope="session")
def top_build():
    # Sessions that run one module each share a build made beforehand, so
    # that they do not run the compiler on one folder at the same time
    if os.environ.get("SPS_TOP_PREBUILT", "") not in ("", "0"):
        return TopVerilator(), build_dir()
    return build_top()


# =============================================================================
# Testcases
# =============================================================================

def run_case(top_build, module, name):
    runner, directory = top_build
    python_path = os.pathsep.join([str(HERE), str(MODEL), os.environ.get("PYTHONPATH", "")])
    results = runner.test(
        test_module=module,
        hdl_toplevel="sps_top",
        hdl_toplevel_lang="verilog",
        testcase=name,
        test_dir=directory,
        build_dir=directory,
        results_xml=str(directory / f"{module}.{name}.xml"),
        waves=bool(os.environ.get("SPS_WAVES")),
        seed=sim_options.seed(),
        plusargs=sim_options.plusargs(f"top_{module}.{name}"),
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


@pytest.mark.parametrize("module,name", cases(QUICK_MODULES))
def test_top(top_build, module, name):
    run_case(top_build, module, name)


if __name__ == "__main__":
    import sys

    if sys.argv[1:] == ["--modules"]:
        print(" ".join(QUICK_MODULES))
    else:
        build_top()

