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

# UNIT INPUTS
# Inside the block a unit's inputs come from flops that the block's clock tree clocks with the
# unit's own, so a unit laid out alone times them from the clock pin of one of its flops at each
# corner. The PHY is clocked by the same balanced tree and launches phy_rx from its own flops, so
# phy_rx is timed the same way. The host-side ports of the block keep the ideal edge.
set block_inputs {apb_req* cmd_req* axi_rsp* cpl_rsp*}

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
  set unit_inputs {}
  foreach port $non_clock_inputs {
    set name [get_name $port]
    set outside 0
    foreach pattern $block_inputs {
      if {[string match $pattern $name]} {
        set outside 1
      }
    }
    if {!$outside} {
      lappend unit_inputs $port
    }
  }
  if {$reference ne "" && [llength $unit_inputs] > 0} {
    set_input_delay -max 700 -clock $clk_name -reference_pin [get_pins $reference] $unit_inputs
    set_input_delay -min 50 -clock $clk_name -reference_pin [get_pins $reference] $unit_inputs
  }
}
