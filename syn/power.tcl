suppress_msg 1212
foreach lib $env(LIB_FILES) {
  read_liberty $lib
}
read_verilog $env(NETLIST)
link_design ck_icn
read_sdc $env(SDC_FILE)

set period [sta::time_ui_sta [get_property [get_clocks clk] period]]
set missing {}
array set power {}
array set macro_leakage {}
array set rate {}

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

# POWER PER ACTIVITY
# design_power gives internal, switching, leakage and total for the design, then for the
# sequential, combinational, clock, macro and pad groups.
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
  set groups [sta::design_power [sta::cmd_scene]]
  set power($name) [lindex $groups 3]
  set macro_leakage($name) [lindex $groups 18]
  if {![string is double -strict $power($name)] || $power($name) <= 0} {
    lappend missing "$name power"
  }
}

if {[llength $missing] > 0} {
  puts "\npower: report sections missing: [join $missing {, }]"
  exit 1
}

# RESULT
set ratio [expr {$power(idle) / $power(load)}]
puts "\nPower of one node at the slow corner, activity from $env(SOURCE)"
puts [format "%-6s %12s %22s %12s" case "total (mW)" "macro leakage share" "annotated"]
foreach name {load idle} {
  puts [format "%-6s %12.3f %21.1f%% %11.1f%%" $name [expr {$power($name) * 1e3}] \
    [expr {100.0 * $macro_leakage($name) / $power($name)}] $rate($name)]
}
puts [format "idle / load: %.1f%% (target at most 10%%)" [expr {100.0 * $ratio}]]
if {$ratio > 0.10} {
  puts "power: idle power above 10% of the power at load"
  exit 2
}
puts "power: idle power within 10% of the power at load"
exit 0
