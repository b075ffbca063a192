# =============================================================================
# sps_top.sdc : clock and port timing at 480 MHz
# =============================================================================

# The same constraints serve the top and each unit synthesized alone, so
# ports are found by direction and only clk_i and rst_ni are named. Times
# are in ps.

# -----------------------------------------------------------------------------
# Clock
# -----------------------------------------------------------------------------

set clock_period 2083

create_clock -name clk_i -period $clock_period [get_ports clk_i]

# Port delays are given against a virtual copy of clk_i. The layout moves
# them to the clock at one flip-flop of the unit (pnr/ports.tcl), because
# the logic around the block is clocked from a tree of the same depth, and
# a virtual clock holds one latency for both corners.
create_clock -name clk_port -period $clock_period

# Skew and jitter of the clock tree, which is not built yet. Hold compares
# one edge with itself, so jitter drops out, and once the tree is built its
# skew is timed, so 20 ps is kept for variation on the chip.
set_clock_uncertainty -setup 50 [get_clocks {clk_i clk_port}]
set_clock_uncertainty -hold 20 [get_clocks {clk_i clk_port}]

# -----------------------------------------------------------------------------
# Ports
# -----------------------------------------------------------------------------

# The logic around the block registers each interface, and its wires and
# gates take at most 30% of the period on either side.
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
# synchronizer, so paths from it are false. Its net is not buffered before
# placement, and timing it here would only measure that. The synchronizer's
# output is timed to the reset pins as recovery and removal. A unit laid out
# alone takes rst_ni from that synchronizer, so its layout lifts this
# exception after the floorplan and times the release (pnr/reset.tcl).
set_false_path -from [get_ports rst_ni] \
  -comment "asynchronous assertion, release through the reset synchronizer"
