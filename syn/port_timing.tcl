# Port timing against the clock tree, then the repair of the clock tree step

# The port delays of jl.sdc count from the ideal clock edge, while the
# registers of a unit see the clock some 300 to 600 ps
# later at WC. Every input then misses hold by about that much, the repair
# runs out of buffers, and input paths get the tree latency as free setup
# time. The sending and receiving units hang on the same tree at the top
# level, so we time the ports against the clock arrival at a register of
# this unit, the median one at WC, with the delays of jl.sdc unchanged.

# port budgets of jl.sdc
# jl.sdc is run in an interpreter of its own in which every timing command
# does nothing, and its groups and budget_ports are taken from there.
set sdc_reader [interp create]
$sdc_reader eval {proc unknown {args} {}}
$sdc_reader eval [list source [file join [file dirname [info script]] jl.sdc]]
foreach name {clk_period port_wire port_skew port_shortest port_groups} {
  set ::$name [$sdc_reader eval [list set $name]]
}
proc ::budget_ports [$sdc_reader eval {info args budget_ports}] \
  [$sdc_reader eval {info body budget_ports}]
interp delete $sdc_reader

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
budget_ports -reference_pin $reference_pin

# repair as the clock tree step would have done
repair_timing_helper
detailed_placement
check_placement -verbose
