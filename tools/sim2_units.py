#!/usr/bin/env python3
# =============================================================================
# sim2_units.py : unit testbenches and their binds on Poppy
# =============================================================================
# Each unit's own runner is called with a stand-in for cocotb's Verilator
# runner, so the source, bind and parameter lists are those of the runner.

import argparse
import contextlib
import importlib.util
import io
import os
import re
import signal
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
DV = ROOT / "dv"
HOOK = ROOT / "tools" / "poppy_cocotb.sh"

# =============================================================================
# Units
# =============================================================================

# Name, runner, entry point and its arguments. The shaper's cycle tests and
# the register tests run as one session each, where pytest splits them.
UNITS = [
    ("rx_parser",       "ingress/test_ingress.py",            "run_unit",             ["rx_parser"]),
    ("flow_lookup",     "ingress/test_ingress.py",            "run_unit",             ["flow_lookup"]),
    ("buffer_writer",   "ingress/test_ingress.py",            "run_unit",             ["buffer_writer"]),
    ("merge",           "merge/test_merge_runner.py",         "test_merge",           []),
    ("time_map",        "time_map/test_time_map.py",          "test_time_map",        []),
    ("playout",         "playout/test_playout.py",            "test_playout",         []),
    ("playout_credits", "playout/test_playout_credits.py",    "test_playout_credits", []),
    ("pqueue",          "shaper/test_shaper_runner.py",       "test_pqueue",          [512, 48]),
    ("shaper",          "shaper/test_shaper_runner.py",       "test_shaper",          []),
    ("shaper_cycle",    "shaper/test_shaper_runner.py",       "_run",                 None),
    ("shaper_places",   "shaper/test_shaper_places.py",       "test_shaper_places",   []),
    ("egress",          "egress/test_egress.py",              "test_egress",          []),
    ("regs",            "regs/test_regs.py",                  "run",                  []),
    ("ptp_clock",       "ptp_clock/test_ptp_clock.py",        "run",                  []),
    ("ptp_sync",        "ptp_clock/test_sync.py",             "test_sync",            []),
    ("ptp_rx",          "ptp_tx/test_ptp_rx.py",              "test_ptp_rx",          []),
    ("ptp_tx",          "ptp_tx/test_ptp_tx.py",              "test_ptp_tx",          []),
    ("ptp_match",       "ptp_match/test_ptp_match_runner.py", "test_ptp_match",       None),
    ("ptp_servo",       "ptp_servo/test_ptp_servo_runner.py", "test_ptp_servo",       None),
    ("ptp_regs",        "ptp_regs/test_ptp_regs.py",          "run",                  []),
]

# Runners whose pytest fixture builds once for a list of tests. Each test
# runs as a session of its own, and a failing one does not stop the rest.
FIXTURE_UNITS = {"ptp_match": ("built", "TESTS"), "ptp_servo": ("built", "TESTS")}


def entry_arguments(name, module):
    if name == "shaper_cycle":
        return ["sps_shaper", module.SHAPER_SOURCES, "tb_shaper_cycle", None]
    return next(arguments for unit, _, _, arguments in UNITS if unit == name)


# =============================================================================
# Memory guard
# =============================================================================

def tree_rss(pid):
    """Resident size in bytes of a process and all its descendants."""
    children = {}
    for status in Path("/proc").glob("[0-9]*/stat"):
        try:
            fields = status.read_text().rsplit(")", 1)[1].split()
        except OSError:
            continue
        children.setdefault(int(fields[1]), []).append(int(status.parent.name))
    total, stack = 0, [pid]
    while stack:
        current = stack.pop()
        stack += children.get(current, [])
        try:
            for line in Path(f"/proc/{current}/status").read_text().splitlines():
                if line.startswith("VmRSS:"):
                    total += int(line.split()[1]) * 1024
        except OSError:
            pass
    return total


# =============================================================================
# Stand-in runner
# =============================================================================

class Run:
    def __init__(self, label):
        self.label = label
        self.tests = 0
        self.failed = 0
        self.status = 0
        self.seconds = 0.0
        self.peak_rss = 0
        self.note = ""


class Sim2Runner:

    def __init__(self, unit, build_root, runner_dir, options):
        self.unit = unit
        self.build_root = build_root
        self.runner_dir = runner_dir
        self.options = options
        self.build_kwargs = None
        self.runs = []
        self.error = ""

    def build(self, sources=(), includes=(), hdl_toplevel=None, parameters=None, defines=None, **_):
        self.build_kwargs = {"sources": [Path(s) for s in sources],
                             "includes": [Path(i) for i in includes],
                             "parameters": dict(parameters or {}),
                             "defines": dict(defines or {})}

    @property
    def binds(self):
        """Bind files whose target module is among the sources."""
        sources = self.build_kwargs["sources"]
        modules = {name for source in sources
                   for name in re.findall(r"^\s*module\s+(\w+)", source.read_text(), re.M)}
        return [source for source in sources if source.name.endswith("_sva.sv")
                and set(re.findall(r"^\s*bind\s+(\w+)", source.read_text(), re.M)) & modules]

    def test(self, test_module, hdl_toplevel, testcase=None, test_filter=None, extra_env=None,
             plusargs=(), seed=None, **_):
        label = self.unit if not self.runs else f"{self.unit}.{len(self.runs)}"
        build_dir = self.build_root / label
        build_dir.mkdir(parents=True, exist_ok=True)
        results = build_dir / f"results_{test_module}.xml"

        # Simulator arguments
        arguments = []
        for include in self.build_kwargs["includes"]:
            arguments += ["-I", str(include)]
        for name, value in self.build_kwargs["defines"].items():
            arguments += ["-D", f"{name}={value}"]
        for name, value in self.build_kwargs["parameters"].items():
            arguments += ["-G", f"{name}={value}"]
        arguments += [str(source) for source in self.build_kwargs["sources"]]
        arguments += [arg for arg in plusargs if arg and not arg.startswith("+verilator+")]
        if seed is not None:
            arguments += ["--seed", str(seed)]

        # Environment of the session
        env = dict(os.environ)
        env.pop("COCOTB_TEST_FILTER", None)
        env.update({key: str(value) for key, value in (extra_env or {}).items()})
        if testcase:
            names = testcase.split(",") if isinstance(testcase, str) else list(testcase)
            env["COCOTB_TEST_FILTER"] = r"\.(" + "|".join(rf".*{re.escape(n.strip())}" for n in names) + ")$"
        if test_filter:
            env["COCOTB_TEST_FILTER"] = test_filter
        if seed is not None:
            env["COCOTB_RANDOM_SEED"] = str(seed)
        python_path = [self.runner_dir, DV, DV / "model"]
        python_path += [Path(p) for p in (extra_env or {}).get("PYTHONPATH", "").split(":") if p]
        command = [str(HOOK), str(build_dir), hdl_toplevel, test_module,
                   ":".join(str(p) for p in python_path)] + arguments

        run = Run(label)
        start = time.monotonic()
        with open(build_dir / "run.log", "w") as log:
            log.write(" ".join(command) + "\n\n")
            log.flush()
            process = subprocess.Popen(command, stdout=log, stderr=subprocess.STDOUT, env=env,
                                       start_new_session=True)
            while process.poll() is None:
                time.sleep(2)
                run.peak_rss = max(run.peak_rss, tree_rss(process.pid))
                elapsed = time.monotonic() - start
                if run.peak_rss > self.options.max_rss_gb * 2**30:
                    run.note = f"stopped at {run.peak_rss / 2**30:.1f} GB"
                elif elapsed > self.options.timeout:
                    run.note = f"stopped after {elapsed:.0f} s"
                else:
                    continue
                os.killpg(process.pid, signal.SIGKILL)
                process.wait()
        run.seconds = time.monotonic() - start
        run.status = process.returncode

        summary = [line for line in (build_dir / "run.log").read_text().splitlines()
                   if "passed," in line and "simulator errors" in line]
        if summary:
            match = re.match(r"(\d+) passed, (\d+) failed", summary[-1])
            run.failed = int(match.group(2))
            run.tests = int(match.group(1)) + run.failed
        self.runs.append(run)
        return results


# =============================================================================
# Units in turn
# =============================================================================

def load_runner(path):
    spec = importlib.util.spec_from_file_location(f"sim2_{path.parent.name}_{path.stem}", path)
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module


def run_fixture_tests(module, entry, fixture, tests):
    # A pytest fixture refuses a direct call, so its own function is taken
    runner = getattr(module, fixture).__wrapped__()
    for test in getattr(module, tests):
        with contextlib.suppress(AssertionError):
            getattr(module, entry)(runner, test)


def run_unit(name, runner_file, entry, build_root, options):
    import cocotb_tools.runner

    path = DV / "tb" / runner_file
    for directory in (DV, path.parent):
        if str(directory) not in sys.path:
            sys.path.insert(0, str(directory))
    stand_in = Sim2Runner(name, build_root, path.parent, options)
    cocotb_tools.runner.get_runner = lambda _simulator: stand_in

    # The runners' own result checks are not all alike, and some runners
    # have none, so the verdict comes from the sessions recorded here. What
    # they print tells of Verilator's random start, which does not apply.
    try:
        with contextlib.redirect_stdout(io.StringIO()):
            module = load_runner(path)
            if name in FIXTURE_UNITS:
                run_fixture_tests(module, entry, *FIXTURE_UNITS[name])
            else:
                getattr(module, entry)(*entry_arguments(name, module))
    except Exception as error:
        stand_in.error = f"{type(error).__name__}: {error}"
    return stand_in


def main():
    parser = argparse.ArgumentParser(description="unit testbenches with their binds on Poppy")
    parser.add_argument("units", nargs="*", help=", ".join(unit for unit, *_ in UNITS))
    parser.add_argument("--build", type=Path, required=True, help="build folder, absolute")
    parser.add_argument("--stop", action="store_true", help="stop at the first failing unit")
    parser.add_argument("--timeout", type=float, default=3600, help="seconds a session")
    parser.add_argument("--max-rss-gb", type=float, default=6.0, help="memory of a session")
    options = parser.parse_args()

    known = {unit: (runner, entry) for unit, runner, entry, _ in UNITS}
    unknown = [unit for unit in options.units if unit not in known]
    if unknown:
        parser.error(f"unknown units: {', '.join(unknown)}")
    os.environ.pop("SPS_LONG", None)

    rows, failures = [], []
    for name in options.units or list(known):
        print(f"sim2: {name} ...", flush=True)
        stand_in = run_unit(name, *known[name], options.build.resolve(), options)
        if not stand_in.runs:
            print(f"sim2: {name}: no session ran. {stand_in.error}", flush=True)
            rows.append((name, 0, 0, "FAIL no session", 0.0))
            failures.append(name)
        for run in stand_in.runs:
            good = run.status == 0 and run.tests > 0
            verdict = "pass" if good else f"FAIL {run.note}".strip()
            binds = len(stand_in.binds) if stand_in.build_kwargs else 0
            rows.append((run.label, run.tests, binds, verdict, run.seconds))
            print(f"sim2: {run.label}: {run.tests - run.failed} of {run.tests} passed, exit "
                  f"{run.status}, {run.seconds:.0f} s, {run.peak_rss / 2**30:.1f} GB {run.note}",
                  flush=True)
            if not good:
                failures.append(run.label)
        if failures and options.stop:
            break

    print(f"\n{'unit':<18}{'tests':>6}{'binds':>6}  {'result':<28}{'time':>8}")
    for label, tests, binds, verdict, seconds in rows:
        print(f"{label:<18}{tests:>6}{binds:>6}  {verdict:<28}{seconds:>7.0f}s")
    if failures:
        print(f"\nfailed: {' '.join(failures)} (logs in {options.build.resolve()}/<unit>/run.log)")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
