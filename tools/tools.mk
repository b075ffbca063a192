# =============================================================================
# tools.mk : commands of the synthesis, simulation and equivalence tools
# =============================================================================

GATESYN ?= gatesyn
POPPY   ?= poppy
EQCHECK ?= eqcheck
LAYPNR  ?= laypnr
STA     ?= sta

# -----------------------------------------------------------------------------
# Elaboration check
# -----------------------------------------------------------------------------

# Chip rules refuse undriven and multiply driven nets and combinational
# loops; --no-latches adds latches. $(1) is the top and $(2) its file list.
elab_cmd     = $(GATESYN) lint --top $(1) --rules chip --no-latches -F $(2)
ELAB_CMD     = $(call elab_cmd,$(TOP),$(RTL_F))
ELAB_PTP_CMD = $(call elab_cmd,$(PTP_TOP),$(PTP_F))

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
SYNTH_PARAMS  ?=
SYNTH_BOXES   ?=

SYNTH_ARGS = -top $(SYNTH_TOP) -file_list $(SYNTH_F) -sdc $(SYNTH_SDC) \
             -out_dir $(SYNTH_DIR) -platform_dir $(PLATFORM_DIR) \
             -threads $(SYNTH_THREADS) -effort $(SYNTH_EFFORT) \
             -parameters "$(SYNTH_PARAMS)" -blackboxes "$(SYNTH_BOXES)"

define SYNTH_RECIPE
test -d $(PLATFORM_DIR)/lib || { echo "synth: no ASAP7 platform in $(PLATFORM_DIR)"; exit 1; }
mkdir -p $(SYNTH_DIR)
$(GATESYN) tools/synth.tcl $(SYNTH_ARGS) > $(SYNTH_DIR)/synth.log 2>&1 || { tail -20 $(SYNTH_DIR)/synth.log; exit 1; }
SDC_CHECK_DIR=$(SYNTH_DIR) SDC_CHECK_TOP=$(SYNTH_TOP) SDC_CHECK_SDC=$(SYNTH_SDC) PLATFORM_DIR=$(PLATFORM_DIR) \
  $(STA) -exit syn/sdc_check.tcl > $(SYNTH_DIR)/sdc_check.log 2>&1 || { tail -20 $(SYNTH_DIR)/sdc_check.log; exit 1; }
$(PYTHON) syn/report.py $(SYNTH_DIR) --top $(SYNTH_TOP)
endef

# -----------------------------------------------------------------------------
# Tests on the second simulator (Poppy), outside CI
# -----------------------------------------------------------------------------

POPPY_COCOTB = tools/poppy_cocotb.sh
SIM2_BUILD   = $(abspath $(BUILD))/poppy

# Top-level test modules that pass on Poppy
SIM2_TOP_MODULES ?= test_registers test_reset test_datapath test_merge_cases test_errors \
                    test_review_cases test_scheduling test_full_scale test_line_rate \
                    test_performance
SIM2_SEED        = $(or $(SEED),1)

.PHONY: test-sim2
test-sim2:
	set -e; for module in $(SIM2_TOP_MODULES); do \
	  COCOTB_RANDOM_SEED=$(SIM2_SEED) $(POPPY_COCOTB) $(SIM2_BUILD)/$$module sps_top $$module \
	    $(CURDIR)/dv/tb/top:$(CURDIR)/dv/model -F $(CURDIR)/$(RTL_F) --seed $(SIM2_SEED); \
	done

# The PTP core's top-level testcases run one session each, on the harness
# and sources of their Verilator runner, so the closed-loop cases spread over
# SIM2_PTP_JOBS. The units' bind files are added, which that runner leaves
# out. A failing case does not stop the others. Each case leaves its log in
# its own folder and a line in summary.txt.
SIM2_PTP_BUILD   = $(SIM2_BUILD)/ptp_top
SIM2_PTP_JOBS   ?= 4
SIM2_PTP_CASES  ?= $(PTP_TOP_CASES)
SIM2_PTP_PATH    = $(CURDIR)/dv/tb/ptp_top:$(CURDIR)/dv/model:$(CURDIR)/dv
SIM2_PTP_BINDS  ?= $(addprefix $(CURDIR)/formal/sps_ptp_,clock_sva.sv match_sva.sv servo_sva.sv \
                     tx_pipe_sva.sv)
SIM2_PTP_SOURCES = $(CURDIR)/dv/tb/ptp_top/tb_ptp_top.sv -F $(CURDIR)/$(PTP_F) \
                   -y $(CURDIR)/rtl/ptp -y $(CURDIR)/rtl/common $(SIM2_PTP_BINDS)

.PHONY: test-sim2-ptp
test-sim2-ptp:
	rm -rf $(SIM2_PTP_BUILD) && mkdir -p $(SIM2_PTP_BUILD)
	@start=$$(date +%s); status=0; \
	$(MAKE) --no-print-directory -k -j$(SIM2_PTP_JOBS) $(addprefix test-sim2-ptp/,$(SIM2_PTP_CASES)) \
	  || status=1; \
	sort $(SIM2_PTP_BUILD)/summary.txt; \
	echo "test-sim2-ptp: $$(grep -c ' pass ' $(SIM2_PTP_BUILD)/summary.txt) of" \
	  "$(words $(SIM2_PTP_CASES)) cases passed in $$(( $$(date +%s) - start )) s"; \
	exit $$status

# The case name is MODULE-TEST. The filter anchors the test's whole name.
test-sim2-ptp/%:
	@module=$(firstword $(subst -, ,$*)); test=$(word 2,$(subst -, ,$*)); start=$$(date +%s); \
	mkdir -p $(SIM2_PTP_BUILD)/$*; \
	COCOTB_TEST_FILTER="\.$$test\$$" COCOTB_RANDOM_SEED=$(SIM2_SEED) SEED=$(SIM2_SEED) \
	  $(POPPY_COCOTB) $(SIM2_PTP_BUILD)/$* tb_ptp_top $$module $(SIM2_PTP_PATH) \
	  $(SIM2_PTP_SOURCES) --seed $(SIM2_SEED) > $(SIM2_PTP_BUILD)/$*/run.log 2>&1; status=$$?; \
	verdict=$$([ $$status = 0 ] && echo pass || echo FAIL); \
	line="$$(printf '%-72s %s %5d s  %s' $* $$verdict $$(( $$(date +%s) - start )) \
	  "$$(tail -1 $(SIM2_PTP_BUILD)/$*/run.log)")"; \
	echo "$$line" >> $(SIM2_PTP_BUILD)/summary.txt; echo "$$line"; exit $$status

# -----------------------------------------------------------------------------
# Layout, outside CI
# -----------------------------------------------------------------------------

# The full design is far above the 40,000 cells that one layout takes, so
# every unit is laid out alone from pnr/config.mk and the synthesis SDC.
# The egress and playout are laid out by their parts, and the playout's own
# logic with its parts as black boxes. The shaper's priority queue is laid
# out at 64 leaves, and the regulator and scheduler around it at 64 flows.
# The regulator's flow pipeline, which holds no queue, is laid out at the
# design's 512 flows as well.
PNR_UNITS ?= sps_rx_parser sps_flow_lookup sps_merge sps_buffer_writer \
             sps_regs sps_stats sps_time_base \
             sps_egress_reader sps_egress_editor sps_egress_buffer sps_egress_launch \
             sps_time_map sps_play_arbiter sps_present_plane sps_play_pick \
             sps_play_timer sps_play_flush sps_play_issue sps_play_search sps_play_output \
             sps_playout \
             sps_shaper_release sps_pqueue sps_regulator sps_regulator_pipe sps_scheduler
PNR_PARAMS_sps_pqueue ?= LEAVES=64 KEY_W=48
PNR_PARAMS_sps_play_arbiter ?= CREDITS=2
PNR_PARAMS_sps_regulator ?= FLOWS=64
PNR_PARAMS_sps_scheduler ?= FLOWS=64

# Black boxes of a unit, whose pins become ports of its layout
# (pnr/partition.py)
PNR_PARAMS_sps_playout ?= CREDITS=2
PNR_BOXES_sps_playout  ?= sps_time_map sps_play_arbiter sps_present_plane sps_play_pick \
                          sps_play_timer sps_play_flush sps_play_issue sps_play_search \
                          sps_play_output

PNR_DIR   ?= $(BUILD)/pnr
PNR_JOBS  ?= 2
PNR_CORES ?= 2
PNR_SDC   ?= syn/sps_top.sdc

# The router's flow runs in its own make, without this one's flags
PNR_FLOW = env -u MAKEFLAGS -u MAKELEVEL -u MFLAGS \
           $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/pnr/config.mk \
           OPENROAD_EXE=$(shell command -v $(LAYPNR)) NUM_CORES=$(PNR_CORES)

# A unit with black boxes is split into its own logic, which is laid out,
# and a wrapper that joins it to the boxes for the equivalence check
pnr_netlist = $(PNR_DIR)/$(1)/syn/$(1)$(if $(PNR_BOXES_$(1)),_own).v

# A unit whose synthesis misses the clock is still laid out, so the layout
# report shows where.
pnr-unit/%:
	rm -rf $(addprefix $(PNR_DIR)/$*/,logs objects reports results)
	mkdir -p $(PNR_DIR)/$*
	-$(MAKE) --no-print-directory synth SYNTH_TOP=$* SYNTH_DIR=$(PNR_DIR)/$*/syn \
	  SYNTH_THREADS=$(PNR_CORES) SYNTH_PARAMS="$(PNR_PARAMS_$*)" \
	  SYNTH_BOXES="$(PNR_BOXES_$*)" > $(PNR_DIR)/$*/synth.txt 2>&1
	test -s $(PNR_DIR)/$*/syn/$*.v || { tail -20 $(PNR_DIR)/$*/synth.txt; exit 1; }
	$(if $(PNR_BOXES_$*),$(PYTHON) pnr/partition.py split $(PNR_DIR)/$*/syn/$*.v --top $* \
	  --boxes $(PNR_BOXES_$*) --core $(call pnr_netlist,$*) --wrapper $(PNR_DIR)/$*/syn/$*_wrapper.v)
	cd $(PNR_DIR)/$* && $(PNR_FLOW) WORK_HOME=$(abspath $(PNR_DIR)/$*) PNR_UNIT=$* \
	  PNR_NETLIST=$(abspath $(call pnr_netlist,$*)) PNR_SDC=$(abspath $(PNR_SDC)) \
	  finish > flow.log 2>&1 || { tail -20 flow.log; exit 1; }

define PNR_RECIPE
status=0; \
$(MAKE) --no-print-directory -k -j$(PNR_JOBS) $(addprefix pnr-unit/,$(PNR_UNITS)) || status=1; \
$(PYTHON) pnr/report.py $(PNR_DIR) $(PNR_UNITS) || status=1; \
exit $$status
endef

# The PTP core is laid out unit by unit through the same recipe, from its
# own file list and constraints. Every unit synthesizes to under 40,000
# cells, so each is laid out whole at the core's sizes (PORTS=4, 10 record
# sources).
PTP_PNR_UNITS ?= sps_ptp_records sps_ptp_regs sps_ptp_rx_port sps_ptp_tx_port \
                 sps_ptp_servo sps_ptp_clock sps_ptp_match
PTP_UNIT_VARS  = RTL_F=$(PTP_F) SYNTH_F=$(PTP_F) SYNTH_SDC=$(PTP_SDC) PNR_SDC=$(PTP_SDC)

pnr-ptp-unit/%:
	$(MAKE) --no-print-directory pnr-unit/$* $(PTP_UNIT_VARS)

define PTP_PNR_RECIPE
status=0; \
$(MAKE) --no-print-directory -k -j$(PNR_JOBS) $(addprefix pnr-ptp-unit/,$(PTP_PNR_UNITS)) || status=1; \
$(PYTHON) pnr/report.py $(PNR_DIR) $(PTP_PNR_UNITS) || status=1; \
exit $$status
endef

# -----------------------------------------------------------------------------
# Sign-off, outside CI
# -----------------------------------------------------------------------------

# Every routed netlist is proved against a reference of its RTL, with the
# memories as cells compared at their pins. Only exit 0 passes.
EQ_DIR   ?= $(BUILD)/equiv
EQ_WALL  ?= 1800
EQ_LIBS   = $(addprefix $(PLATFORM_DIR)/lib/NLDM/, \
              asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
              asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
              asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
              asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
              asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
              fakeregfile_128x64.lib fakeregfile_64x64.lib fakeregfile_32x46.lib \
              fakeram7_256x32.lib fakeram7_128x64.lib fakeram7_256x256.lib \
              fakeram7_2048x39.lib)

comma := ,
EQ_LIB_LIST = [$(subst $() $(),$(comma) ,$(foreach lib,$(EQ_LIBS),'$(lib)'))]

# The checker refuses inputs in its working folder, so they lie in in/. A
# unit with black boxes is checked as one flat module of its boxes and its
# laid-out logic, because the checker pairs registers by name.
equiv-unit/%:
	rm -rf $(EQ_DIR)/$* && mkdir -p $(EQ_DIR)/$*/in
	$(if $(PNR_BOXES_$*),$(PYTHON) pnr/partition.py join $(PNR_DIR)/$*/results/asap7/$*/base/6_final.v \
	  --top $* --wrapper $(PNR_DIR)/$*/syn/$*_wrapper.v --output $(EQ_DIR)/$*/in/net.v, \
	  cp $(PNR_DIR)/$*/results/asap7/$*/base/6_final.v $(EQ_DIR)/$*/in/net.v)
	$(GATESYN) ref --top $* $(addprefix --lib ,$(EQ_LIBS)) --ignore-assertions -D SPS_MACROS \
	  $(addprefix -G ,$(PNR_PARAMS_$*)) $(if $(PNR_BOXES_$*),--boxes-by-parameters) \
	  $(addprefix --blackbox ,$(PNR_BOXES_$*)) -o $(EQ_DIR)/$*/in/ref.v \
	  --findings $(EQ_DIR)/$*/in/findings.txt -F $(RTL_F) > $(EQ_DIR)/$*/ref.log 2>&1 \
	  || { tail -5 $(EQ_DIR)/$*/ref.log; exit 1; }
	printf '%s\n' "input_paths:" \
	  "  - ['in/ref.v', 'in/ref.v.boxes']" \
	  "  - ['in/net.v', 'in/ref.v.boxes']" \
	  "verilog_design1_top: '$*'" \
	  "verilog_design2_top: '$*'" \
	  "liberty_files: $(EQ_LIB_LIST)" \
	  "mode: replace" \
	  "golden_x: free" \
	  "coarse_cells: true" \
	  "clock: ['clk_i']" \
	  "budget_wall_s: $(EQ_WALL)" \
	  "report_json: 'report.json'" > $(EQ_DIR)/$*/job.yaml
	cd $$(realpath $(EQ_DIR)/$*) && $(EQCHECK) --config job.yaml > eqcheck.txt 2>&1; \
	  status=$$?; grep -h "Verdict" eqcheck.txt | sed 's/^.*Verdict/$* verdict/' | cut -c1-120; exit $$status

# The netlist of the whole design runs on Poppy with the platform's cell
# models, from unknown state. Every control output must be known in reset
# and in every cycle after it, and every register must read its reset value
# from the model. After the initialization pass one flow is configured and
# its keys committed through the control port, and GATE_FRAMES frames are
# sent on leg 0 with a tagged copy of each on leg 1, one of them on leg 1
# alone, through a packet memory in the testbench. Each frame must leave
# once, in sequence order, rewritten with the flow's headers and with valid
# IPv4 and UDP checksums, and the counters of the legs and the flow must
# match. gate-rtl runs the same testbench on the RTL. cocotb on this netlist
# ran at about ten cycles a minute, so the testbench is SystemVerilog.
GATE_DIR     ?= $(BUILD)/gate
GATE_NETLIST ?= $(SYNTH_DIR)/$(SYNTH_TOP).v
GATE_FRAMES  ?= 80
GATE_PKGS     = rtl/pkg/sps_pkg.sv rtl/pkg/sps_reg_pkg.sv
GATE_MODELS   = $(wildcard $(PLATFORM_DIR)/verilog/stdcell/*RVT*.v) \
                $(PLATFORM_DIR)/verilog/stdcell/empty.v $(wildcard syn/macros/fake*.v)

# $(1) the run folder, $(2) the design's sources and options
define GATE_RUN
mkdir -p $(1)
$(PYTHON) syn/gate_registers.py $(1)/registers.hex
cd $(1) && $(POPPY_SIM) $(2) $(abspath syn/sps_gate_tb.sv) --top sps_gate_tb \
  +registers=registers.hex +frames=$(GATE_FRAMES) > gate.log 2>&1; \
  status=$$?; tail -4 gate.log; exit $$status
endef

.PHONY: gate gate-rtl
gate:
	test -s $(GATE_NETLIST) || { echo "gate: no netlist $(GATE_NETLIST)"; exit 1; }
	$(call GATE_RUN,$(GATE_DIR),$(abspath $(GATE_PKGS) $(GATE_NETLIST) $(GATE_MODELS)) -nospecify)

gate-rtl:
	$(call GATE_RUN,$(GATE_DIR)/rtl,-F $(abspath $(RTL_F)))

# Units of the PTP core against the core's file list
equiv-ptp-unit/%:
	$(MAKE) --no-print-directory equiv-unit/$* $(PTP_UNIT_VARS)

# The netlist of the whole PTP core runs on Poppy in the same way. Its
# control outputs must be known in reset and in every cycle after it, the
# identification and some reset values are read, and one Sync passes a
# receive tap and one a transmit path, each read back as a record.
# gate-ptp-rtl runs the same testbench on the RTL.
PTP_GATE_DIR     ?= $(BUILD)/gate-ptp
PTP_GATE_NETLIST ?= $(BUILD)/syn/$(PTP_TOP)/$(PTP_TOP).v
PTP_GATE_PKGS     = rtl/ptp/sps_ptp_pkg.sv rtl/ptp/sps_ptp_reg_pkg.sv

# $(1) the run folder, $(2) the design's sources and options
define PTP_GATE_RUN
mkdir -p $(1)
cd $(1) && $(POPPY_SIM) $(2) $(abspath syn/sps_ptp_gate_tb.sv) --top sps_ptp_gate_tb > gate.log 2>&1; \
  status=$$?; tail -4 gate.log; exit $$status
endef

.PHONY: gate-ptp gate-ptp-rtl
gate-ptp:
	test -s $(PTP_GATE_NETLIST) || { echo "gate-ptp: no netlist $(PTP_GATE_NETLIST)"; exit 1; }
	$(call PTP_GATE_RUN,$(PTP_GATE_DIR),$(abspath $(PTP_GATE_PKGS) $(PTP_GATE_NETLIST) $(GATE_MODELS)) -nospecify)

gate-ptp-rtl:
	$(call PTP_GATE_RUN,$(PTP_GATE_DIR)/rtl,-F $(abspath $(PTP_F)))

define SIGNOFF_RECIPE
status=0; \
$(MAKE) --no-print-directory -k -j$(PNR_JOBS) $(addprefix equiv-unit/,$(PNR_UNITS)) || status=1; \
$(MAKE) --no-print-directory gate || status=1; \
exit $$status
endef

define PTP_SIGNOFF_RECIPE
status=0; \
$(MAKE) --no-print-directory -k -j$(PNR_JOBS) $(addprefix equiv-ptp-unit/,$(PTP_PNR_UNITS)) || status=1; \
$(MAKE) --no-print-directory gate-ptp || status=1; \
exit $$status
endef
