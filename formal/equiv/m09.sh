#!/usr/bin/env bash
# =============================================================================
# m09.sh : build mutant M09 and prove it equivalent
# =============================================================================
# Usage: m09.sh [BUILD_DIR]
# Sets up m09.sby in BUILD_DIR/m09, writes the mutant there by applying the
# old and new text of row M09 in dv/mutants/mutants.tsv to the copied file,
# and runs the proof. sby exits non-zero unless the proof passes.
set -euo pipefail

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../.." && pwd)
work=$(realpath -m "${1:-$root/build/formal/equiv}")/m09

IFS=$'\t' read -r _ _ file line _ old new _ \
  < <(grep -P '^M09\t' "$root/dv/mutants/mutants.tsv")

cd "$here"
sby -f --setup -d "$work" m09.sby
src=$work/src/$file
if [[ $(grep -cF -- "$old" "$src") != 1 ]] || ! sed -n "${line}p" "$src" | grep -qF -- "$old"; then
  echo "m09.sh: the old text is not once in $file, at line $line" >&2
  exit 1
fi
mkdir -p "$work/src/m09"
OLD=$old NEW=$new awk -v n="$line" 'NR == n {
    i = index($0, ENVIRON["OLD"])
    $0 = substr($0, 1, i - 1) ENVIRON["NEW"] substr($0, i + length(ENVIRON["OLD"]))
  } { print }' "$src" > "$work/src/m09/sps_slot_manager.sv"
diff "$src" "$work/src/m09/sps_slot_manager.sv" || true
exec sby "$work"
