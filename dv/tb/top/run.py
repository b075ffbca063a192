#!/usr/bin/env python3
# =============================================================================
# run.py : build sps_top and run the top-level cocotb tests
# =============================================================================

import argparse
import os
import sys
from pathlib import Path

from cocotb_tools.runner import Verilator

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[2]
MODEL = ROOT / "dv" / "model"

QUICK = ["test_registers", "test_datapath", "test_merge_cases"]
LONG = []


class TopVerilator(Verilator):
    """Verilator runner that makes only the top level visible to cocotb.

    Making every signal public multiplies the memory of the model build many
    times over for this design, and the testbench only drives and samples
    top-level ports.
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


def file_list():
    listed = os.environ.get("SPS_FILELIST")
    return Path(listed) if listed else ROOT / "rtl" / "sps_top.f"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("modules", nargs="*", help="test modules (default: quick suite)")
    parser.add_argument("--long", action="store_true", help="run the line-rate measurement")
    parser.add_argument("--testcase", default=None)
    parser.add_argument("--waves", action="store_true")
    parser.add_argument("--build-dir", default=str(ROOT / "build" / "verify" / "top"))
    parser.add_argument("--seed", default="1")
    args = parser.parse_args()

    modules = args.modules or (LONG if args.long else QUICK)
    build_dir = Path(args.build_dir)
    files = file_list()
    runner = TopVerilator()
    runner.build(
        sources=[],
        hdl_toplevel="sps_top",
        build_args=["-F", str(files), "-I" + str(ROOT / "rtl" / "common"), "--assert",
                    "-Wno-fatal", "-Wno-lint", "-Wno-style",
                    "-O2", "--x-assign", "unique", "--x-initial", "unique"],
        build_dir=build_dir,
        waves=args.waves,
        always=False,
        timescale=("1ns", "1ps"),
    )
    os.environ["PYTHONPATH"] = os.pathsep.join(
        [str(HERE), str(MODEL), os.environ.get("PYTHONPATH", "")])
    failed = 0
    for module in modules:
        results = runner.test(
            test_module=module,
            hdl_toplevel="sps_top",
            hdl_toplevel_lang="verilog",
            testcase=args.testcase,
            test_dir=HERE,
            build_dir=build_dir,
            results_xml=str(build_dir / f"{module}.xml"),
            waves=args.waves,
            seed=args.seed,
            extra_env={"PYTHONPATH": os.environ["PYTHONPATH"], "SPS_BUILD": str(build_dir)},
        )
        failed += count_failures(results)
    return 1 if failed else 0


def count_failures(results_xml):
    import xml.etree.ElementTree as tree
    failures = 0
    for case in tree.parse(results_xml).getroot().iter("testcase"):
        if case.find("failure") is not None or case.find("error") is not None:
            failures += 1
    return failures


if __name__ == "__main__":
    sys.exit(main())
