#!/usr/bin/env python3
# =============================================================================
# gate_registers.py : register reset values for the gate-level testbench
# =============================================================================

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent.parent / "dv" / "model"))

from sps_model import params as p  # noqa: E402

# STATUS follows the initialization pass and the hash registers have no
# fixed reset value, so they are left out.
lines = [
    f"{register.address:04x}{register.reset:08x}"
    for register in p.REGISTERS
    if register.reset is not None and register.name != "STATUS"
]

Path(sys.argv[1]).write_text("\n".join(lines) + "\n")
print(f"{len(lines)} registers written to {sys.argv[1]}")
