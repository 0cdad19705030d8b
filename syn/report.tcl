suppress_msg 1212
foreach lib $env(LIB_FILES) {
  read_liberty $lib
}
read_verilog $env(NETLIST)
# TOP names another module for a run of one unit.
if {[info exists env(TOP)] && $env(TOP) ne ""} {
  link_design $env(TOP)
} else {
  link_design ck_icn
}
read_sdc $env(SDC_FILE)

# Resets are not buffered before placement, so only data pins are timed here.
set sta_recovery_removal_checks_enabled 0

set missing {}
file delete $env(PATHS_FILE)

source [file join [file dirname [info script]] units.tcl]

# CELLS AND AREA
array set cells {}
array set area {}
array set macros {}
array set cell_area {}
array set blocks {}
foreach inst [get_cells -hierarchical *] {
  if {[get_property $inst is_hierarchical]} {
    lappend blocks([unit_of [get_full_name $inst]]) $inst
    continue
  }
  set ref [get_property $inst ref_name]
  if {![info exists cell_area($ref)]} {
    set cell_area($ref) [get_property [get_property $inst liberty_cell] area]
  }
  set unit [unit_of [get_full_name $inst]]
  if {![info exists cells($unit)]} {
    set cells($unit) 0
    set area($unit) 0.0
  }
  incr cells($unit)
  set area($unit) [expr {$area($unit) + $cell_area($ref)}]
  if {[string match fakeram* $ref]} {
    incr macros($ref)
  }
}

puts "\nCells and area per unit (um2, macros included)"
puts [format "%-16s %10s %14s" unit cells area]
set total_cells 0
set total_area 0.0
foreach unit [lsort [array names cells]] {
  puts [format "%-16s %10d %14.1f" $unit $cells($unit) $area($unit)]
  incr total_cells $cells($unit)
  set total_area [expr {$total_area + $area($unit)}]
}
puts [format "%-16s %10d %14.1f" total $total_cells $total_area]
foreach ref [lsort [array names macros]] {
  puts "macro $ref: $macros($ref)"
}
if {$total_cells == 0} {
  lappend missing "cell count"
}
if {[array size macros] == 0} {
  lappend missing "SRAM macros"
}

# ENDPOINTS
# Register and macro inputs and the outputs, each with its worst setup slack.
set endpoints [all_registers -data_pins]
foreach inst [get_cells -hierarchical *] {
  if {[string match fakeram* [get_property $inst ref_name]]} {
    foreach pin [get_pins -of_objects $inst -filter "direction == input"] {
      if {[get_property $pin lib_pin_name] ne "clk"} {
        lappend endpoints $pin
      }
    }
  }
}
set endpoints [concat $endpoints [all_outputs]]

array set worst_slack {}
array set worst_pin {}
array set failing {}
foreach pin $endpoints {
  set slack [get_property $pin slack_max]
  if {![string is double -strict $slack] || $slack > 1e20} {
    continue
  }
  set name [get_full_name $pin]
  set unit [unit_of [parent_of $name]]
  if {![info exists worst_slack($unit)] || $slack < $worst_slack($unit)} {
    set worst_slack($unit) $slack
    set worst_pin($unit) $pin
  }
  if {$slack < 0} {
    incr failing($unit)
  }
}

# WORST SETUP SLACK
set wns [sta::worst_slack -max]
puts "\nWorst setup slack at the slow corner: [format %.1f $wns] ps (clock [get_property [get_clocks clk] period] ps)"
puts "Total negative slack: [format %.1f [sta::total_negative_slack -max]] ps"
if {![string is double -strict $wns] || $wns > 1e20} {
  lappend missing "worst slack"
}

# WORST PATH PER UNIT
puts "\nWorst setup path per unit (full paths in $env(PATHS_FILE))"
puts [format "%-16s %10s %9s  %s" unit slack failing "startpoint -> endpoint"]
foreach unit [lsort [array names worst_slack]] {
  set path [find_timing_paths -to $worst_pin($unit) -path_delay max]
  if {[llength $path] == 0} {
    lappend missing "path of $unit"
    continue
  }
  set start [get_full_name [get_property [lindex $path 0] startpoint]]
  set count [expr {[info exists failing($unit)] ? $failing($unit) : 0}]
  puts [format "%-16s %10.1f %9d  %s -> %s" $unit $worst_slack($unit) $count \
    $start [get_full_name $worst_pin($unit)]]
  puts [format "%-16s %10s %9s  %s" "" "" "" [path_shape [lindex $path 0]]]
  set paths_file [open $env(PATHS_FILE) a]
  puts $paths_file "UNIT $unit"
  close $paths_file
  report_checks -to $worst_pin($unit) -path_delay max -fields {fanout cap slew} -digits 1 \
    >> $env(PATHS_FILE)
}
# A unit without registers is timed by the worst path through its pins. A unit that synthesis
# flattened into its parent has no block of its own, so its cells' pins stand in.
foreach unit [lsort [array names cells]] {
  if {[info exists worst_slack($unit)]} {
    continue
  }
  set path {}
  if {[info exists blocks($unit)]} {
    set pins [get_pins -of_objects [lindex $blocks($unit) 0]]
  } else {
    set unit_cells {}
    foreach inst [get_cells -hierarchical *] {
      if {![get_property $inst is_hierarchical] && [unit_of [get_full_name $inst]] eq $unit} {
        lappend unit_cells $inst
      }
    }
    set pins [get_pins -of_objects $unit_cells]
  }
  if {[llength $pins] > 0} {
    set path [find_timing_paths -through $pins -path_delay max]
  }
  if {[llength $path] == 0} {
    lappend missing "timing of $unit"
    continue
  }
  set path [lindex $path 0]
  puts [format "%-16s %10.1f %9s  %s -> %s (through)" $unit [get_property $path slack] - \
    [get_full_name [get_property $path startpoint]] [get_full_name [get_property $path endpoint]]]
  puts [format "%-16s %10s %9s  %s" "" "" "" [path_shape $path]]
  set paths_file [open $env(PATHS_FILE) a]
  puts $paths_file "UNIT $unit"
  close $paths_file
  report_checks -through $pins -path_delay max -fields {fanout cap slew} -digits 1 \
    >> $env(PATHS_FILE)
}

if {![file exists $env(PATHS_FILE)] || [file size $env(PATHS_FILE)] == 0} {
  lappend missing "full paths"
}
if {[llength $missing] > 0} {
  puts "\nsynth: report sections missing: [join $missing {, }]"
  exit 1
}
if {$wns < 0} {
  puts "\nsynth: setup fails at the slow corner"
  exit 2
}
puts "\nsynth: setup met at the slow corner"
exit 0
