# =============================================================================
# sim_options.py : simulator options shared by every cocotb runner
# =============================================================================

import os
import uuid
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent

DEFAULT_SEED = 1

COMMON_BUILD_ARGS = ["--assert", "--x-initial", "unique"]
X_ASSIGN_ARGS = ["--x-assign", "unique"]
COVERAGE_BUILD_ARGS = ["--coverage-line", "--coverage-user"]


def seed(default=DEFAULT_SEED):
    """Seed of the random initial state and of cocotb's random module."""
    value = int(os.environ.get("SEED", default))
    if value <= 0:
        # The simulator takes a seed of zero as a request for a random one
        raise ValueError(f"SEED must be a positive integer, not {value}")
    return value


def coverage_enabled():
    return os.environ.get("SPS_COVERAGE", "") not in ("", "0")


def build_root():
    return Path(os.environ.get("SPS_BUILD_DIR", ROOT / "build")).resolve()


def coverage_dir():
    return Path(os.environ.get("COVERAGE_DIR", build_root() / "coverage")).resolve()


def build_args(*extra, x_assign=True):
    """Common build arguments, followed by the runner's own."""
    args = list(COMMON_BUILD_ARGS) + (X_ASSIGN_ARGS if x_assign else [])
    if coverage_enabled():
        args += COVERAGE_BUILD_ARGS
    return args + list(extra)


def plusargs(tag, *extra, default_seed=DEFAULT_SEED):
    """Random initial state on the fixed seed, and a coverage file per run."""
    value = seed(default_seed)
    print(f"{tag}: random initial state, seed {value}")
    args = ["+verilator+rand+reset+2", f"+verilator+seed+{value}"]
    if coverage_enabled():
        directory = coverage_dir()
        directory.mkdir(parents=True, exist_ok=True)
        name = f"{tag}.{uuid.uuid4().hex[:12]}.dat"
        args.append(f"+verilator+coverage+file+{directory / name}")
    return args + list(extra)
