# Juneau-LPM constraints, times in ps and loads in fF as in the ASAP7 cell libraries

current_design jl_top

# clock
set clk_period 1667
create_clock -name clk -period $clk_period [get_ports clk]

# port timing
set port_inputs [delete_from_list [all_inputs] [get_ports clk]]
set port_outputs [all_outputs]

set_input_delay -max 500 -clock clk $port_inputs
set_input_delay -min 50 -clock clk $port_inputs
set_output_delay -max 500 -clock clk $port_outputs
set_output_delay -min 50 -clock clk $port_outputs

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $port_inputs
set_load 2 $port_outputs

# reset
# rst_n is asserted asynchronously and released through jl_rst_sync, so the
# path from the port is never timed. The synchronized reset is timed as usual.
set_false_path -from [get_ports rst_n]
