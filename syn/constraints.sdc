set clk_name clk
set clk_port_name clk
set clk_period 2777

# A unit laid out alone that holds an SRAM also has the free clock of its macro gates (free_clk),
# which is the same clock ahead of the unit's own gate.
create_clock -name $clk_name -period $clk_period [get_ports -quiet [list $clk_port_name free_clk]]
set_clock_uncertainty 50 [get_clocks $clk_name]

# IO DELAYS
# Every port is synchronous to clk. A quarter of the cycle is left to the logic outside.
set non_clock_inputs [all_inputs -no_clocks]
set_input_delay  -max 700 -clock $clk_name $non_clock_inputs
set_input_delay  -min 50  -clock $clk_name $non_clock_inputs
set_output_delay -max 700 -clock $clk_name [all_outputs]
set_output_delay -min 50  -clock $clk_name [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $non_clock_inputs
set_load 4 [all_outputs]

# UNIT PORTS
# Inside the block every port of a unit faces a flop that the block's balanced clock tree clocks
# with the unit's own flops, and the block's host-side ports face flops on the chip's tree. A
# unit laid out alone therefore times every port, inputs and outputs alike, from the clock pin
# of one of its own flops at each corner, because the ideal edge is early by the unit's clock
# insertion in both directions. A unit without flops (ck_xbar) has no such pin and keeps the
# ideal edge, as does the whole block in make synth, which has no clock tree.
proc first_flop_clock {net_name} {
  set nets [list $net_name]
  for {set level 0} {$level < 3 && [llength $nets] > 0} {incr level} {
    set flops {}
    set gated {}
    foreach net $nets {
      foreach pin [get_pins -quiet -of_objects [get_nets $net] -filter "direction == input"] {
        set cell [get_cells -of_objects $pin]
        set master [get_property $cell ref_name]
        if {[regexp {^(DFFH|DFFASRH|SDFH)} $master] && [get_property $pin is_register_clock]} {
          lappend flops [get_full_name $pin]
        } elseif {[string match ICG* $master]} {
          set output [get_pins -quiet -of_objects $cell -filter "direction == output"]
          lappend gated [get_full_name [get_nets -of_objects $output]]
        }
      }
    }
    if {[llength $flops] > 0} {
      return [lindex [lsort $flops] 0]
    }
    set nets $gated
  }
  return ""
}

if {[current_design] ne "ck_icn"} {
  set reference [first_flop_clock $clk_port_name]
  if {$reference ne ""} {
    set reference_pin [get_pins $reference]
    set_input_delay  -max 700 -clock $clk_name -reference_pin $reference_pin $non_clock_inputs
    set_input_delay  -min 50  -clock $clk_name -reference_pin $reference_pin $non_clock_inputs
    set_output_delay -max 700 -clock $clk_name -reference_pin $reference_pin [all_outputs]
    set_output_delay -min 50  -clock $clk_name -reference_pin $reference_pin [all_outputs]
  }
}
