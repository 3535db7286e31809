# Synthesis of one top at the slow corner; settings come from the make include

proc setting {name {default ""}} {
  if {[info exists ::env($name)] && $::env($name) ne ""} {
    return $::env($name)
  }
  return $default
}

# Expand a file list: -F paths count from the list, -f paths from here
proc read_list {path relative files_var incdirs_var} {
  upvar $files_var files
  upvar $incdirs_var incdirs
  set base [expr {$relative ? [file dirname $path] : "."}]
  set channel [open $path r]
  set text [read $channel]
  close $channel
  set words {}
  foreach line [split $text "\n"] {
    regsub {//.*$} $line "" line
    regsub {^\s*#.*$} $line "" line
    lappend words {*}$line
  }
  for {set i 0} {$i < [llength $words]} {incr i} {
    set word [lindex $words $i]
    if {$word eq "-F" || $word eq "-f"} {
      incr i
      set nested [lindex $words $i]
      if {[file pathtype $nested] ne "absolute"} {
        set nested [file join $base $nested]
      }
      read_list $nested [expr {$word eq "-F"}] files incdirs
    } elseif {[string match "+incdir+*" $word]} {
      foreach dir [lrange [split $word "+"] 2 end] {
        if {$dir ne ""} {
          lappend incdirs [file normalize [file join $base $dir]]
        }
      }
    } else {
      lappend files [file normalize [file join $base $word]]
    }
  }
}

set top       [setting SYNTH_TOP mdl_l1d]
set out       [setting SYNTH_OUT build/synth]
set file_list [setting SYNTH_FILELIST rtl/mdl_l1d.f]
file mkdir $out

# Libraries, macros last
foreach lib [setting SYNTH_LIBS] {
  read_liberty $lib
}
foreach lef [setting SYNTH_LEFS] {
  read_lef $lef
}
set_dont_use [setting SYNTH_DONT_USE]
set_thread_count [setting SYNTH_THREADS 1]

# Design
set files {}
set incdirs {}
read_list $file_list 1 files incdirs
set options [list -top $top]
foreach dir $incdirs {
  lappend options -include $dir
}
foreach param [setting SYNTH_PARAMS] {
  lappend options -parameter $param
}
foreach box [setting SYNTH_BLACKBOXES] {
  lappend options -blackbox $box
}
read_rtl {*}$options $files
foreach port [setting SYNTH_RESET] {
  set_reset_inputs $port
}

# Kept modules keep the ports of the text and are built where they stand,
# against the timing of the whole design
if {[setting SYNTH_KEEP_MODULES] ne ""} {
  set_keep_hierarchy -in_place {*}[setting SYNTH_KEEP_MODULES]
}
link_design $top

# Constraints
read_sdc [setting SYNTH_SDC syn/constraints.sdc]

# The reset reaches every register and gets its buffer tree in layout, so
# synthesis does not time it.
foreach port [setting SYNTH_UNTIMED_INPUTS] {
  set_false_path -from [get_ports $port]
}

set synth_options [list -effort [setting SYNTH_EFFORT medium]]
if {[setting SYNTH_HINTS] ne ""} {
  lappend synth_options -stages [setting SYNTH_HINTS]
}
synthesize {*}$synth_options
write_netlist $out/$top.v

# Reports
report_results > $out/results.txt
report_design_area > $out/area.txt
report_cell_usage > $out/cells.txt
report_memories > $out/memories.txt
report_check_types > $out/limits.txt
report_estimate -path_count 4 > $out/estimate.txt
report_checks -path_count 20 > $out/paths.txt

# Worst paths into each stage: each unit of the top, then named groups
set stages {}
foreach cell [concat [get_cells -quiet u_*.*] [get_cells -quiet -hierarchical u_*/*]] {
  if {[regexp {^([^./]+)([./])} [get_full_name $cell] -> unit separator] &&
      ![dict exists $stages $unit]} {
    dict set stages $unit "$unit$separator*"
  }
}
foreach {name pattern} [setting SYNTH_STAGE_GROUPS] {
  dict set stages $name $pattern
}
set summary [open $out/stages.txt w]
dict for {name pattern} $stages {
  set ends [get_cells -quiet -hierarchical $pattern]
  if {[llength $ends] == 0} {
    puts $summary [format "%-16s no cells match %s" $name $pattern]
    continue
  }
  set report $out/paths_$name.txt
  if {[catch {report_checks -to $ends -path_count 5 > $report} message]} {
    puts $summary [format "%-16s not reported: %s" $name $message]
    continue
  }
  set channel [open $report r]
  set slack "no timed path"
  foreach line [split [read $channel] "\n"] {
    if {[regexp {slack} $line]} {
      set slack [string trim $line]
      break
    }
  }
  close $channel
  puts $summary [format "%-16s %s" $name $slack]
}
close $summary

# A report that came out empty fails the run
foreach report [glob $out/*.txt] {
  if {[file size $report] == 0} {
    puts stderr "synthesis report $report is empty"
    exit 1
  }
}
