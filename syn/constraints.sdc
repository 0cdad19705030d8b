set clk_name clk
set clk_port_name clk
set clk_period 2777

create_clock -name $clk_name -period $clk_period [get_ports $clk_port_name]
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
