# Replay flag to the filter input buffer, on the extracted wires of the final step

set replay_ends {}
foreach register [all_registers -cells] {
  set name [get_full_name $register]
  if {[string match {u_buf.g_slice*store_q*} $name]} {
    lappend replay_ends $register
  }
}
if {[llength $replay_ends] == 0} {
  error "no store registers of the filter input buffer found"
}

# one line per corner and side
foreach corner $::env(CORNERS) {
  foreach {side delay} {setup max hold min} {
    set paths [find_timing_paths -from [get_ports req_bf_replay] -to $replay_ends \
      -corner $corner -path_delay $delay]
    if {[llength $paths] == 0} {
      error "no path from req_bf_replay to the input buffer at $corner"
    }
    set slack [get_property [lindex $paths 0] slack]
    puts [format "replay path slack %s %s %.2f" $corner $side $slack]
  }
}

report_checks -from [get_ports req_bf_replay] -to $replay_ends -corner WC -path_delay max \
  -fields {fanout cap slew}
