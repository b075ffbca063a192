# =============================================================================
# Makefile : lint, elaboration, tests, synthesis and models
# =============================================================================

TOP    := sps_top
RTL_F  := rtl/sps_top.f
BUILD  := build

# The PTP core, a block of its own
PTP_TOP := sps_ptp_top
PTP_F   := rtl/sps_ptp_top.f
PTP_SDC := syn/sps_ptp_top.sdc
PYTHON ?= python3

include tools/tools.mk
include tools/sim2_units.mk

.DEFAULT_GOAL := all

.PHONY: all lint lint-verilator lint-slang lint-ptp elab elab-engine elab-ptp synth-ptp test test-long test-rate-long coverage mutants \
        synth formal model clean

all: lint elab test

# -----------------------------------------------------------------------------
# Lint
# -----------------------------------------------------------------------------

lint: lint-verilator lint-slang lint-ptp

lint-verilator:
	verilator --lint-only -Wall --top-module $(TOP) lint/waivers.vlt -F $(RTL_F)

lint-slang:
	slang --quiet --top $(TOP) -F $(RTL_F)

lint-ptp:
	verilator --lint-only -Wall --top-module $(PTP_TOP) lint/waivers.vlt -F $(PTP_F)
	slang --quiet --top $(PTP_TOP) -F $(PTP_F)

# -----------------------------------------------------------------------------
# Elaboration
# -----------------------------------------------------------------------------

elab: elab-engine elab-ptp

elab-engine:
	$(ELAB_CMD)

elab-ptp:
	$(ELAB_PTP_CMD)

# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------

# Each folder runs as its own pytest session, so the Verilator builds of the
# units overlap; TEST_JOBS sets how many run at once. The longest start first.
NPROC      := $(shell nproc)
TEST_JOBS  ?= 4
TEST_SUITES := tb/top tb/shaper tb/merge tb/playout tb/regs tb/ingress tb/egress \
               tb/time_map tb/ptp_top tb/ptp_clock tb/ptp_tx tb/ptp_match tb/ptp_servo \
               tb/ptp_regs model tests

# Every testbench starts from a random initial state on a fixed seed, its
# runner's own unless SEED is given
ifdef SEED
export SEED
endif

# Coverage is collected by the test runs when COVERAGE=1, or when the
# coverage target is among the goals
ifneq ($(filter coverage,$(MAKECMDGOALS)),)
COVERAGE ?= 1
endif
COVERAGE ?= 0

# The sub-makes of test see the coverage goal only through the environment
export COVERAGE

BUILD_ABS := $(abspath $(BUILD))

# cocotb takes COVERAGE as a request for Python coverage, so the runs see
# SPS_COVERAGE instead
export SPS_COVERAGE     := $(COVERAGE)
export SPS_BUILD_DIR    ?= $(BUILD_ABS)
export SHAPER_BUILD_DIR ?= $(BUILD_ABS)/shaper
export MERGE_BUILD_DIR  ?= $(BUILD_ABS)/merge
export COVERAGE_DIR     ?= $(BUILD_ABS)/coverage

test:
	@echo "test: seed $(or $(SEED),default), coverage $(if $(filter 1,$(COVERAGE)),on,off)"
	$(if $(filter 1,$(COVERAGE)),rm -rf $(COVERAGE_DIR))
	$(MAKE) --no-print-directory -k -j$(TEST_JOBS) -O $(addprefix test/,$(TEST_SUITES))

test/%:
	env -u COVERAGE $(PYTHON) -m pytest -q dv/$*

# The top level is built once, then each of its modules runs as a session of
# its own on that build, in the order of the runner's list
TOP_MODULES = $(shell PYTHONPATH=dv $(PYTHON) dv/tb/top/test_top.py --modules)

test/tb/top:
	env -u COVERAGE PYTHONPATH=dv $(PYTHON) dv/tb/top/test_top.py
	$(MAKE) --no-print-directory -k -O $(addprefix test-top/,$(TOP_MODULES))

test-top/%:
	env -u COVERAGE SPS_TOP_PREBUILT=1 $(PYTHON) -m pytest -q dv/tb/top -k "$*"

# The PTP core's top level likewise, one session per testcase, so its long
# closed-loop cases spread over the cores
PTP_TOP_CASES = $(shell PYTHONPATH=dv $(PYTHON) dv/tb/ptp_top/test_ptp_top.py --cases)

test/tb/ptp_top:
	env -u COVERAGE PYTHONPATH=dv $(PYTHON) dv/tb/ptp_top/test_ptp_top.py
	$(MAKE) --no-print-directory -k -O $(addprefix test-ptp-top/,$(PTP_TOP_CASES))

test-ptp-top/%:
	env -u COVERAGE SPS_TOP_PREBUILT=1 $(PYTHON) -m pytest -q dv/tb/ptp_top/test_ptp_top.py -k "$*"

# The same suites with the longer variants of the tests that have them
test-long:
	$(MAKE) --no-print-directory test SPS_LONG=1 COVERAGE=0

# The long-run rate of one backlogged flow over 200 ms of simulated time,
# which resolves 0.01 ppm at 100 Gb/s against the fixed band, outside CI.
# It takes about 1.5 hours.
RATE_BPS     ?= 100000000000
RATE_SPAN_NS ?= 200000000

test-rate-long:
	env -u COVERAGE SPS_RATE_LONG=1 SPS_RATE_BPS=$(RATE_BPS) SPS_RATE_SPAN_NS=$(RATE_SPAN_NS) \
	  $(PYTHON) -m pytest -q dv/tb/shaper/test_shaper_runner.py -k rate_long

# -----------------------------------------------------------------------------
# Coverage of the test runs
# -----------------------------------------------------------------------------

coverage:
	$(PYTHON) scripts/coverage.py $(COVERAGE_DIR)

# -----------------------------------------------------------------------------
# Mutants
# -----------------------------------------------------------------------------

# One-line faults of the table in dv/mutants, each against the test named in
# its row. Every unit's share runs.
MUTANT_UNITS ?= ingress merge playout shaper egress regs ptp_clock ptp_ports ptp_records ptp_match ptp_servo
MUTANT_JOBS  ?= $(NPROC)

mutants:
	MUTANT_BUILD_DIR=$(BUILD_ABS)/mutants $(PYTHON) scripts/mutants.py run \
	  --jobs $(MUTANT_JOBS) --units $(MUTANT_UNITS)

# -----------------------------------------------------------------------------
# Synthesis
# -----------------------------------------------------------------------------

synth:
	$(SYNTH_RECIPE)

synth-ptp:
	$(MAKE) --no-print-directory synth SYNTH_TOP=$(PTP_TOP) SYNTH_F=$(PTP_F) SYNTH_SDC=$(PTP_SDC)

# Layout of each unit, then sign-off: equivalence of every routed netlist
# and the gate-level register test, outside CI
.PHONY: pnr signoff pnr-ptp signoff-ptp
pnr:
	$(PNR_RECIPE)

signoff:
	$(SIGNOFF_RECIPE)

# The same for the units of the PTP core
pnr-ptp:
	$(PTP_PNR_RECIPE)

signoff-ptp:
	$(PTP_SIGNOFF_RECIPE)

# -----------------------------------------------------------------------------
# Formal proofs
# -----------------------------------------------------------------------------

formal:
	$(MAKE) -C formal -k -j$(NPROC) BUILD=$(BUILD_ABS)/formal

# -----------------------------------------------------------------------------
# Protocol models
# -----------------------------------------------------------------------------

model:
	$(MAKE) -C model

clean:
	rm -rf $(BUILD)
