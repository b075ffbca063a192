# =============================================================================
# Makefile : lint, elaboration, tests, synthesis and models
# =============================================================================

TOP    := sps_top
RTL_F  := rtl/sps_top.f
BUILD  := build
PYTHON ?= python3

include tools/tools.mk

.DEFAULT_GOAL := all

.PHONY: all lint lint-verilator lint-slang elab test mutants synth formal model clean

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

# Each folder runs as its own pytest session, so the Verilator builds of the
# units overlap; TEST_JOBS sets how many run at once.
TEST_JOBS  ?= 4
TEST_SUITES := model tests tb/ingress tb/merge tb/playout tb/time_map \
               tb/shaper tb/egress tb/regs tb/top

test:
	$(MAKE) --no-print-directory -k -j$(TEST_JOBS) -O $(addprefix test/,$(TEST_SUITES))

test/%:
	$(PYTHON) -m pytest -q dv/$*

# The line-rate measurement runs with the top-level suite
test/tb/top: export SPS_LONG = 1

# One-line faults of the table in dv/mutants, each against its unit's tests.
# The merge, playout and register shares stay out until each of their faults
# is caught (see the README's known issues).
MUTANT_UNITS ?= ingress shaper egress

mutants:
	$(PYTHON) scripts/mutants.py run --jobs $(TEST_JOBS) --units $(MUTANT_UNITS)

# -----------------------------------------------------------------------------
# Synthesis
# -----------------------------------------------------------------------------

synth:
	$(SYNTH_RECIPE)

# -----------------------------------------------------------------------------
# Formal proofs, outside CI
# -----------------------------------------------------------------------------

formal:
	$(MAKE) -C formal -k -j8

# -----------------------------------------------------------------------------
# Protocol models
# -----------------------------------------------------------------------------

model:
	$(MAKE) -C model

clean:
	rm -rf $(BUILD)
