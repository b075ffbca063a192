#!/usr/bin/env python3
# =============================================================================
# report.py : layout results and sign-off by unit
# =============================================================================

import argparse
import json
import re
import subprocess
import sys
import tempfile
from pathlib import Path

PLATFORM = "asap7"
CORNERS = ("WC", "BC")


class ReportError(Exception):
    pass


def read(path):
    if not path.is_file():
        raise ReportError(f"missing {path}")
    text = path.read_text()
    if not text.strip():
        raise ReportError(f"empty {path}")
    return text


def metric(path, name):
    values = json.loads(read(path))
    if name not in values:
        raise ReportError(f"no {name} in {path}")
    return values[name]


# -----------------------------------------------------------------------------
# Flow outputs of one unit
# -----------------------------------------------------------------------------


def route_faults(logs, reports):
    """Violations left by the router, and opens among them."""
    # The router leaves its report empty when nothing is left
    drc_file = reports / "5_route_drc.rpt"
    if not drc_file.is_file():
        raise ReportError(f"missing {drc_file}")
    drc = drc_file.read_text()
    violations = len(re.findall(r"^violation type:", drc, re.M))
    log = read(logs / "5_2_route.log")
    if "Complete detail routing" not in log:
        raise ReportError(f"detailed routing did not finish in {logs / '5_2_route.log'}")
    # The router prints a table only for an iteration that leaves violations,
    # so a clean last iteration leaves an older table at the end of the log
    opens = 0
    tables = log.split("Viol/Layer")
    clean = re.search(r"Number of violations = 0\b", tables[-1]) is not None
    if len(tables) > 1 and not clean:
        for line in tables[-1].splitlines()[1:]:
            fields = line.split()
            if not fields or not fields[-1].isdigit():
                break
            if fields[0] == "Open":
                opens = sum(int(value) for value in fields[1:])
    counted = metric(logs / "5_2_route.json", "detailedroute__route__drc_errors")
    return max(violations, int(counted)), opens


def liberty_files(logs):
    pattern = re.compile(r"^read_liberty -corner (\S+) (\S+)$", re.M)
    files = {corner: [] for corner in CORNERS}
    for corner, path in pattern.findall(read(logs / "6_report.log")):
        files.setdefault(corner, []).append(path)
    for corner in CORNERS:
        if not files[corner]:
            raise ReportError(f"no Liberty file of corner {corner} in {logs / '6_report.log'}")
    return files


def corner_slacks(unit, logs, results):
    """Worst setup and hold slack at each corner, timed by the open timer on
    the routed netlist, its constraints and its extracted parasitics, and the
    recovery and removal slack of the reset release among them."""
    for name in ("6_final.v", "6_final.sdc", "6_final.spef"):
        read(results / name)
    lines = [f"define_corners {' '.join(CORNERS)}"]
    for corner, paths in liberty_files(logs).items():
        lines += [f"read_liberty -corner {corner} {path}" for path in paths]
    lines += [
        f"read_verilog {results / '6_final.v'}",
        f"link_design {unit}",
        f"read_sdc {results / '6_final.sdc'}",
        "set_propagated_clock [get_clocks clk_i]",
        f"read_spef {results / '6_final.spef'}",
    ]
    for corner in CORNERS:
        for kind, option in (("setup", "-max"), ("hold", "-min")):
            lines += [
                f'puts "slack {corner} {kind}"',
                f"report_checks -scenes {corner} -path_delay {option[1:]} -format slack_only -digits 3",
            ]
    with tempfile.NamedTemporaryFile("w", suffix=".tcl") as script:
        script.write("\n".join(lines) + "\n")
        script.flush()
        run = subprocess.run(["sta", "-no_splash", "-exit", script.name], capture_output=True, text=True)
    # One table of slack by path group follows each marker. Recovery and
    # removal checks form the timer's asynchronous group, so they count in
    # the worst setup and hold slack as well.
    slacks = {}
    release = {}
    for block in re.split(r"^slack ", run.stdout, flags=re.M)[1:]:
        corner, kind = block.split()[:2]
        groups = dict(re.findall(r"^(\S+)\s+(-?[0-9.]+)$", block, re.M))
        if groups:
            slacks[(corner, kind)] = min(float(value) for value in groups.values())
        if "asynchronous" in groups:
            release[(corner, kind)] = float(groups["asynchronous"])
    if run.returncode != 0 or len(slacks) != 2 * len(CORNERS):
        tail = "\n".join((run.stdout + run.stderr).splitlines()[-10:])
        raise ReportError(f"timing of {unit} at {', '.join(CORNERS)} failed:\n{tail}")
    return slacks, release


def unit_results(folder, unit):
    logs = folder / unit / "logs" / PLATFORM / unit / "base"
    reports = folder / unit / "reports" / PLATFORM / unit / "base"
    results = folder / unit / "results" / PLATFORM / unit / "base"
    grt = logs / "5_1_grt.json"
    row = {
        "cells": int(metric(grt, "globalroute__design__instance__count__stdcell")),
        "macros": int(metric(grt, "globalroute__design__instance__count__macros")),
        "area": float(metric(grt, "globalroute__design__instance__area")),
    }
    row["drc"], row["opens"] = route_faults(logs, reports)
    try:
        row["slack"], row["release"] = corner_slacks(unit, logs, results)
    except ReportError as error:
        row["slack"] = None
        row["reason"] = str(error).splitlines()[0]
    return row


# -----------------------------------------------------------------------------
# Table
# -----------------------------------------------------------------------------


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("folder", type=Path, help="folder of the layout runs")
    parser.add_argument("units", nargs="+", help="units laid out")
    args = parser.parse_args()

    header = (
        f"{'unit':<20} {'cells':>7} {'macros':>6} {'area um2':>9}"
        f" {'WC setup':>9} {'WC hold':>8} {'BC setup':>9} {'BC hold':>8}"
        f" {'recovery':>9} {'removal':>8} {'DRC':>5} {'opens':>5}  result"
    )
    print(header)
    failed = 0
    for unit in args.units:
        try:
            row = unit_results(args.folder, unit)
        except ReportError as error:
            failed += 1
            print(f"{unit:<20} not complete: {error}")
            continue
        slack = row["slack"]
        if slack is None:
            failed += 1
            print(
                f"{unit:<20} {row['cells']:7d} {row['macros']:6d} {row['area']:9.1f}"
                f" {'-':>9} {'-':>8} {'-':>9} {'-':>8} {'-':>9} {'-':>8}"
                f" {row['drc']:5d} {row['opens']:5d}  fails, {row['reason']}"
            )
            continue
        signed_off = row["drc"] == 0 and row["opens"] == 0 and min(slack.values()) >= 0
        failed += not signed_off
        result = "signed off" if signed_off else "fails"

        # Worst recovery and removal over both corners
        release = row["release"]
        recovery = [value for (_, kind), value in release.items() if kind == "setup"]
        removal = [value for (_, kind), value in release.items() if kind == "hold"]
        recovery = f"{min(recovery):9.1f}" if recovery else f"{'-':>9}"
        removal = f"{min(removal):8.1f}" if removal else f"{'-':>8}"
        if not release:
            result += ", reset release not timed"

        print(
            f"{unit:<20} {row['cells']:7d} {row['macros']:6d} {row['area']:9.1f}"
            f" {slack[('WC', 'setup')]:9.1f} {slack[('WC', 'hold')]:8.1f}"
            f" {slack[('BC', 'setup')]:9.1f} {slack[('BC', 'hold')]:8.1f}"
            f" {recovery} {removal}"
            f" {row['drc']:5d} {row['opens']:5d}  {result}"
        )
    print()
    print(f"{len(args.units) - failed} of {len(args.units)} units signed off (slack in ps)")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
