#!/usr/bin/env python3
# =============================================================================
# coverage.py : merge simulator coverage and check the targets
# =============================================================================

import argparse
import fnmatch
import re
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
EXCLUSIONS = ROOT / "dv" / "coverage_exclusions.txt"
TARGET = 90.0

BRANCH_ARMS = {"if", "else", "elsif", "case"}


# -----------------------------------------------------------------------------
# Coverage points
# -----------------------------------------------------------------------------

def read_points(path):
    """Points of a merged coverage file as dictionaries with their count."""
    points = []
    for line in path.read_text(errors="replace").splitlines():
        match = re.match(r"C '(.*)' (\d+)$", line)
        if not match:
            continue
        fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if item)
        fields["count"] = int(match.group(2))
        source = re.search(r"(?:^|/)(rtl/.+)$", fields.get("f", ""))
        if not source:
            continue
        fields["f"] = source.group(1)
        points.append(fields)
    return points


def span(text, default):
    lines = set()
    for part in (text or str(default)).split(","):
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


# -----------------------------------------------------------------------------
# Exclusions
# -----------------------------------------------------------------------------

def read_exclusions():
    rules = []
    for number, line in enumerate(EXCLUSIONS.read_text().splitlines(), start=1):
        if not line.strip() or line.lstrip().startswith("#"):
            continue
        parts = line.split(None, 3)
        if len(parts) < 4 or parts[0] not in ("ifdef", "function", "line"):
            raise SystemExit(f"{EXCLUSIONS.name}:{number}: expected kind, files, pattern and reason")
        rules.append({"kind": parts[0], "files": parts[1], "pattern": parts[2],
                      "reason": parts[3], "used": 0})
    return rules


def excluded_lines(file, rules):
    """Lines of an RTL file that the exclusion rules take out."""
    text = (ROOT / file).read_text().splitlines() if (ROOT / file).exists() else []
    lines = set()
    for rule in rules:
        if not fnmatch.fnmatch(file, rule["files"]):
            continue
        if rule["kind"] == "line":
            pattern = re.compile(rule["pattern"])
            found = {number for number, source in enumerate(text, start=1) if pattern.search(source)}
        elif rule["kind"] == "function":
            found = set()
            inside = False
            start = re.compile(rf"^\s*function\b.*\b({rule['pattern']})\s*\(")
            for number, source in enumerate(text, start=1):
                inside = inside or bool(start.search(source))
                if inside:
                    found.add(number)
                    inside = not re.match(r"\s*endfunction\b", source)
        else:
            found = set()
            depth = 0
            for number, source in enumerate(text, start=1):
                if depth:
                    found.add(number)
                    if re.match(r"\s*`(ifdef|ifndef)\b", source):
                        depth += 1
                    elif re.match(r"\s*`(endif|else)\b", source):
                        depth -= 1
                elif re.match(rf"\s*`ifdef\s+{re.escape(rule['pattern'])}\b", source):
                    found.add(number)
                    depth = 1
        rule["used"] += len(found)
        lines |= found
    return lines


# -----------------------------------------------------------------------------
# Figures
# -----------------------------------------------------------------------------

def unit_of(file):
    parts = Path(file).parts
    return parts[1] if len(parts) > 2 else "top"


def figures(points, rules):
    excluded = {}
    line_hits = defaultdict(int)
    arm_hits = defaultdict(int)
    covers = defaultdict(int)
    for point in points:
        file = point["f"]
        if file not in excluded:
            excluded[file] = excluded_lines(file, rules)
        kind = point.get("t", "")
        line = int(point.get("l", 0))
        if kind == "user":
            covers[(file, point.get("o", "?"))] += point["count"]
            continue
        if line in excluded[file]:
            continue
        if kind == "line":
            for number in span(point.get("S"), line) - excluded[file]:
                line_hits[(file, number)] += point["count"]
        if kind == "branch" or (kind == "line" and point.get("o") in BRANCH_ARMS):
            key = (file, line, point.get("n", ""), point.get("o", ""))
            arm_hits[key] += point["count"]
    return line_hits, arm_hits, covers


def declared_covers():
    names = {}
    for path in sorted((ROOT / "rtl").rglob("*.sv")):
        for match in re.finditer(r"`SPS_COVER\(\s*(\w+)", path.read_text()):
            names[(str(path.relative_to(ROOT)), match.group(1))] = 0
    return names


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def report(line_hits, arm_hits, covers, rules, out):
    units = sorted({unit_of(key[0]) for key in list(line_hits) + list(arm_hits)})
    rows = []
    totals = [0, 0, 0, 0]
    for unit in units:
        lines = [count for key, count in line_hits.items() if unit_of(key[0]) == unit]
        arms = [count for key, count in arm_hits.items() if unit_of(key[0]) == unit]
        counts = [sum(1 for c in lines if c), len(lines), sum(1 for c in arms if c), len(arms)]
        totals = [a + b for a, b in zip(totals, counts)]
        rows.append((unit, *counts))
    rows.append(("all", *totals))

    text = ["Unit        Lines                  Branches", "-" * 56]
    for unit, line_hit, line_total, arm_hit, arm_total in rows:
        text.append(f"{unit:<10}  {line_hit:>6}/{line_total:<6} {percent(line_hit, line_total):5.1f}%   "
                    f"{arm_hit:>6}/{arm_total:<6} {percent(arm_hit, arm_total):5.1f}%")

    per_file = defaultdict(lambda: [0, 0, 0, 0])
    for (file, _), count in line_hits.items():
        per_file[file][0] += bool(count)
        per_file[file][1] += 1
    for (file, *_), count in arm_hits.items():
        per_file[file][2] += bool(count)
        per_file[file][3] += 1
    text += ["", "File                                    Lines     Branches", "-" * 62]
    def shown(hit, total):
        return f"{percent(hit, total):5.1f}%" if total else "    -"

    for file, (line_hit, line_total, arm_hit, arm_total) in sorted(per_file.items()):
        text.append(f"{file:<38}  {shown(line_hit, line_total)}    {shown(arm_hit, arm_total)}")

    declared = declared_covers()
    for key, count in covers.items():
        declared[key] = declared.get(key, 0) + count
    missed = sorted(f"{file} {name}" for (file, name), count in declared.items() if not count)
    text += ["", f"Cover points: {len(declared) - len(missed)} of {len(declared)} hit"]
    text += [f"  missed {item}" for item in missed]

    unused = [rule for rule in rules if not rule["used"]]
    text += [f"  exclusion matches no line: {rule['kind']} {rule['files']} {rule['pattern']}"
             for rule in unused]

    (out / "report.txt").write_text("\n".join(text) + "\n")
    print("\n".join(text))
    line_total, arm_total = percent(totals[0], totals[1]), percent(totals[2], totals[3])
    failed = []
    if line_total < TARGET:
        failed.append(f"line coverage {line_total:.1f}% is below {TARGET:.0f}%")
    if arm_total < TARGET:
        failed.append(f"branch coverage {arm_total:.1f}% is below {TARGET:.0f}%")
    if missed:
        failed.append(f"{len(missed)} cover points missed")
    if unused:
        failed.append(f"{len(unused)} exclusions match no line")
    return failed


# -----------------------------------------------------------------------------
# Main
# -----------------------------------------------------------------------------

def main():
    parser = argparse.ArgumentParser(description="merge coverage files and check the targets")
    parser.add_argument("directory", type=Path, help="folder of the coverage files of the runs")
    args = parser.parse_args()
    out = args.directory.resolve()
    inputs = sorted(out.glob("*.dat"))
    if not inputs:
        print(f"coverage: no coverage files in {out}; run make test with COVERAGE=1 first")
        return 1
    out = out / "report"
    out.mkdir(exist_ok=True)
    merged = out / "merged.dat"
    subprocess.run(["verilator_coverage", "--write", str(merged), *map(str, inputs)], check=True)
    subprocess.run(["verilator_coverage", "--annotate", str(out / "annotated"),
                    "--annotate-min", "1", str(merged)], check=True, capture_output=True)
    print(f"{len(inputs)} coverage files merged into {merged}")
    rules = read_exclusions()
    failed = report(*figures(read_points(merged), rules), rules, out)
    for reason in failed:
        print(f"coverage: {reason}")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
