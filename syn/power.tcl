suppress_msg 1212
foreach lib $env(LIB_FILES) {
  read_liberty $lib
}
read_verilog $env(NETLIST)
link_design ck_icn
read_sdc $env(SDC_FILE)
source [file join [file dirname [info script]] units.tcl]

set period [sta::time_ui_sta [get_property [get_clocks clk] period]]
set missing {}
array set power {}
array set macro_leakage {}
array set rate {}
array set groups {}
array set unit_power {}

# Synthesis names a register after its RTL signal with a cell suffix
# (u_router.g_input[0].u_ibuf/jn_slot[1]$_DFFE_PN0P_), and a RAM macro after its wrapper.
proc rtl_name {cell} {
  set name [string map {/ . \\ ""} [get_full_name $cell]]
  regsub {\$_[A-Z0-9_]+_$} $name "" name
  return $name
}

proc annotate {pin activity duty} {
  global period
  if {[get_property $pin direction] ne "output"} {
    return
  }
  if {[string match *N [get_property $pin lib_pin_name]]} {
    set duty [expr {1.0 - $duty}]
  }
  sta::set_power_pin_activity $pin [expr {$activity / $period}] $duty
}

# Power of each unit, from the largest instances that belong to one unit.
proc add_unit_power {inst case} {
  global unit_power
  set iter [$inst child_iterator]
  while {[$iter has_next]} {
    set child [$iter next]
    set name [get_full_name $child]
    if {[get_property $child is_hierarchical] && ![unit_decided $name]} {
      add_unit_power $child $case
      continue
    }
    set key "$case,[unit_of $name]"
    if {![info exists unit_power($key)]} {
      set unit_power($key) 0.0
    }
    set unit_power($key) [expr {$unit_power($key) + [lindex [sta::instance_power $child [sta::cmd_scene]] 3]}]
  }
  $iter finish
}

# POWER PER ACTIVITY
foreach {name file} $env(ACTIVITY) {
  puts "\n$name activity: $file"
  array unset signal
  set input [open $file]
  while {[gets $input line] >= 0} {
    set signal([lindex $line 0]) [lrange $line 1 2]
  }
  close $input

  set found 0
  set registers [all_registers -cells]
  foreach cell $registers {
    set rtl [rtl_name $cell]
    if {[string match fakeram* [get_property $cell ref_name]]} {
      regsub {\.g_[0-9a-z]+\.u_macro$} $rtl "" rtl
      set bits 0
      foreach pin [get_pins -of_objects $cell -filter "direction == output"] {
        regsub {^rd_out} [get_property $pin lib_pin_name] rdata bit
        if {[info exists signal($rtl.$bit)]} {
          annotate $pin {*}$signal($rtl.$bit)
          incr bits
        }
      }
      if {$bits > 0} {
        incr found
      }
      continue
    }
    if {[info exists signal($rtl)]} {
      foreach pin [get_pins -of_objects $cell -filter "direction == output"] {
        annotate $pin {*}$signal($rtl)
      }
      incr found
    }
  }
  foreach port [all_inputs -no_clocks] {
    set port_name [get_full_name $port]
    if {[info exists signal($port_name)]} {
      lassign $signal($port_name) activity duty
      set_power_activity -input_ports [list $port_name] -activity $activity -duty $duty
    }
  }
  set rate($name) [expr {100.0 * $found / max(1, [llength $registers])}]
  puts [format "Register outputs annotated from simulation: %d of %d (%.1f%%)" $found \
    [llength $registers] $rate($name)]
  if {$found == 0} {
    lappend missing "$name annotation"
  }

  report_power
  set groups($name) [sta::design_power [sta::cmd_scene]]
  set power($name) [lindex $groups($name) 3]
  set macro_leakage($name) [lindex $groups($name) 18]
  if {![string is double -strict $power($name)] || $power($name) <= 0} {
    lappend missing "$name power"
  }
  add_unit_power [sta::top_instance] $name
  set unit_total 0.0
  foreach key [array names unit_power $name,*] {
    set unit_total [expr {$unit_total + $unit_power($key)}]
  }
  if {[string is double -strict $power($name)] && abs($unit_total - $power($name)) > 0.01 * $power($name)} {
    lappend missing "$name power per unit (sums to [format %.3f [expr {$unit_total * 1e3}]] mW)"
  }
}

if {![info exists power(load)] || ![info exists power(idle)]} {
  lappend missing "load and idle cases"
}
if {[llength $missing] > 0} {
  puts "\npower: report sections missing: [join $missing {, }]"
  exit 1
}

# RESULT
# design_power lists internal, switching, leakage and total for the design, then the same for
# the sequential, combinational, clock, macro and pad groups.
proc milliwatts {value} {
  return [format %.2f [expr {$value * 1e3}]]
}

set ratio [expr {$power(idle) / $power(load)}]
puts "\nPower of one node at the slow corner (mW), activity from $env(SOURCE)"
puts [format "%-6s %8s %11s %14s %7s %7s %15s %10s" case total sequential combinational clock \
  macro "macro leakage" annotated]
foreach name {load idle} {
  set values $groups($name)
  puts [format "%-6s %8s %11s %14s %7s %7s %14.1f%% %9.1f%%" $name [milliwatts [lindex $values 3]] \
    [milliwatts [lindex $values 7]] [milliwatts [lindex $values 11]] \
    [milliwatts [lindex $values 15]] [milliwatts [lindex $values 19]] \
    [expr {100.0 * $macro_leakage($name) / $power($name)}] $rate($name)]
}

puts "\nPower per unit (mW), largest at load first"
puts [format "%-16s %8s %8s" unit load idle]
set units {}
foreach key [array names unit_power load,*] {
  lappend units [list [string range $key 5 end] $unit_power($key)]
}
foreach entry [lsort -real -decreasing -index 1 $units] {
  set unit [lindex $entry 0]
  set idle 0.0
  if {[info exists unit_power(idle,$unit)]} {
    set idle $unit_power(idle,$unit)
  }
  puts [format "%-16s %8s %8s" $unit [milliwatts [lindex $entry 1]] [milliwatts $idle]]
}

puts [format "\nidle / load: %.1f%% (target at most 10%%)" [expr {100.0 * $ratio}]]
if {$ratio > 0.10} {
  puts "power: idle power above 10% of the power at load"
  exit 2
}
puts "power: idle power within 10% of the power at load"
exit 0
