suppress_msg 1212
foreach lib $env(LIB_FILES) {
  read_liberty $lib
}
read_verilog $env(NETLIST)
link_design ck_icn
read_sdc $env(SDC_FILE)
source [file join [file dirname [info script]] units.tcl]

# CLOCK NETWORK SLEW
# OpenSTA caps the toggle rate of a pin at one per slew from delay calculation. Before placement
# a clock gate drives every flop of its unit on one unbuffered net, with a slew of several ns, so
# the cap cut the clock rate of gated flops by up to two thirds and made it depend on the gate's
# drive. The clock is ideal here, so its whole network gets the ideal clock's zero slew.
# Clock pins are found from the registers and the clock gates, because a hierarchical search of
# every pin of the full netlist for the clock property crashed OpenSTA.
set clock_gates [get_cells -hierarchical -filter "ref_name =~ ICG*"]
set clock_loads [all_registers -clock_pins]
foreach pin [get_pins -of_objects $clock_gates -filter "direction == input"] {
  if {[get_property $pin is_clock]} {
    lappend clock_loads $pin
  }
}
set_assigned_transition 0 $clock_loads
set_assigned_transition 0 [get_pins -of_objects $clock_gates -filter "direction == output"]
set_input_transition 0 [get_ports clk]

set period [sta::time_ui_sta [get_property [get_clocks clk] period]]
set registers [all_registers -cells]
array set is_register {}
foreach cell $registers {
  set is_register([get_full_name $cell]) 1
}
set missing {}
array set power {}
array set macro_leakage {}
array set rate {}
array set groups {}
array set unit_power {}
array set contributor {}
array set unannotated {}
array set default_power {}
array set is_default {}
array set shape {}
array set contributor_leakage {}
array set contributor_cells {}

# Synthesis names a register after its RTL signal with a cell suffix
# (u_router.g_input[0].u_ibuf/jn_slot[1]$_DFFE_PN0P_), and a RAM macro after its wrapper.
proc rtl_name {cell} {
  set name [string map {/ . \\ ""} [get_full_name $cell]]
  regsub {\$_[A-Z0-9_]+_$} $name "" name
  return $name
}

# Simulation name of a register bit of a flattened array, or the name itself.
proc sim_name {rtl} {
  global signal shape merged_words
  # Yosys's memory mapping may merge the entries of an array written in parallel into a few wide
  # words, here taken as consecutive entries per word with the lowest in the low bits.
  if {[regexp {^(.*)\[([0-9]+)\]\[([0-9]+)\]$} $rtl -> base word flat]
      && [info exists shape($base)] && [info exists merged_words($base)]} {
    lassign $shape($base) entries width
    set entry [expr {$word * $entries / $merged_words($base) + $flat / $width}]
    return "$base\[$entry\]\[[expr {$flat % $width}]\]"
  }
  if {[info exists signal($rtl)]} {
    return $rtl
  }
  if {![regexp {^(.*)\[([0-9]+)\]$} $rtl -> base flat]} {
    return $rtl
  }
  if {![info exists shape($base)]} {
    return $rtl
  }
  lassign $shape($base) entries width
  set index [expr {$entries - 1 - $flat / $width}]
  if {$index < 0} {
    return $rtl
  }
  return "$base\[$index\]\[[expr {$flat % $width}]\]"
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

# Power class of a leaf cell: RAM macro, clock gate, register or latch, or other logic.
proc cell_class {cell} {
  global is_register
  set ref [get_property $cell ref_name]
  if {[string match fakeram* $ref]} {
    return macro
  }
  if {[string match ICG* $ref]} {
    return gate
  }
  if {[info exists is_register([get_full_name $cell])]} {
    return sequential
  }
  return combinational
}

# Power of each unit by class, from the largest instances that belong to one unit.
proc add_unit_power {inst case} {
  global unit_power
  set iter [$inst child_iterator]
  while {[$iter has_next]} {
    set child [$iter next]
    set name [get_full_name $child]
    if {[get_property $child is_hierarchical]} {
      if {![unit_decided $name]} {
        add_unit_power $child $case
      } else {
        add_leaf_power $child $case [unit_of $name]
      }
      continue
    }
    add_cell_power $child $case [unit_of $name]
  }
  $iter finish
}

proc add_leaf_power {inst case unit} {
  set iter [$inst child_iterator]
  while {[$iter has_next]} {
    set child [$iter next]
    if {[get_property $child is_hierarchical]} {
      add_leaf_power $child $case $unit
    } else {
      add_cell_power $child $case $unit
    }
  }
  $iter finish
}

proc add_cell_power {cell case unit} {
  global unit_power
  set class [cell_class $cell]
  set key "$case,$unit,$class"
  if {![info exists unit_power($key)]} {
    set unit_power($key) 0.0
  }
  set cell_power [sta::instance_power $cell [sta::cmd_scene]]
  set unit_power($key) [expr {$unit_power($key) + [lindex $cell_power 3]}]
  if {$case eq "idle"} {
    add_contributor $cell $class $cell_power
  }
}

# Idle contributors: a register or macro by its RTL signal, any other cell by the synthesized
# instance that holds it, all with their indices dropped, so every copy of a table or unit adds
# to one line. Each keeps its leakage apart from the total.
proc add_contributor {cell class cell_power} {
  global contributor contributor_leakage contributor_cells is_default
  if {$class eq "sequential" || $class eq "macro"} {
    set name [rtl_name $cell]
    regsub {\.g_[0-9a-z]+\.u_macro$} $name "" name
    regsub -all {\[[0-9]+\]} $name "" name
    set name "$class $name"
    if {[info exists is_default([get_full_name $cell])]} {
      append name " (default activity)"
    }
  } else {
    set path [split [get_full_name $cell] "/"]
    set parent [join [lrange $path 0 end-1] "/"]
    if {$parent eq ""} {
      set parent "(top)"
    }
    regsub -all {\[[0-9]+\]} $parent "" parent
    set name "$class in $parent"
  }
  if {![info exists contributor($name)]} {
    set contributor($name) 0.0
    set contributor_leakage($name) 0.0
    set contributor_cells($name) 0
  }
  set contributor($name) [expr {$contributor($name) + [lindex $cell_power 3]}]
  set contributor_leakage($name) [expr {$contributor_leakage($name) + [lindex $cell_power 2]}]
  incr contributor_cells($name)
}

# A flop is gated at idle when the activity that reaches its clock pin through the clock gates is
# below 1 % of the free clock's.
proc find_gated_flops {} {
  global registers period flops gated missing
  set free_rate [expr {2.0 / $period}]
  set clock_pins 0
  foreach cell $registers {
    if {[string match fakeram* [get_property $cell ref_name]]} {
      continue
    }
    set unit [unit_of [get_full_name $cell]]
    if {![info exists flops($unit)]} {
      set flops($unit) 0
      set gated($unit) 0
    }
    incr flops($unit)
    foreach pin [get_pins -of_objects $cell -filter "direction == input"] {
      if {![get_property $pin is_register_clock]} {
        continue
      }
      incr clock_pins
      if {[lindex [get_property $pin activity] 0] < 0.01 * $free_rate} {
        incr gated($unit)
      }
      break
    }
  }
  if {$clock_pins == 0} {
    lappend missing "clock activity of the flops"
  }
}

# A macro is asleep at idle when its wrapper's sleep input is high over the whole idle window.
proc find_sleeping_macros {} {
  global registers signal macro_count asleep_count asleep_leakage missing
  set macro_count 0
  set asleep_count 0
  set asleep_leakage 0.0
  foreach cell $registers {
    if {![string match fakeram* [get_property $cell ref_name]]} {
      continue
    }
    incr macro_count
    set wrapper [rtl_name $cell]
    regsub {\.g_[0-9a-z]+\.u_macro$} $wrapper "" wrapper
    if {![info exists signal($wrapper.sleep)]} {
      lappend missing "sleep activity of $wrapper"
      continue
    }
    lassign $signal($wrapper.sleep) activity duty
    if {$activity == 0 && $duty >= 0.9999} {
      incr asleep_count
      set asleep_leakage [expr {$asleep_leakage + [lindex [sta::instance_power $cell [sta::cmd_scene]] 2]}]
    }
  }
  if {$macro_count == 0} {
    lappend missing "macros"
  }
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

  # Synthesis flattens an unpacked array with a reset into one vector with element 0 in the top
  # bits, so bit 7 of an array of ten 4-bit entries is entry 8, bit 3 in the simulation. The
  # shape of each array comes from the simulation's names.
  array unset shape
  foreach key [array names signal {*\]\[*\]}] {
    if {[regexp {^(.*)\[([0-9]+)\]\[([0-9]+)\]$} $key -> base index bit]} {
      if {![info exists shape($base)]} {
        set shape($base) {0 0}
      }
      lassign $shape($base) entries width
      set shape($base) [list [expr {max($entries, $index + 1)}] [expr {max($width, $bit + 1)}]]
    }
  }

  # Arrays whose netlist bit index runs past the simulation's entry width
  array unset merged_words
  foreach cell $registers {
    if {[regexp {^(.*)\[([0-9]+)\]\[([0-9]+)\]$} [rtl_name $cell] -> base word flat]
        && [info exists shape($base)] && $flat >= [lindex $shape($base) 1]} {
      if {![info exists merged_words($base)] || $merged_words($base) <= $word} {
        set merged_words($base) [expr {$word + 1}]
      }
    }
  }

  set found 0
  set unannotated($name) {}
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
    set rtl [sim_name $rtl]
    if {[info exists signal($rtl)]} {
      foreach pin [get_pins -of_objects $cell -filter "direction == output"] {
        annotate $pin {*}$signal($rtl)
      }
      incr found
    } else {
      lappend unannotated($name) $cell
    }
  }
  set ports_found 0
  set ports [all_inputs -no_clocks]
  foreach port $ports {
    set port_name [get_full_name $port]
    if {[info exists signal($port_name)]} {
      lassign $signal($port_name) activity duty
      set_power_activity -input_ports [list $port_name] -activity $activity -duty $duty
      incr ports_found
    }
  }
  puts [format "Input ports annotated from simulation: %d of %d" $ports_found [llength $ports]]

  # A clock gate's output takes the simulated rate of the wrapper's gated clock. OpenSTA would
  # derive it from the probability of the enable, which treats the terms of the enable as
  # independent. Gates where the two differ by more than 1 % of the free clock are listed.
  set gate_mismatch($name) {}
  set gate_pins {}
  foreach gate [get_cells -hierarchical -filter "ref_name =~ ICG*"] {
    set wrapper [rtl_name $gate]
    regsub {\.u_icg$} $wrapper "" wrapper
    set output [get_pins -of_objects $gate -filter "direction == output"]
    if {[info exists signal($wrapper.gated_clk)]} {
      lappend gate_pins [list $output $wrapper]
    }
  }
  foreach entry $gate_pins {
    lassign $entry output wrapper
    lassign $signal($wrapper.gated_clk) activity duty
    sta::unset_power_pin_activity $output
  }
  foreach entry $gate_pins {
    lassign $entry output wrapper
    lassign $signal($wrapper.gated_clk) activity duty
    set derived [expr {[lindex [get_property $output activity] 0] * $period}]
    if {abs($derived - $activity) > 0.02} {
      lappend gate_mismatch($name) [format "%-50s %6.3f %6.3f" $wrapper $derived $activity]
    }
  }
  foreach entry $gate_pins {
    lassign $entry output wrapper
    sta::set_power_pin_activity $output \
      [expr {[lindex $signal($wrapper.gated_clk) 0] / $period}] [lindex $signal($wrapper.gated_clk) 1]
  }
  puts [format "Clock gate outputs annotated from simulation: %d" [llength $gate_pins]]
  set rate($name) [expr {100.0 * $found / max(1, [llength $registers])}]
  puts [format "Register outputs annotated from simulation: %d of %d (%.1f%%)" $found \
    [llength $registers] $rate($name)]
  if {$found == 0} {
    lappend missing "$name annotation"
  }

  report_power
  # Registers without simulated activity keep OpenSTA's default activity.
  set default_power($name) 0.0
  array unset is_default
  foreach cell $unannotated($name) {
    set is_default([get_full_name $cell]) 1
    set default_power($name) [expr {$default_power($name) \
      + [lindex [sta::instance_power $cell [sta::cmd_scene]] 3]}]
  }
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
  if {$name eq "idle"} {
    find_gated_flops
    find_sleeping_macros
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

puts "\nPower per unit (mW) by class: sequential, clock gate, combinational and macro"
puts [format "%-14s %29s   %29s %7s %7s" "" "load" "idle" "" "gated"]
puts [format "%-14s %7s %7s %7s %7s   %7s %7s %7s %7s %7s %7s" unit seq gate comb macro seq gate \
  comb macro flops idle]
set units {}
foreach key [array names unit_power load,*] {
  lassign [split $key ,] case unit class
  if {[lsearch -exact $units $unit] < 0} {
    lappend units $unit
  }
}
proc unit_sum {case unit} {
  global unit_power
  set sum 0.0
  foreach key [array names unit_power $case,$unit,*] {
    set sum [expr {$sum + $unit_power($key)}]
  }
  return $sum
}
set order {}
foreach unit $units {
  lappend order [list $unit [unit_sum load $unit]]
}
set all_flops 0
set all_gated 0
foreach entry [lsort -real -decreasing -index 1 $order] {
  set unit [lindex $entry 0]
  set row [list $unit]
  foreach case {load idle} {
    foreach class {sequential gate combinational macro} {
      set value 0.0
      if {[info exists unit_power($case,$unit,$class)]} {
        set value $unit_power($case,$unit,$class)
      }
      lappend row [milliwatts $value]
    }
  }
  set count 0
  set share "-"
  if {[info exists flops($unit)] && $flops($unit) > 0} {
    set count $flops($unit)
    set share [format "%.1f%%" [expr {100.0 * $gated($unit) / $count}]]
    incr all_flops $count
    incr all_gated $gated($unit)
  }
  lappend row $count $share
  puts [format "%-14s %7s %7s %7s %7s   %7s %7s %7s %7s %7s %7s" {*}$row]
}
puts [format "flops gated at idle: %d of %d (%.1f%%)" $all_gated $all_flops \
  [expr {100.0 * $all_gated / max(1, $all_flops)}]]

puts "\nRegisters without simulated activity, at OpenSTA's default activity:"
foreach name {load idle} {
  puts [format "%-6s %d registers, %s mW in the registers themselves" $name \
    [llength $unannotated($name)] [milliwatts $default_power($name)]]
}

puts "\nClock gates whose rate from the enable differs from the simulation (toggles per cycle):"
foreach name {load idle} {
  puts [format "%-6s %d gates" $name [llength $gate_mismatch($name)]]
  foreach line $gate_mismatch($name) {
    puts "  $line"
  }
}

puts "\nLargest idle contributors (mW): registers and macros by signal, other cells by instance"
puts [format "%8s %8s %7s  %s" total leakage cells contributor]
set ranked {}
foreach name [array names contributor] {
  lappend ranked [list $name $contributor($name)]
}
foreach entry [lrange [lsort -real -decreasing -index 1 $ranked] 0 19] {
  set name [lindex $entry 0]
  puts [format "%8.4f %8.4f %7d  %s" [expr {$contributor($name) * 1e3}] \
    [expr {$contributor_leakage($name) * 1e3}] $contributor_cells($name) $name]
}

# OUTSIDE THE MODEL
set macro_each [expr {$macro_leakage(idle) / max(1, $macro_count)}]
set cells_idle [expr {$power(idle) - [lindex $groups(idle) 19]}]
set idle_awake [expr {$power(idle) - $asleep_leakage}]
puts [format "\nStandard cells alone at idle: %s mW, %.1f%% of the power at load" \
  [milliwatts $cells_idle] [expr {100.0 * $cells_idle / $power(load)}]]
puts "\nOutside OpenSTA's model: the ASAP7 fakeram libraries give every macro a fixed leakage"
puts [format "(%.1f uW here) whatever its state, so a macro asleep still shows it. Without the leakage" \
  [expr {$macro_each * 1e6}]]
puts [format "of the %d of %d macros asleep over the whole idle window, idle is %s mW, %.1f%% of load." \
  $asleep_count $macro_count [milliwatts $idle_awake] [expr {100.0 * $idle_awake / $power(load)}]]

puts [format "\nidle / load: %.1f%% (target at most 10%%)" [expr {100.0 * $ratio}]]
if {$ratio > 0.10} {
  puts "power: idle power above 10% of the power at load"
  exit 2
}
puts "power: idle power within 10% of the power at load"
exit 0
