source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc

set missing {}
set failed {}

# PARASITICS
set spef $::env(RESULTS_DIR)/6_final.spef
if {[file exists $spef]} {
  read_spef $spef
} else {
  lappend missing "extracted parasitics"
}
set_propagated_clock [all_clocks]

# CELLS, AREA AND UTILISATION
# Fill, tap and decap cells are left out of the cell count and the area.
set block [ord::get_db_block]
set cells 0
set macros 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set name [$master getName]
  if {[string match -nocase *FILLER* $name] || [string match -nocase *TAPCELL* $name] \
      || [string match -nocase *DECAP* $name]} {
    continue
  }
  if {[$master isBlock]} {
    incr macros
  } else {
    incr cells
  }
  set area [expr {$area + [ord::dbu_to_microns [$master getWidth]] \
    * [ord::dbu_to_microns [$master getHeight]]}]
}
set core [$block getCoreArea]
set core_area [expr {[ord::dbu_to_microns [$core dx]] * [ord::dbu_to_microns [$core dy]]}]
if {$cells == 0 || $core_area <= 0} {
  lappend missing "cells"
}

# ROUTING
# A net with more than one pin and no wire is unrouted.
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins > 1 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}
if {$unrouted > 0} {
  lappend failed "$unrouted unrouted nets"
}

# The router writes its DRC report only when violations are left, so the log must show the
# count of the last iteration.
set drc -1
set route_log $::env(LOG_DIR)/5_2_route.log
if {[file exists $route_log]} {
  set log [open $route_log]
  foreach line [split [read $log] "\n"] {
    regexp {Number of violations = ([0-9]+)} $line -> drc
  }
  close $log
}
if {$drc < 0} {
  lappend missing "router DRC count"
} elseif {$drc > 0} {
  lappend failed "$drc router DRC violations"
}

# SLACK PER CORNER
array set slack {}
foreach corner $::env(CORNERS) {
  foreach check {max min} {
    set value [sta::worst_slack -corner $corner -$check]
    if {![string is double -strict $value] || abs($value) > 1e20} {
      lappend missing "$check slack at $corner"
      set value nan
    } elseif {$value < 0} {
      lappend failed "negative [expr {$check eq "max" ? "setup" : "hold"}] slack at $corner"
    }
    set slack($corner,$check) $value
  }
}
# Every flop data input and every output must be timed. A pin tied to a constant is not, nor is
# one that the tie cells hold at a constant through logic (a flop bit that is never set).
proc tied_off {pin} {
  if {[llength [get_ports -quiet [get_full_name $pin]]] > 0} {
    set net [get_nets -quiet [get_full_name $pin]]
  } else {
    set net [get_nets -quiet -of_objects $pin]
  }
  if {$net eq ""} {
    return 1
  }
  foreach driver [get_pins -quiet -of_objects $net -filter "direction == output"] {
    if {[string match TIE* [get_property [get_cells -of_objects $driver] ref_name]]
        || [sta::pin_sim_logic_value $driver] in {0 1}} {
      return 1
    }
  }
  return 0
}

set unconstrained 0
foreach pin [concat [all_registers -data_pins] [all_outputs]] {
  if {[get_property $pin direction] eq "input" && [get_property $pin lib_pin_name] ne "D"} {
    continue
  }
  if {[tied_off $pin]} {
    continue
  }
  set value [get_property $pin slack_max]
  if {![string is double -strict $value] || $value > 1e20} {
    incr unconstrained
  }
}
if {$unconstrained > 0} {
  lappend failed "$unconstrained unconstrained endpoints"
}

# SUMMARY
set period [get_property [lindex [all_clocks] 0] period]
puts "\npnr: $::env(DESIGN_NAME) at [format %.0f $period] ps"
puts [format "%-24s %s" cells "$cells standard cells, $macros macros"]
puts [format "%-24s %.1f um2" area $area]
puts [format "%-24s %.1f %% of %.1f um2" utilisation [expr {100.0 * $area / $core_area}] $core_area]
puts [format "%-24s %d" "unrouted nets" $unrouted]
puts [format "%-24s %s" "router DRC violations" $drc]
foreach corner $::env(CORNERS) {
  puts [format "%-24s setup %8.1f ps   hold %8.1f ps" "worst slack $corner" \
    $slack($corner,max) $slack($corner,min)]
}

if {[llength $missing] > 0} {
  puts "pnr: report sections missing: [join $missing {, }]"
  exit 1
}
if {[llength $failed] > 0} {
  puts "pnr: fails: [join $failed {, }]"
  exit 2
}
puts "pnr: routed, no DRC violation, setup and hold met at every corner"
exit 0
