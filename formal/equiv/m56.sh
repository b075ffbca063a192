#!/usr/bin/env bash
# =============================================================================
# m56.sh : build mutant M56 and prove it equivalent
# =============================================================================
# Usage: m56.sh [BUILD_DIR]
# Sets up m56.sby in BUILD_DIR/m56, writes the mutant there by applying the
# old and new text of row M56 in dv/mutants/mutants.tsv to the copied file,
# and runs the proof. sby exits non-zero unless the proof passes.
set -euo pipefail

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../.." && pwd)
work=$(realpath -m "${1:-$root/build/formal/equiv}")/m56

IFS=$'\t' read -r _ _ file line _ old new _ \
  < <(grep -P '^M56\t' "$root/dv/mutants/mutants.tsv")

cd "$here"
sby -f --setup -d "$work" m56.sby
src=$work/src/$file
if [[ $(grep -cF -- "$old" "$src") != 1 ]] || ! sed -n "${line}p" "$src" | grep -qF -- "$old"; then
  echo "m56.sh: the old text is not once in $file, at line $line" >&2
  exit 1
fi
mkdir -p "$work/src/m56"
OLD=$old NEW=$new awk -v n="$line" 'NR == n {
    i = index($0, ENVIRON["OLD"])
    $0 = substr($0, 1, i - 1) ENVIRON["NEW"] substr($0, i + length(ENVIRON["OLD"]))
  } { print }' "$src" > "$work/src/m56/sps_ptp_match.sv"
diff "$src" "$work/src/m56/sps_ptp_match.sv" || true
exec sby "$work"
