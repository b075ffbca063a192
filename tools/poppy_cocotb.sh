#!/usr/bin/env bash
# =============================================================================
# poppy_cocotb.sh : run a cocotb test module on the Poppy simulator
# =============================================================================
# Usage: poppy_cocotb.sh BUILD_DIR TOPLEVEL MODULE PYTHONPATH FILE...
# FILE may be "-F list" pairs, "-G NAME=VALUE", "-I DIR" or "+PLUSARG".
# COCOTB_TEST_FILTER and COCOTB_RANDOM_SEED pass through from the caller.
# A failed test still exits 0 from the simulator, and a failed assertion
# does not fail the test that was running, so the verdict takes both the
# results file and the simulator's exit status.
set -euo pipefail

build_dir=$1
toplevel=$2
module=$3
python_path=$4
shift 4

mkdir -p "$build_dir"
results="$build_dir/results_${module}.xml"
log="$build_dir/sim_${module}.log"
rm -f "$results" "$log"

python=$(command -v python3)
libpython=$(python3 -c 'import find_libpython; print(find_libpython.find_libpython())')
entry=$(python3 -c 'import cocotb_tools.config as c; print(c.pygpi_entry_point())')

cd "$build_dir"
status=0
COCOTB_TEST_MODULES="$module" \
COCOTB_TOPLEVEL="$toplevel" \
TOPLEVEL_LANG=verilog \
PYGPI_PYTHON_BIN="$python" \
GPI_USERS="$libpython;$entry" \
PYTHONPATH="$python_path" \
COCOTB_RESULTS_FILE="$results" \
poppy sim "$@" --top "$toplevel" --timescale 1ns/1ps \
  -vpi "$(cocotb-config --lib-name-path vpi icarus)" 2>&1 | tee "$log" || status=$?

# Assertion reports
errors=$(grep -c '^ERROR:' "$log" || true)
if [ "$errors" -gt 0 ]; then
  grep -A1 '^ERROR:' "$log" | grep -o 'Scope: .*\|assertion [A-Za-z0-9_]* failed' \
    | paste - - | sort | uniq -c | head -20
fi

python3 - "$results" "$status" "$errors" <<'PY'
import sys
from pathlib import Path
from cocotb_tools.check_results import get_results
results, status, errors = Path(sys.argv[1]), int(sys.argv[2]), int(sys.argv[3])
total, failed = get_results(results) if results.exists() else (0, 0)
print(f"{total - failed} passed, {failed} failed, {errors} simulator errors, exit status {status}")
sys.exit(1 if failed or total == 0 or errors or status else 0)
PY
