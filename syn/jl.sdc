# Juneau-LPM constraints for jl_top and for each unit laid out on its own,
# times in ps and loads in fF as in the ASAP7 cell libraries

set design [current_design]
catch {set design [get_full_name $design]}

# clock
set clk_period 1667
create_clock -name clk -period $clk_period [get_ports clk]

# port timing
# Inputs between units leave a register of the sending unit, and outputs end
# at one in the receiving unit, so each side gets 500 ps of the cycle for its
# wiring and logic. The minimum delays stand for the shortest such path.
set port_inputs [delete_from_list [all_inputs] [get_ports clk]]
set port_outputs [all_outputs]

set_input_delay -max 500 -clock clk $port_inputs
set_input_delay -min 50 -clock clk $port_inputs
set_output_delay -max 500 -clock clk $port_outputs
set_output_delay -min 50 -clock clk $port_outputs

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $port_inputs
set_load 2 $port_outputs

# reset
# Until the flow has buffered it, the synchronized reset is one net to every
# register, so its recovery and removal checks are left out of synthesis and
# placement. syn/reset_timing.tcl takes this exception back ahead of the clock
# tree, and the layout is signed off with the reset timed.
set_false_path -to [all_registers -async_pins]

# At the top level rst_n is asserted asynchronously and released through
# jl_rst_sync, so the path from the port is never timed. A unit gets the
# synchronized reset on its rst_n port, which is timed like any other input.
if {$design eq "jl_top"} {
  set_false_path -from [get_ports rst_n]
}
