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
