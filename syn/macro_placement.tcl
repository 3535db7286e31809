# Macro placement in spines

# Every macro of the platform has its pins on one long edge on M4, on the
# west edge at R0 and on the east edge at MY. We place the macros in spines:
# two columns back to back, so that no pin edge faces another macro or the
# core edge. The rows cut beside each macro (MACRO_ROWS_HALO_X) leave a
# routing channel in front of every pin edge. The prefetcher's spine stands
# in the middle of the core with a data-bank spine on each side, and each
# data-bank spine turns its wide macros towards the middle, where the lanes'
# cells are placed.

set block   [ord::get_db_block]
set ::dbu [$block getDbUnitsPerMicron]
set core  [$block getCoreArea]

set core_left   [expr {double([$core xMin]) / $::dbu}]
set core_bottom [expr {double([$core yMin]) / $::dbu}]
set core_width  [expr {double([$core dx]) / $::dbu}]
set core_height [expr {double([$core dy]) / $::dbu}]

# Gaps in microns: between the backs of a spine, and between macros stacked
# in one column. Neither side has pins.
set ::back_gap  2.16
set ::stack_gap 4.32

proc macro_width {inst} {
  return [expr {double([[$inst getMaster] getWidth]) / $::dbu}]
}

proc macro_height {inst} {
  return [expr {double([[$inst getMaster] getHeight]) / $::dbu}]
}

# Data banks by bank number, the rest by name. Names may hold escaped
# brackets.
set banks [dict create]
set others {}
foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  if {[regexp {g_bank\\?\[(\d+)\\?\]} [$inst getName] -> bank]} {
    dict lappend banks $bank $inst
  } else {
    lappend others $inst
  }
}

# A spine is a list of rows; a row holds a west macro (pins facing west)
# and an east macro (pins facing east), either of which may be missing.
# Each bank fills rows of its own, its narrow macros on one side and its wide
# ones on the other, so that a bank's words leave on both sides at the same
# height. The wide macros go east unless the spine is mirrored.
proc bank_rows {insts} {
  set sorted [lsort -command {apply {{a b} {
    expr {[macro_width $a] < [macro_width $b] ? -1 : ([macro_width $a] > [macro_width $b] ? 1 : 0)}
  }}} $insts]
  set count [llength $sorted]
  set half  [expr {$count / 2}]
  set west  [lrange $sorted 0 [expr {$half - 1}]]
  set east  [lrange $sorted $half end]
  set rows {}
  for {set i 0} {$i < [llength $east]} {incr i} {
    lappend rows [list [lindex $west $i] [lindex $east $i]]
  }
  return $rows
}

proc plain_rows {insts} {
  set sorted [lsort -command {apply {{a b} {string compare [$a getName] [$b getName]}}} $insts]
  set rows {}
  for {set i 0} {$i < [llength $sorted]} {incr i 2} {
    lappend rows [list [lindex $sorted $i] [lindex $sorted [expr {$i + 1}]]]
  }
  return $rows
}

proc row_height {row} {
  set height 0.0
  foreach inst $row {
    if {$inst ne ""} {
      set height [expr {max($height, [macro_height $inst])}]
    }
  }
  return $height
}

proc spine_height {rows} {
  set height 0.0
  foreach row $rows {
    set height [expr {$height + [row_height $row] + $::stack_gap}]
  }
  return [expr {$height - $::stack_gap}]
}

proc column_width {rows side} {
  set width 0.0
  foreach row $rows {
    set inst [lindex $row $side]
    if {$inst ne ""} {
      set width [expr {max($width, [macro_width $inst])}]
    }
  }
  return $width
}

# Data-bank spines of at most 60% of the core height, so that the lanes have
# room above and below them as well
set bank_numbers [lsort -integer [dict keys $banks]]
set data_spines {}
set spine {}
foreach bank $bank_numbers {
  set rows [bank_rows [dict get $banks $bank]]
  if {[llength $spine] > 0 && [spine_height [concat $spine $rows]] > 0.6 * $core_height} {
    lappend data_spines $spine
    set spine {}
  }
  set spine [concat $spine $rows]
}
if {[llength $spine] > 0} {
  lappend data_spines $spine
}

# Remaining macros (the prefetcher's tables) in spines of their own, split
# where one would outgrow the core
set other_spines {}
set spine {}
foreach row [plain_rows $others] {
  if {[llength $spine] > 0 && [spine_height [concat $spine [list $row]]] > 0.8 * $core_height} {
    lappend other_spines $spine
    set spine {}
  }
  lappend spine $row
}
if {[llength $spine] > 0} {
  lappend other_spines $spine
}

# Spines from west to east: the first half of the data-bank spines, the
# prefetcher's, then the rest of the data-bank spines, mirrored so that their
# wide macros face the middle as well
proc mirrored {rows} {
  set swapped {}
  foreach row $rows {
    lappend swapped [lreverse $row]
  }
  return $swapped
}

set west_count [expr {[llength $data_spines] / 2}]
set spines [concat [lrange $data_spines 0 [expr {$west_count - 1}]] $other_spines]
foreach rows [lrange $data_spines $west_count end] {
  lappend spines [mirrored $rows]
}

# Each spine's west pin edge is moved east to the phase of 0.080 um against
# the 0.144 um period of the M4 and M5 tracks. The data-bank spines' pins
# routed clean at that phase, while the prefetcher's spine, at 0.010 um, left
# its west pin edge with violations that the router could not clear.
set ::grid_period 0.144
set ::pin_phase   0.080

proc pin_phase_shift {west_edge} {
  set period [expr {round($::grid_period * $::dbu)}]
  set phase  [expr {round($::pin_phase * $::dbu)}]
  set edge   [expr {round($west_edge * $::dbu)}]
  return [expr {double(($phase - $edge) % $period) / $::dbu}]
}

# Spines stand at even steps across the core, centred in height
set spine_count [llength $spines]
set index 0
foreach rows $spines {
  set west_width [column_width $rows 0]
  set east_width [column_width $rows 1]
  set centre [expr {$core_left + $core_width * ($index + 0.5) / $spine_count}]
  set back   [expr {$centre - ($east_width - $west_width) / 2.0}]
  set back   [expr {$back + [pin_phase_shift [expr {$back - $::back_gap / 2.0 - $west_width}]]}]
  set y [expr {$core_bottom + ($core_height - [spine_height $rows]) / 2.0}]
  foreach row $rows {
    lassign $row west east
    if {$west ne ""} {
      set x [expr {$back - $::back_gap / 2.0 - [macro_width $west]}]
      place_macro -macro_name [$west getName] -location [list $x $y] -orientation R0
    }
    if {$east ne ""} {
      set x [expr {$back + $::back_gap / 2.0}]
      place_macro -macro_name [$east getName] -location [list $x $y] -orientation MY
    }
    set y [expr {$y + [row_height $row] + $::stack_gap}]
  }
  incr index
}
