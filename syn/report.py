#!/usr/bin/env python3
# =============================================================================
# report.py : synthesis summary by unit
# =============================================================================

import argparse
import re
import sys
from pathlib import Path

UNITS = {
    "sps_top": [
        "u_rx_parser0",
        "u_rx_parser1",
        "u_flow_lookup",
        "u_merge",
        "u_buffer_writer",
        "u_playout",
        "u_shaper",
        "u_egress",
        "u_regs",
        "u_stats",
    ],
    "sps_ptp_top": [
        "g_port[0]",
        "u_clock",
        "u_records",
        "u_match",
        "u_servo",
        "u_regs",
    ],
}

PORTS = "(ports)"
GLUE = "(top)"


class ReportError(Exception):
    pass


def read(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    text = path.read_text()
    if not text.strip():
        raise ReportError(f"empty report {path}")
    return text


def field(text, name, path):
    match = re.search(rf"^{name}\s+(-?[0-9.]+)\s*$", text, re.M)
    if not match:
        raise ReportError(f"no '{name}' in {path}")
    return float(match.group(1))


def unit_of(endpoint):
    if "/" not in endpoint:
        return PORTS
    cell = endpoint.rsplit("/", 1)[0]
    match = re.match(r"([^./]+)[./]", cell)
    return match.group(1) if match else GLUE


# -----------------------------------------------------------------------------
# Report files
# -----------------------------------------------------------------------------


def read_results(folder):
    path = folder / "results.rpt"
    text = read(path)
    return {
        "cells": int(field(text, "cells", path)),
        "registers": int(field(text, "registers", path)),
        "area": field(text, "area", path),
        "slack": field(text, "worst slack", path),
        "tns": field(text, "total negative slack", path),
    }


def read_units(folder):
    path = folder / "units.txt"
    lines = read(path).splitlines()
    if lines[0].split() != ["instance", "cells", "area", "macros"]:
        raise ReportError(f"unexpected header in {path}")
    units = {}
    for line in lines[1:]:
        name, cells, area, macros = line.split()
        units[GLUE if name == "-" else name] = {
            "cells": int(cells),
            "area": float(area),
            "macros": int(macros),
        }
    return units


def read_endpoints(folder):
    path = folder / "endpoints.rpt"
    pattern = re.compile(r"^Endpoint (\S+), slack (-?[0-9.]+)")
    endpoints = []
    for line in read(path).splitlines():
        match = pattern.match(line)
        if match:
            endpoints.append((match.group(1), float(match.group(2))))
    if not endpoints:
        raise ReportError(f"no timed endpoint in {path}")
    return endpoints


def read_paths(path):
    paths = []
    current = None
    for line in read(path).splitlines():
        match = re.match(r"^Endpoint (\S+), slack (-?[0-9.]+)", line)
        if match:
            current = {
                "end": match.group(1),
                "slack": float(match.group(2)),
                "start": "",
                "depth": 0,
            }
            paths.append(current)
            continue
        if current is None:
            continue
        match = re.match(r"^Startpoint ([^\s,]+)", line)
        if match:
            current["start"] = match.group(1)
            continue
        # One line per cell; the launching register's clock arc is no logic
        match = re.search(r"\s(\S+)/(\S+) -> (\S+) \(", line)
        if match and not (match.group(1) + "/" + match.group(2)) == current["start"]:
            current["depth"] += 1
    if not paths:
        raise ReportError(f"no path in {path}")
    return paths


def read_estimate(folder):
    path = folder / "estimate.rpt"
    pattern = re.compile(r"^Path from (\S+) to (\S+):.* slack (-?[0-9.]+)")
    worst = None
    for line in read(path).splitlines():
        match = pattern.match(line)
        if match:
            slack = float(match.group(3))
            if worst is None or slack < worst[2]:
                worst = (match.group(1), match.group(2), slack)
    if worst is None:
        raise ReportError(f"no path in {path}")
    return worst


# -----------------------------------------------------------------------------
# Constraints
# -----------------------------------------------------------------------------

EXCEPTIONS = (
    "set_false_path",
    "set_multicycle_path",
    "set_max_delay",
    "set_min_delay",
    "set_clock_groups",
)
UNREASONED = ("set_disable_timing", "set_case_analysis")


def read_ports(folder):
    path = folder / "ports.txt"
    ports = []
    for line in read(path).splitlines():
        name, direction, clock = line.split()
        ports.append((name, direction, clock == "1"))
    return ports


def sdc_commands(path):
    text = read(path).replace("\\\n", " ")
    return [line.strip() for line in text.splitlines() if line.strip() and not line.startswith("#")]


def port_names(command):
    names = []
    for braced, plain in re.findall(r"\[get_ports (?:\{([^}]*)\}|([^\s\]]+))\]", command):
        names.extend((braced or plain).split())
    return names


def check_constraints(folder):
    """Every port but a clock has both a minimum and a maximum delay, and
    every exception carries a -comment with its reason."""
    path = folder / "constraints.sdc"
    delays = {}
    exceptions = 0
    problems = []
    for command in sdc_commands(path):
        word = command.split()[0]
        if word in ("set_input_delay", "set_output_delay"):
            kind = "input" if word == "set_input_delay" else "output"
            bounds = [bound for bound in ("min", "max") if f"-{bound}" in command.split()]
            for name in port_names(command):
                delays.setdefault((kind, name), set()).update(bounds or ["both"])
        elif word in EXCEPTIONS:
            exceptions += 1
            if "-comment" not in command.split():
                problems.append(f"no reason given for: {command}")
        elif word in UNREASONED:
            problems.append(f"exception that cannot carry a reason: {command}")

    counts = {"input": 0, "output": 0}
    for name, direction, clock in read_ports(folder):
        if clock:
            continue
        kinds = {"input": ["input"], "output": ["output"], "inout": ["input", "output"]}[direction]
        for kind in kinds:
            bounds = delays.get((kind, name), set())
            if not {"min", "max"} <= bounds:
                problems.append(f"{kind} {name} lacks separate minimum and maximum delays")
            else:
                counts[kind] += 1
    if problems:
        shown = problems[:20]
        more = f" (and {len(problems) - len(shown)} more)" if len(problems) > len(shown) else ""
        raise ReportError(f"constraints in {path}:\n  " + "\n  ".join(shown) + more)
    return counts["input"], counts["output"], exceptions


# -----------------------------------------------------------------------------
# Summary
# -----------------------------------------------------------------------------


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("folder", type=Path, help="folder of one synthesis run")
    parser.add_argument("--top", required=True, help="top module of the run")
    args = parser.parse_args()
    folder = args.folder

    results = read_results(folder)
    units = read_units(folder)
    endpoints = read_endpoints(folder)
    estimate = read_estimate(folder)
    inputs, outputs, exceptions = check_constraints(folder)

    required = UNITS.get(args.top, [])
    missing = [name for name in required if name not in units]
    if missing:
        raise ReportError(f"no cells for {', '.join(missing)} in {folder / 'units.txt'}")

    worst = {}
    failing = {}
    for name, slack in endpoints:
        unit = unit_of(name)
        worst[unit] = min(worst.get(unit, slack), slack)
        if slack < 0:
            failing[unit] = failing.get(unit, 0) + 1

    paths = {}
    for unit in units:
        name = "_top" if unit == GLUE else unit
        if unit in worst:
            paths[unit] = read_paths(folder / "paths" / f"{name}.rpt")
    for unit in required:
        if unit not in paths:
            raise ReportError(f"no timed path ends in {unit}")

    total_macros = sum(unit["macros"] for unit in units.values())
    print(f"Synthesis of {args.top}")
    print()
    print(f"  worst slack          {results['slack']:10.1f} ps")
    print(f"  total negative slack {results['tns']:10.1f} ps")
    print(f"  failing endpoints    {sum(failing.values()):10d}")
    print(f"  cells                {results['cells']:10d}")
    print(f"  registers            {results['registers']:10d}")
    print(f"  macros               {total_macros:10d}")
    print(f"  area                 {results['area']:10.1f} um2")
    print(f"  estimate, derated    {estimate[2]:10.1f} ps ({estimate[0]} to {estimate[1]})")
    print()
    print(f"  Constraints: {inputs} input and {outputs} output bits with separate minimum and")
    print(f"  maximum delays, {exceptions} timing exceptions, each with its reason")
    print()

    header = f"  {'unit':<16} {'cells':>8} {'macros':>7} {'area um2':>10} {'slack ps':>9} {'failing':>8}"
    print(header)
    order = [unit for unit in required] + sorted(set(units) - set(required) - {GLUE})
    for unit in order + [GLUE, PORTS]:
        cells = units.get(unit, {"cells": 0, "area": 0.0, "macros": 0})
        slack = f"{worst[unit]:9.1f}" if unit in worst else f"{'-':>9}"
        if unit == PORTS and unit not in worst:
            continue
        print(
            f"  {unit:<16} {cells['cells']:8d} {cells['macros']:7d} {cells['area']:10.1f}"
            f" {slack} {failing.get(unit, 0):8d}"
        )
    print()

    print("Worst path of each unit, then every further failing path reported")
    print()
    for unit in order + [GLUE]:
        if unit not in paths:
            continue
        shown = [path for path in paths[unit] if path["slack"] < 0] or paths[unit][:1]
        for path in shown:
            print(f"  {unit:<16} slack {path['slack']:8.1f} ps  depth {path['depth']:3d}")
            print(f"    from {path['start']}")
            print(f"    to   {path['end']}")
        if failing.get(unit, 0) > len(shown):
            print(f"    and {failing[unit] - len(shown)} more failing endpoints")

    if results["slack"] < 0:
        print()
        print("Timing is not met.")
        return 1
    return 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except ReportError as error:
        print(f"report.py: {error}", file=sys.stderr)
        sys.exit(1)
