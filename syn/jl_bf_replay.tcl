# Replay flag to the filter input buffer

# Synthesis misses the clock on this path, so the routed jl_bf shows where it
# stands at each corner, from the port to every store register of the buffer.
set replay_ends {}
foreach register [all_registers -cells] {
  if {[string match {u_buf.g_slice*store_q*} [get_full_name $register]]} {
    lappend replay_ends $register
  }
}
if {[llength $replay_ends] == 0} {
  error "watched path replay: no store register of the input buffer found"
}

foreach corner $::env(CORNERS) {
  foreach {side delay} {setup max hold min} {
    set paths [find_timing_paths -from [get_ports req_bf_replay] -to $replay_ends \
      -corner $corner -path_delay $delay]
    if {[llength $paths] == 0} {
      error "watched path replay: no $side path at $corner"
    }
    set slack [get_property [lindex $paths 0] slack]
    puts [format "signoff path replay %s %s %.2f" $corner $side $slack]
  }
  report_checks -from [get_ports req_bf_replay] -to $replay_ends -path_delay max -corner $corner \
    -fields {fanout}
}
