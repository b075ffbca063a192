#!/usr/bin/env python3
# =============================================================================
# mutants.py : draw and run one-line RTL faults
# =============================================================================
"""Draw one-line faults in the unit RTL and run each against its test.

draw   picks lines with shuf from a fixed random source and appends rows to
       the table; rows already drawn are kept, so a later draw only adds.
run    applies each fault to a copy of the tree and runs the test named in
       its row there; a build error or a time-out is not a kill.
"""

import argparse
import csv
import os
import re
import shutil
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
BUILD = ROOT / "build" / "mutants"
WAIVERS = ROOT / "dv" / "mutants" / "waivers.txt"
FIELDS = ["id", "unit", "file", "line", "kind", "old", "new", "test"]

# -----------------------------------------------------------------------------
# Units and the test that exercises each
# -----------------------------------------------------------------------------

UNITS = {
    "ingress": "dv/tb/ingress",
    "merge": "dv/tb/merge",
    "playout": "dv/tb/playout",
    "shaper": "dv/tb/shaper",
    "egress": "dv/tb/egress",
    "regs": "dv/tb/regs",
}

# Files with a testbench of their own besides their unit's
TESTS = {
    "sps_time_map.sv": "dv/tb/time_map dv/tb/playout",
    "sps_pqueue.sv": "dv/tb/shaper dv/tb/playout",
}

# -----------------------------------------------------------------------------
# Fault operators, tried in this order on a drawn line
# -----------------------------------------------------------------------------

OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"(?<![<>=!])>=(?!=)", ">"),
    (r"(?<![<>=!])>(?![>=])", ">="),
    (r"\+ 1'b1", "- 1'b1"),
    (r" \+ ", " - "),
    (r" - ", " + "),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r" & ", " | "),
    (r" \| ", " & "),
    (r"!\(", "("),
    (r"~", ""),
]

CONTROL = re.compile(r"\bif\b|\bcase\b|valid|ready|state|enable|credit|\?")
CHECK = re.compile(r"assert|SPS_|\|->|\|=>|sva_|\$")
SKIP = re.compile(r"^\s*(//|`|import|localparam|parameter|typedef|logic|input|output|module|end|begin)")


def candidate_lines(unit):
    """Lines of a unit's RTL to which an operator applies."""
    lines = []
    for path in sorted((ROOT / "rtl" / unit_dir(unit)).glob("*.sv")):
        if path.name.endswith("_pkg.sv"):
            continue
        checks = 0
        for number, text in enumerate(path.read_text().splitlines(), start=1):
            # Assertion code is not design logic
            if re.match(r"\s*`ifdef SPS_ASSERTIONS_ON|\s*`ifndef SYNTHESIS", text):
                checks += 1
            elif checks and re.match(r"\s*`endif", text):
                checks -= 1
            if checks or SKIP.match(text) or CHECK.search(text):
                continue
            if fault_of(text) is None:
                continue
            kind = "control" if CONTROL.search(text) else "data"
            lines.append((unit, str(path.relative_to(ROOT)), number, kind))
    return lines


def unit_dir(unit):
    return unit


def fault_of(text):
    code = text.split("//")[0]
    for pattern, replacement in OPERATORS:
        if re.search(pattern, code):
            new = re.sub(pattern, replacement, code, count=1)
            if new != code:
                return new + text[len(code):]
    return None


def shuf(items, count, seed):
    """Pick count items with shuf and a fixed random source."""
    source = BUILD / f"random-{seed}"
    source.parent.mkdir(parents=True, exist_ok=True)
    source.write_bytes((f"{seed}\n" * 4096).encode())
    text = "\n".join("\t".join(map(str, item)) for item in items) + "\n"
    result = subprocess.run(
        ["shuf", "-n", str(count), f"--random-source={source}"],
        input=text, capture_output=True, text=True, check=True)
    return [tuple(line.split("\t")) for line in result.stdout.splitlines()]


# -----------------------------------------------------------------------------
# Table
# -----------------------------------------------------------------------------

def read_table():
    if not TABLE.exists():
        return []
    with TABLE.open() as handle:
        rows = [row for row in csv.DictReader(
            (line for line in handle if not line.startswith("#")),
            delimiter="\t")]
    return rows


def write_table(rows):
    TABLE.parent.mkdir(parents=True, exist_ok=True)
    with TABLE.open("w", newline="") as handle:
        handle.write("# Deliberate test bugs: one-line faults applied to copies of rtl/ only.\n")
        writer = csv.DictWriter(handle, fieldnames=FIELDS, delimiter="\t",
                                lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def draw(args):
    rows = read_table()
    taken = {(row["file"], row["line"]) for row in rows}
    per_unit = args.count // len(args.units)
    for unit in args.units:
        lines = [item for item in candidate_lines(unit)
                 if (item[1], str(item[2])) not in taken]
        for kind in ("control", "data"):
            pool = [item for item in lines if item[3] == kind]
            half = per_unit // 2 if kind == "data" else per_unit - per_unit // 2
            for unit_name, path, number, line_kind in shuf(pool, half, args.seed):
                old = (ROOT / path).read_text().splitlines()[int(number) - 1]
                rows.append({
                    "id": f"M{len(rows) + 1:02d}",
                    "unit": unit_name,
                    "file": path,
                    "line": number,
                    "kind": line_kind,
                    "old": old.strip(),
                    "new": fault_of(old).strip(),
                    "test": TESTS.get(Path(path).name, UNITS[unit_name]),
                })
    write_table(rows)
    print(f"{len(rows)} rows in {TABLE.relative_to(ROOT)}")


# -----------------------------------------------------------------------------
# Run
# -----------------------------------------------------------------------------

def apply(row, copy):
    path = copy / row["file"]
    lines = path.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        # A line that moved is followed when its text is unique in the file
        moved = [number for number, text in enumerate(lines) if text.strip() == row["old"]]
        if len(moved) != 1:
            return False
        index = moved[0]
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    path.write_text("".join(lines))
    return True


def builds(copy):
    """The mutated design still elaborates."""
    result = subprocess.run(
        ["verilator", "--lint-only", "-Wno-fatal", "-Wno-lint", "-Wno-style",
         "--top-module", "sps_top", "-F", "rtl/sps_top.f"],
        cwd=copy, capture_output=True, text=True)
    return result.returncode == 0


def run_one(row, timeout):
    """Apply one fault to a copy of the tree and run its test there."""
    copy = BUILD / row["id"]
    shutil.rmtree(copy, ignore_errors=True)
    shutil.copytree(ROOT, copy, ignore=shutil.ignore_patterns(
        ".git", "build", "__pycache__", "sim_build"))
    if not apply(row, copy):
        return "line gone"
    if not builds(copy):
        return "no build"
    try:
        result = subprocess.run(
            [sys.executable, "-m", "pytest", "-q", "-x", *row["test"].split()],
            cwd=copy, capture_output=True, text=True, timeout=timeout)
    except subprocess.TimeoutExpired:
        return "time-out"
    (copy / "pytest.log").write_text(result.stdout + result.stderr)
    return "killed" if result.returncode == 1 else (
        "survived" if result.returncode == 0 else "error")


def run(args):
    from concurrent.futures import ThreadPoolExecutor
    rows = [row for row in read_table()
            if not args.units or row["unit"] in args.units]
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        verdicts = list(pool.map(lambda row: run_one(row, args.timeout), rows))
    waived = {line.split()[0] for line in WAIVERS.read_text().splitlines()
              if line.strip() and not line.startswith("#")} if WAIVERS.exists() else set()
    failures = 0
    for row, verdict in zip(rows, verdicts):
        ok = verdict == "killed" or (verdict == "survived" and row["id"] in waived)
        print(f"{row['id']}\t{row['unit']}\t{row['file']}:{row['line']}\t{verdict}"
              + ("" if ok else "\tFAIL"))
        if not ok:
            failures += 1
    print(f"{len(rows) - failures} passed, {failures} failed")
    return 1 if failures else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    sub = parser.add_subparsers(dest="command", required=True)
    p_draw = sub.add_parser("draw")
    p_draw.add_argument("--count", type=int, default=30)
    p_draw.add_argument("--seed", type=int, default=20261220)
    p_draw.add_argument("--units", nargs="+", default=list(UNITS))
    p_run = sub.add_parser("run")
    p_run.add_argument("--units", nargs="*", default=[])
    p_run.add_argument("--timeout", type=int, default=900)
    p_run.add_argument("--jobs", type=int, default=4)
    args = parser.parse_args()
    if args.command == "draw":
        draw(args)
        return 0
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
