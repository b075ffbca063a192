# =============================================================================
# tools.mk : commands of the synthesis, simulation and equivalence tools
# =============================================================================

GATESYN ?= gatesyn
POPPY   ?= poppy
EQCHECK ?= eqcheck
LAYPNR  ?= laypnr

# -----------------------------------------------------------------------------
# Elaboration check
# -----------------------------------------------------------------------------

# Chip rules refuse undriven and multiply driven nets and combinational
# loops; --no-latches adds latches.
ELAB_CMD = $(GATESYN) lint --top $(TOP) --rules chip --no-latches -F $(RTL_F)

# -----------------------------------------------------------------------------
# Simulator for cocotb on the second simulator
# -----------------------------------------------------------------------------

POPPY_SIM = $(POPPY) sim

# -----------------------------------------------------------------------------
# Synthesis
# -----------------------------------------------------------------------------

# ASAP7 from the OpenROAD flow scripts, slow corner (SS, RVT). SYNTH_TOP and
# SYNTH_F pick another top, such as one unit alone.
PLATFORM_DIR  ?= $(FLOW_HOME)/platforms/asap7
SYNTH_TOP     ?= $(TOP)
SYNTH_F       ?= $(RTL_F)
SYNTH_SDC     ?= syn/sps_top.sdc
SYNTH_DIR     ?= $(BUILD)/syn/$(SYNTH_TOP)
SYNTH_THREADS ?= $(shell nproc)
SYNTH_EFFORT  ?= medium

SYNTH_ARGS = -top $(SYNTH_TOP) -file_list $(SYNTH_F) -sdc $(SYNTH_SDC) \
             -out_dir $(SYNTH_DIR) -platform_dir $(PLATFORM_DIR) \
             -threads $(SYNTH_THREADS) -effort $(SYNTH_EFFORT)

define SYNTH_RECIPE
test -d $(PLATFORM_DIR)/lib || { echo "synth: no ASAP7 platform in $(PLATFORM_DIR)"; exit 1; }
mkdir -p $(SYNTH_DIR)
$(GATESYN) tools/synth.tcl $(SYNTH_ARGS) > $(SYNTH_DIR)/synth.log 2>&1 || { tail -20 $(SYNTH_DIR)/synth.log; exit 1; }
$(PYTHON) syn/report.py $(SYNTH_DIR) --top $(SYNTH_TOP)
endef

# -----------------------------------------------------------------------------
# Top-level register tests on Poppy, outside CI
# -----------------------------------------------------------------------------

POPPY_COCOTB = tools/poppy_cocotb.sh

.PHONY: test-poppy
test-poppy:
	$(POPPY_COCOTB) $(CURDIR)/$(BUILD)/poppy sps_top test_registers \
	  $(CURDIR)/dv/tb/top:$(CURDIR)/dv/model -F $(CURDIR)/$(RTL_F)
