# =============================================================================
# sim2_units.mk : unit testbenches with their binds on Poppy
# =============================================================================

# Every unit testbench runs on Poppy, four-state, one after another, with
# the sources, binds and parameters that its Verilator runner lists. The
# long variants stay off here. SIM2_UNITS picks some units by name, and
# SIM2_UNITS_STOP=1 ends the run at the first failing unit.
SIM2_UNITS_BUILD   ?= $(abspath $(BUILD))/poppy/units
SIM2_UNITS         ?=
SIM2_UNITS_STOP    ?= 0
SIM2_UNITS_TIMEOUT ?= 3600
SIM2_UNITS_MAX_GB  ?= 6

.PHONY: test-sim2-units
test-sim2-units:
	env -u SPS_LONG -u COVERAGE SPS_COVERAGE=0 SEED=$(or $(SEED),1) \
	  $(PYTHON) tools/sim2_units.py --build $(SIM2_UNITS_BUILD) \
	  --timeout $(SIM2_UNITS_TIMEOUT) --max-rss-gb $(SIM2_UNITS_MAX_GB) \
	  $(if $(filter 1,$(SIM2_UNITS_STOP)),--stop) $(SIM2_UNITS)

# The PTP core's unit testbenches alone
SIM2_PTP_UNITS ?= ptp_clock ptp_sync ptp_rx ptp_tx ptp_match ptp_servo ptp_regs

.PHONY: test-sim2-ptp-units
test-sim2-ptp-units:
	$(MAKE) --no-print-directory test-sim2-units SIM2_UNITS="$(SIM2_PTP_UNITS)"
