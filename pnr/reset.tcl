# =============================================================================
# reset.tcl : release of rst_ni timed in a unit laid out alone
# =============================================================================

# The SDC makes rst_ni a false path, which holds where the design contains
# the reset synchronizer. A unit laid out alone takes rst_ni from the
# synchronizer's flip-flop through the top's reset tree, so its release must
# meet recovery and removal at every asynchronous reset pin, within the port
# budget that the SDC already gives rst_ni. The false path is lifted after the
# floorplan's setup repair, because the synthesized reset net is not buffered
# until placement and would only be timed as one pin driving every flip-flop.

if {[llength [get_ports -quiet rst_ni]] == 0} {
  puts "reset.tcl: no rst_ni port"
} elseif {[llength [get_cells -hierarchical -quiet *rst_sync*]] > 0} {
  puts "reset.tcl: reset synchronizer present, rst_ni stays a false path"
} else {
  unset_path_exceptions -from [get_ports rst_ni]
  puts "reset.tcl: release of rst_ni timed as recovery and removal"
}
