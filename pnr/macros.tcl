# =============================================================================
# macros.tcl : memory macros in columns, pins facing the core
# =============================================================================

# The platform's memory macros have all their pins on the left edge, on
# M4, beside the macro's own M4 supply stripes. A pin reached by a via from
# above breaks the spacing to those stripes, so the macros are mirrored and
# stacked in columns whose pin edges face an open channel, where the router
# leaves the pins flat on M4.

set block [ord::get_db_block]
set core  [$block getCoreArea]
set core_x [ord::dbu_to_microns [$core xMin]]
set core_y [ord::dbu_to_microns [$core yMin]]
set core_r [ord::dbu_to_microns [$core xMax]]
set core_t [ord::dbu_to_microns [$core yMax]]

# Channel and gap, in um, wider for a unit that sets them
set channel 6.0
set gap     2.0
if {[info exists ::env(MACRO_CHANNEL)]} {
  set channel $::env(MACRO_CHANNEL)
}
if {[info exists ::env(MACRO_GAP)]} {
  set gap $::env(MACRO_GAP)
}

# Pin edges keep one phase on the vertical M5 tracks (pitch 48 nm, offset
# 12 nm), 32 nm past a track. Columns 16.2 um apart swapped between this
# phase and 8 nm past a track, and only the latter columns left violations.
set track_pitch  0.048
set track_offset 0.012
set edge_phase   0.032
set site         0.054
set grid         0.432

# Macros by name, and the widest
set macros {}
set width 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isBlock]} {
    lappend macros [list [$inst getName] $inst]
    set width [expr {max($width, [ord::dbu_to_microns [$master getWidth]])}]
  }
}
set macros [lsort -index 0 $macros]

# Cells within two stages of the outputs of a macro
proc read_cone {inst} {
  set cone [dict create]
  set front [list $inst]
  for {set depth 0} {$depth < 2} {incr depth} {
    set next {}
    foreach driver $front {
      foreach iterm [$driver getITerms] {
        if {![$iterm isOutputSignal]} continue
        set net [$iterm getNet]
        if {$net eq "NULL"} continue
        foreach load [$net getITerms] {
          if {![$load isInputSignal]} continue
          set cell [$load getInst]
          if {[[$cell getMaster] isBlock] || [dict exists $cone [$cell getName]]} continue
          dict set cone [$cell getName] 1
          lappend next $cell
        }
      }
    }
    set front $next
  }
  return $cone
}

# With MACRO_ORDER set to connectivity, each macro follows the one that
# shares the most cells of its read cone with the last few placed. Banks of
# one wide memory then stand beside the banks that their read selection
# joins first, which the names do not tell.
if {[info exists ::env(MACRO_ORDER)] && $::env(MACRO_ORDER) eq "connectivity"} {
  set names {}
  foreach entry $macros {
    set name [lindex $entry 0]
    lappend names $name
    set cone($name) [read_cone [lindex $entry 1]]
  }
  foreach first $names {
    foreach second $names {
      set shared($first,$second) 0
    }
  }
  foreach first $names {
    foreach second $names {
      if {[string compare $first $second] >= 0} continue
      set count 0
      foreach cell [dict keys $cone($first)] {
        if {[dict exists $cone($second) $cell]} {
          incr count
        }
      }
      set shared($first,$second) $count
      set shared($second,$first) $count
    }
  }
  set ordered [list [lindex $macros 0]]
  set left [lrange $macros 1 end]
  while {[llength $left] > 0} {
    set best 0
    set best_score -1
    set index 0
    foreach entry $left {
      set score 0
      foreach placed [lrange $ordered end-7 end] {
        incr score $shared([lindex $entry 0],[lindex $placed 0])
      }
      if {$score > $best_score} {
        set best $index
        set best_score $score
      }
      incr index
    }
    lappend ordered [lindex $left $best]
    set left [lreplace $left $best $best]
  }
  set macros $ordered
}

# Pin edge of the first column, moved on by sites to the phase, and the
# column pitch on a grid of whole sites and tracks
set edge [expr {$core_x + $width}]
for {set step 0} {$step < 16} {incr step} {
  set phase [expr {fmod($edge - $track_offset, $track_pitch)}]
  if {abs($phase - $edge_phase) < 0.004} break
  set edge [expr {$edge + $site}]
}
set pitch [expr {ceil(($width + $channel) / $grid) * $grid}]

set y $core_y
foreach entry $macros {
  set inst [lindex $entry 1]
  set master [$inst getMaster]
  set w [ord::dbu_to_microns [$master getWidth]]
  set h [ord::dbu_to_microns [$master getHeight]]
  if {$y + $h > $core_t} {
    set edge [expr {$edge + $pitch}]
    set y $core_y
  }
  if {$edge > $core_r || $y + $h > $core_t} {
    error "macros.tcl: [$inst getName] does not fit in the core"
  }
  # M4 tracks lie on a 48 nm grid
  set place_x [expr {$edge - $w}]
  set place_y [expr {ceil($y / 0.048) * 0.048}]
  place_macro -macro_name [$inst getName] -location [list $place_x $place_y] -orientation MY -exact
  $inst setPlacementStatus FIRM
  set y [expr {$place_y + $h + $gap}]
}
puts "macros.tcl: [llength $macros] macros, last pin edge at x [format %.2f $edge] um"
