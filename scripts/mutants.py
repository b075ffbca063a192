#!/usr/bin/env python3
# =============================================================================
# mutants.py : draw and run one-line RTL faults
# =============================================================================
"""Draw one-line faults in the unit RTL and run each against its test.

draw   picks lines with shuf from a fixed random source and appends rows to
       the table; rows already drawn are kept, so a later draw only adds.
run    applies each fault to a copy of the tree and runs the test named in
       its row there; a build error or a time-out is not a kill. A line that
       moved is followed by its text, and a row whose line is gone or that no
       longer builds fails until it leaves the table.
"""

import argparse
import csv
import os
import re
import shutil
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
BUILD = Path(os.environ.get("MUTANT_BUILD_DIR", ROOT / "build" / "mutants")).resolve()
WAIVERS = ROOT / "dv" / "mutants" / "waivers.txt"
FIELDS = ["id", "unit", "file", "line", "kind", "old", "new", "test"]

# A mutant runs in a copy of these, with its own build folders
COPIED = ["rtl", "dv", "formal", "pytest.ini"]
SCRUBBED_ENV = {"COVERAGE", "SPS_COVERAGE", "COVERAGE_DIR", "SPS_BUILD_TAG", "COCOTB_TEST_FILTER",
                "TESTCASE", "MERGE_TESTCASE", "SHAPER_TESTCASE", "SPS_LONG"}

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
    "ptp_clock": "dv/tb/ptp_clock",
    "ptp_ports": "dv/tb/ptp_tx",
    "ptp_records": "dv/tb/ptp_regs",
    "ptp_match": "dv/tb/ptp_match",
    "ptp_servo": "dv/tb/ptp_servo",
}

# The PTP core's units share one folder, so they are named by their files
UNIT_FILES = {
    "ptp_clock": ["sps_ptp_clock.sv", "sps_ptp_clock_tod.sv", "sps_ptp_perout.sv",
                  "sps_ptp_events.sv"],
    "ptp_ports": ["sps_ptp_rx_port.sv", "sps_ptp_tx_port.sv", "sps_ptp_parse.sv",
                  "sps_ptp_stamp.sv", "sps_ptp_tx_pipe.sv"],
    "ptp_records": ["sps_ptp_records.sv", "sps_ptp_regs.sv", "sps_ptp_counters.sv",
                    "sps_ptp_regs_events.sv", "sps_ptp_regs_refuse.sv"],
    "ptp_match": ["sps_ptp_match.sv"],
    "ptp_servo": ["sps_ptp_servo.sv", "sps_ptp_servo_mul.sv", "sps_ptp_servo_pi.sv",
                  "sps_ptp_servo_step.sv", "sps_ptp_servo_control.sv", "sps_ptp_servo_offset.sv"],
}

# Each block elaborates from its own top and file list
BLOCKS = [("rtl/ptp/", "sps_ptp_top", "rtl/sps_ptp_top.f"), ("rtl/", "sps_top", "rtl/sps_top.f")]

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
    for path in unit_files(unit):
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


def unit_files(unit):
    if unit in UNIT_FILES:
        return [ROOT / "rtl" / "ptp" / name for name in UNIT_FILES[unit]]
    return sorted((ROOT / "rtl" / unit).glob("*.sv"))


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

def locate(lines, row):
    """Index of the row's line, following it where it moved."""
    index = int(row["line"]) - 1
    if index < len(lines) and lines[index].strip() == row["old"]:
        return index
    # A moved line is taken at the copy of its text nearest its old place
    moved = [number for number, text in enumerate(lines) if text.strip() == row["old"]]
    if not moved:
        return None
    return min(moved, key=lambda number: (abs(number - index), number))


def apply(row, copy):
    path = copy / row["file"]
    lines = path.read_text().splitlines(keepends=True)
    index = locate(lines, row)
    if index is None:
        return None
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    path.write_text("".join(lines))
    return index + 1


def builds(copy, row):
    """The mutated design still elaborates."""
    top, file_list = next((top, file_list) for prefix, top, file_list in BLOCKS
                          if row["file"].startswith(prefix))
    result = subprocess.run(
        ["verilator", "--lint-only", "-Wno-fatal", "-Wno-lint", "-Wno-style",
         "--top-module", top, "-F", file_list],
        cwd=copy, capture_output=True, text=True)
    return result.returncode == 0


def test_command(row):
    """Pytest arguments and environment of a row's test column.

    An entry is a pytest path or node id, optionally followed by @ and the
    names of cocotb tests, separated by commas, that the run is limited to.
    """
    targets, names = [], []
    for entry in row["test"].split():
        target, _, cocotb_names = entry.partition("@")
        targets.append(target)
        names += [name for name in cocotb_names.split(",") if name]
    environment = {key: value for key, value in os.environ.items()
                   if key not in SCRUBBED_ENV and not key.endswith("_BUILD_DIR")}
    if names:
        environment["COCOTB_TEST_FILTER"] = r"\.(" + "|".join(map(re.escape, names)) + r")$"
    return targets, environment


def run_one(row, timeout):
    """Apply one fault to a copy of the tree and run its test there."""
    start = time.monotonic()
    verdict, line = run_copy(row, timeout)
    return verdict, line, time.monotonic() - start


def run_copy(row, timeout):
    copy = BUILD / row["id"]
    shutil.rmtree(copy, ignore_errors=True)
    copy.mkdir(parents=True)
    for name in COPIED:
        source = ROOT / name
        if source.is_dir():
            shutil.copytree(source, copy / name, ignore=shutil.ignore_patterns(
                "__pycache__", "sim_build", "*.pyc"))
        else:
            shutil.copy2(source, copy / name)
    line = apply(row, copy)
    if line is None:
        return "line gone", None
    if not builds(copy, row):
        return "no build", line
    targets, environment = test_command(row)
    try:
        result = subprocess.run(
            [sys.executable, "-m", "pytest", "-q", "-x", "-p", "no:cacheprovider", *targets],
            cwd=copy, env=environment, capture_output=True, text=True, timeout=timeout)
    except subprocess.TimeoutExpired:
        return "time-out", line
    (copy / "pytest.log").write_text(result.stdout + result.stderr)
    if result.returncode == 1:
        verdict = "killed"
    elif result.returncode == 0:
        verdict = "survived"
    else:
        verdict = "error"
    if verdict != "error":
        shutil.rmtree(copy / "build", ignore_errors=True)
    return verdict, line


def read_waivers():
    """Survivors waived by an equivalence proof: id, proof script, reason."""
    waivers = {}
    if WAIVERS.exists():
        for text in WAIVERS.read_text().splitlines():
            if text.strip() and not text.startswith("#"):
                mutant, script, _ = text.split(None, 2)
                waivers[mutant] = script
    return waivers


def proved(mutant, script):
    """A waived survivor passes only when its proof passes now."""
    result = subprocess.run(["bash", str(ROOT / script), str(BUILD / "equiv")],
                            cwd=ROOT, capture_output=True, text=True)
    (BUILD / f"{mutant}-proof.log").write_text(result.stdout + result.stderr)
    return "equivalent" if result.returncode == 0 else "survived, proof failed"


def run(args):
    from concurrent.futures import ThreadPoolExecutor
    rows = [row for row in read_table()
            if (not args.units or row["unit"] in args.units)
            and (not args.ids or row["id"] in args.ids)]
    if not rows:
        print("no mutant selected")
        return 1
    def run_and_show(row):
        result = run_one(row, args.timeout)
        print(f"{row['id']} {result[0]} after {result[2]:.0f} s", flush=True)
        return result

    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        verdicts = list(pool.map(run_and_show, rows))
    waivers = read_waivers()
    failures = 0
    for row, (verdict, line, seconds) in zip(rows, verdicts):
        if verdict == "survived" and row["id"] in waivers:
            verdict = proved(row["id"], waivers[row["id"]])
        ok = verdict in ("killed", "equivalent")
        place = row["line"] if line in (None, int(row["line"])) else f"{row['line']}->{line}"
        note = ""
        if verdict in ("line gone", "no build"):
            note = "\tFAIL, the row leaves the table"
        elif not ok:
            note = "\tFAIL"
        print(f"{row['id']}\t{row['unit']}\t{row['file']}:{place}\t{seconds:4.0f} s\t{verdict}{note}")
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
    p_run.add_argument("--ids", nargs="*", default=[])
    p_run.add_argument("--timeout", type=int, default=600)
    p_run.add_argument("--jobs", type=int, default=4)
    args = parser.parse_args()
    if args.command == "draw":
        draw(args)
        return 0
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
