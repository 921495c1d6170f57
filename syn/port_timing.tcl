# Port timing against the clock tree, then the repair of the clock tree step

# The port delays of jl.sdc count from the ideal clock edge, while the
# registers of a unit see the clock some 300 to 600 ps
# later at WC. Every input then misses hold by about that much, the repair
# runs out of buffers, and input paths get the tree latency as free setup
# time. The sending and receiving units hang on the same tree at the top
# level, so we time the ports against the clock arrival at a register of
# this unit, the median one at WC, with the delays of jl.sdc unchanged.

proc sdc_port_delay {text command side} {
  if {![regexp "$command -$side (\[0-9.\]+) -clock clk" $text -> delay]} {
    error "no $command -$side found in jl.sdc"
  }
  return $delay
}

set sdc_file [open [file join [file dirname [info script]] jl.sdc]]
set sdc_text [read $sdc_file]
close $sdc_file

# median register
set arrivals {}
foreach register [all_registers -edge_triggered -cells] {
  if {[string match fakeram* [get_property $register ref_name]]} {
    continue
  }
  foreach pin [get_pins -of_objects $register -filter "is_register_clock==1"] {
    lappend arrivals [list [get_property $pin arrival_max_rise] $pin]
  }
}
if {[llength $arrivals] == 0} {
  error "no register clock pins found"
}
set arrivals [lsort -real -index 0 $arrivals]
lassign [lindex $arrivals [expr {[llength $arrivals] / 2}]] median_arrival reference_pin
puts [format "port clock reference %s, %.1f ps at WC (registers %.1f to %.1f ps)" \
  [get_full_name $reference_pin] $median_arrival \
  [lindex $arrivals 0 0] [lindex $arrivals end 0]]

# port delays against the reference
set port_inputs [delete_from_list [all_inputs] [get_ports clk]]
set port_outputs [all_outputs]
foreach side {max min} {
  set_input_delay -$side [sdc_port_delay $sdc_text set_input_delay $side] -clock clk \
    -reference_pin $reference_pin $port_inputs
  set_output_delay -$side [sdc_port_delay $sdc_text set_output_delay $side] -clock clk \
    -reference_pin $reference_pin $port_outputs
}

# repair as the clock tree step would have done
repair_timing_helper
detailed_placement
check_placement -verbose
