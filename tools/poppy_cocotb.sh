#!/usr/bin/env bash
# =============================================================================
# poppy_cocotb.sh : run a cocotb test module on the Poppy simulator
# =============================================================================
# Usage: poppy_cocotb.sh BUILD_DIR TOPLEVEL MODULE PYTHONPATH FILE...
# FILE may be "-F list" pairs. The simulator exits 0 on failed tests, so the
# verdict comes from the results file.
set -euo pipefail

build_dir=$1
toplevel=$2
module=$3
python_path=$4
shift 4

mkdir -p "$build_dir"
results="$build_dir/results_${module}.xml"
rm -f "$results"

python=$(command -v python3)
libpython=$(python3 -c 'import find_libpython; print(find_libpython.find_libpython())')
entry=$(python3 -c 'import cocotb_tools.config as c; print(c.pygpi_entry_point())')

cd "$build_dir"
COCOTB_TEST_MODULES="$module" \
COCOTB_TOPLEVEL="$toplevel" \
TOPLEVEL_LANG=verilog \
PYGPI_PYTHON_BIN="$python" \
GPI_USERS="$libpython;$entry" \
PYTHONPATH="$python_path" \
COCOTB_RESULTS_FILE="$results" \
poppy sim "$@" --top "$toplevel" --timescale 1ns/1ps \
  -vpi "$(cocotb-config --lib-name-path vpi icarus)"

python3 - "$results" <<'PY'
import sys
from pathlib import Path
from cocotb_tools.check_results import get_results
total, failed = get_results(Path(sys.argv[1]))
print(f"{total - failed} passed, {failed} failed")
sys.exit(1 if failed or total == 0 else 0)
PY
