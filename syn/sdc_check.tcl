# =============================================================================
# sdc_check.tcl : constraints of a netlist written out by the timer
# =============================================================================

# The folder of a synthesis run, its top and its SDC come from the
# environment (SDC_CHECK_DIR, SDC_CHECK_TOP, SDC_CHECK_SDC), the platform from
# PLATFORM_DIR. report.py reads ports.txt and constraints.sdc.

foreach name {SDC_CHECK_DIR SDC_CHECK_TOP SDC_CHECK_SDC PLATFORM_DIR} {
  if {![info exists ::env($name)]} {
    puts stderr "sdc_check.tcl: $name is not set"
    exit 2
  }
}

set run_dir $::env(SDC_CHECK_DIR)
set top     $::env(SDC_CHECK_TOP)
set lib_dir $::env(PLATFORM_DIR)/lib/NLDM

# -----------------------------------------------------------------------------
# Design
# -----------------------------------------------------------------------------

foreach lib [lsort [glob $lib_dir/asap7sc7p5t_*_RVT_SS_nldm_2*.lib*]] {
  read_liberty $lib
}
foreach lib [lsort [glob $lib_dir/fakeram7_*.lib $lib_dir/fakeregfile_*.lib]] {
  read_liberty $lib
}

read_verilog $run_dir/$top.v
link_design $top
read_sdc $::env(SDC_CHECK_SDC)

# -----------------------------------------------------------------------------
# Outputs
# -----------------------------------------------------------------------------

set clock_sources {}
foreach clock [all_clocks] {
  foreach source [get_property $clock sources] {
    lappend clock_sources [get_full_name $source]
  }
}

# One port per line, with its direction and whether it is a clock source
set channel [open $run_dir/ports.txt w]
foreach port [get_ports *] {
  set name [get_full_name $port]
  set clock [expr {$name in $clock_sources}]
  puts $channel "$name [get_property $port direction] $clock"
}
close $channel

write_sdc -no_timestamp $run_dir/constraints.sdc
