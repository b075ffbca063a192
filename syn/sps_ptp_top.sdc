# =============================================================================
# sps_ptp_top.sdc : PTP core clock and port timing at 480 MHz
# =============================================================================

# Ports are found by direction, so the same constraints serve the core and
# each of its units synthesized alone. Only clk_i and rst_ni are named.
# Times are in ps.

# -----------------------------------------------------------------------------
# Clock
# -----------------------------------------------------------------------------

set clock_period 2083

create_clock -name clk_i -period $clock_period [get_ports clk_i]

# Port delays are given against a virtual copy of clk_i, which holds one
# latency for both corners until the layout moves them to the clock tree.
create_clock -name clk_port -period $clock_period

# Skew and jitter of the clock tree, which is not built yet. Hold compares
# one edge with itself, so only 20 ps of on-chip variation is kept there.
set_clock_uncertainty -setup 50 [get_clocks {clk_i clk_port}]
set_clock_uncertainty -hold 20 [get_clocks {clk_i clk_port}]

# -----------------------------------------------------------------------------
# Ports
# -----------------------------------------------------------------------------

# The MACs, the port logic and the control bus register each interface, and
# their wires and gates take at most 30% of the period on either side.
set input_delay_max  625
set input_delay_min  40
set output_delay_max 625
set output_delay_min 20

set data_inputs [all_inputs -no_clocks]

set_input_delay  -max $input_delay_max  -clock clk_port $data_inputs
set_input_delay  -min $input_delay_min  -clock clk_port $data_inputs
set_output_delay -max $output_delay_max -clock clk_port [all_outputs]
set_output_delay -min $output_delay_min -clock clk_port [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 4 [all_outputs]

# -----------------------------------------------------------------------------
# Design rules
# -----------------------------------------------------------------------------

set_max_fanout 16 [current_design]

# -----------------------------------------------------------------------------
# Exceptions
# -----------------------------------------------------------------------------

# rst_ni asserts asynchronously and is released through the reset
# synchronizer, whose output is timed to the reset pins as recovery and
# removal.
set_false_path -from [get_ports rst_ni] \
  -comment "asynchronous assertion, release through the reset synchronizer"

# The external event inputs are asynchronous. Each drives only the first
# flop of its synchronizer, so the input delays above just keep that wire
# short, and no exception is needed.
