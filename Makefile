# =============================================================================
# Makefile : lint, elaboration, tests and models
# =============================================================================

TOP    := sps_top
RTL_F  := rtl/sps_top.f
BUILD  := build
PYTHON ?= python3

include tools/tools.mk

.PHONY: all lint lint-verilator lint-slang elab test model clean

all: lint elab test

# -----------------------------------------------------------------------------
# Lint
# -----------------------------------------------------------------------------

lint: lint-verilator lint-slang

lint-verilator:
	verilator --lint-only -Wall --top-module $(TOP) lint/waivers.vlt -F $(RTL_F)

lint-slang:
	slang --quiet --top $(TOP) -F $(RTL_F)

# -----------------------------------------------------------------------------
# Elaboration
# -----------------------------------------------------------------------------

elab:
	$(ELAB_CMD)

# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------

test:
	$(PYTHON) -m pytest -q dv

# -----------------------------------------------------------------------------
# Protocol models
# -----------------------------------------------------------------------------

model:
	$(MAKE) -C model

clean:
	rm -rf $(BUILD)
