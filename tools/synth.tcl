# =============================================================================
# synth.tcl : gatesyn synthesis for ASAP7 at the slow corner
# =============================================================================

# -----------------------------------------------------------------------------
# Arguments
# -----------------------------------------------------------------------------

array set option {-threads 2 -effort medium -parameters {} -blackboxes {}}
array set option $argv
foreach name {-top -file_list -sdc -out_dir -platform_dir} {
  if {![info exists option($name)]} {
    puts stderr "synth.tcl: $name is missing"
    exit 2
  }
}

set top          $option(-top)
set file_list    $option(-file_list)
set sdc_file     $option(-sdc)
set out_dir      $option(-out_dir)
set platform_dir $option(-platform_dir)

file mkdir $out_dir

# -----------------------------------------------------------------------------
# Libraries
# -----------------------------------------------------------------------------

set lib_dir $platform_dir/lib/NLDM
set lef_dir $platform_dir/lef

set cell_libs [list \
  $lib_dir/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $lib_dir/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $lib_dir/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  $lib_dir/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
  $lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib]

# Every macro that the memory wrappers can choose
set macros {
  fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
  fakeram7_256x32 fakeram7_128x64 fakeram7_256x256 fakeram7_2048x39
}

set macro_libs {}
set macro_lefs {}
foreach macro $macros {
  lappend macro_libs $lib_dir/$macro.lib
  lappend macro_lefs $lef_dir/$macro.lef
}

# The platform bars the fractional drive cells, which crowd the routing, and
# scan flops and clock gates, which the design does not use.
set dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

# The macros' Liberty files are in ns and must come after the cells, because
# the first library sets the time unit.
read_liberty -dont_use $dont_use {*}$cell_libs {*}$macro_libs
read_lef $lef_dir/asap7_tech_1x_201209.lef
read_lef $lef_dir/asap7sc7p5t_28_R_1x_220121a.lef
read_lef {*}$macro_lefs

# -----------------------------------------------------------------------------
# Sources
# -----------------------------------------------------------------------------

# Paths in a file list count from the list's folder
proc read_file_list {list_file} {
  set base [file dirname [file normalize $list_file]]
  set channel [open $list_file r]
  set text [read $channel]
  close $channel

  set files {}
  set includes {}
  foreach line [split $text "\n"] {
    set line [string trim [regsub {//.*$} $line ""]]
    if {$line eq ""} {
      continue
    }
    if {[regexp {^\+incdir\+(.*)$} $line -> dirs]} {
      foreach dir [split [string trimright $dirs +] +] {
        lappend includes [file join $base $dir]
      }
    } elseif {[regexp {^-F\s+(.*)$} $line -> nested]} {
      lassign [read_file_list [file join $base $nested]] nested_files nested_includes
      lappend files {*}$nested_files
      lappend includes {*}$nested_includes
    } else {
      lappend files [file join $base $line]
    }
  }
  return [list $files $includes]
}

lassign [read_file_list $file_list] rtl_files include_dirs

# SPS_MACROS maps the large memories to macros. Parameters of the top
# (NAME=VALUE) give a unit at a reduced size.
set read_args [list -top $top -define SPS_MACROS -ignore_assertions]
foreach parameter $option(-parameters) {
  lappend read_args -parameter $parameter
}

# Modules laid out on their own stay instances, with no body. A box is
# named by its parameters, as the reference of the equivalence check names it.
foreach module $option(-blackboxes) {
  lappend read_args -blackbox $module
}
if {[llength $option(-blackboxes)] > 0} {
  lappend read_args -boxes_by_parameters
}
foreach dir [lsort -unique $include_dirs] {
  lappend read_args -include $dir
}
read_rtl {*}$read_args {*}$rtl_files

# -----------------------------------------------------------------------------
# Settings
# -----------------------------------------------------------------------------

set_thread_count $option(-threads)

# Logic is optimized across module borders and then grouped back into its
# modules, so every cell can be counted to its unit.
set_keep_hierarchy -all -across

# Registers keep the polarity of the source for the equivalence check
set_design_rules -same_polarity

# Buffer trees are built here rather than left to placement, so the netlist
# can be timed as it stands. The build aims at its own estimate of the
# layout, which was up to 200 ps more hopeful than the netlist timing, so a
# 10% derate makes it aim that much below the clock.
set_layout_estimate -figures {hand_over 0 pin_trees 4 derate 0.10}

# -----------------------------------------------------------------------------
# Synthesis
# -----------------------------------------------------------------------------

read_sdc $sdc_file
synthesize -effort $option(-effort)
write_netlist $out_dir/$top.v

# -----------------------------------------------------------------------------
# Design reports
# -----------------------------------------------------------------------------

report_results > $out_dir/results.rpt
report_cell_usage > $out_dir/cells.rpt
report_memories > $out_dir/memories.rpt
report_estimate -path_count 4 > $out_dir/estimate.rpt
report_checks -path_count 1000000 -format end > $out_dir/endpoints.rpt
report_checks -path_count 20 > $out_dir/paths.rpt

# -----------------------------------------------------------------------------
# Unit reports
# -----------------------------------------------------------------------------

# Cells are named from the instance below the top, or belong to the top
# itself (-).
proc instance_of {cell} {
  set instance -
  regexp {^([^./]+)[./]} [get_full_name $cell] -> instance
  return $instance
}

set instances {-}
array set unit_cells {- 0}
array set unit_area {- 0.0}
array set unit_macros {- 0}
array set unit_ends {- {}}

foreach cell [get_cells *] {
  set instance [instance_of $cell]
  if {![info exists unit_cells($instance)]} {
    lappend instances $instance
    set unit_cells($instance) 0
    set unit_area($instance) 0.0
    set unit_macros($instance) 0
    set unit_ends($instance) {}
  }
  # A black box has no area
  set area [get_property $cell area]
  if {$area eq ""} {
    set area 0.0
  }
  incr unit_cells($instance)
  set unit_area($instance) [expr {$unit_area($instance) + $area}]
  if {[get_property $cell is_macro]} {
    incr unit_macros($instance)
    lappend unit_ends($instance) $cell
  }
}

foreach cell [all_registers -cells] {
  lappend unit_ends([instance_of $cell]) $cell
}

set channel [open $out_dir/units.txt w]
puts $channel "instance cells area macros"
foreach instance [lsort $instances] {
  puts $channel [format "%s %d %.3f %d" $instance $unit_cells($instance) \
    $unit_area($instance) $unit_macros($instance)]
}
close $channel

# The worst paths ending in each unit; those ending in the top's own
# registers go to _top.rpt
file mkdir $out_dir/paths
foreach instance $instances {
  if {[llength $unit_ends($instance)] == 0} {
    continue
  }
  set file_name [expr {$instance eq "-" ? "_top" : $instance}]
  report_checks -to $unit_ends($instance) -path_count 10 > $out_dir/paths/$file_name.rpt
}
