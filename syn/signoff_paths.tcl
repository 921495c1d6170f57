# Paths watched at sign-off

# Prints the worst setup and hold slack of the paths between two groups of
# registers at each corner, and the worst setup path in full.
proc watch_path {name from_pattern to_pattern} {
  set from [get_cells -quiet $from_pattern]
  set to [get_cells -quiet $to_pattern]
  if {[llength $from] == 0 || [llength $to] == 0} {
    error "watched path $name: no register matches $from_pattern or $to_pattern"
  }
  foreach corner $::env(CORNERS) {
    foreach {side delay} {setup max hold min} {
      set ends [find_timing_paths -from $from -to $to -path_delay $delay -corner $corner]
      if {[llength $ends] == 0} {
        error "watched path $name: no $side path at $corner"
      }
      set slack [get_property [lindex $ends 0] slack]
      puts [format "signoff path %s %s %s %.2f" $name $corner $side $slack]
    }
    report_checks -from $from -to $to -path_delay max -corner $corner -fields {fanout}
  }
}

# The saturating overflow count of the error log misses the clock by 172 ps
# in the strict synthesis report (ideal clocks, no buffering), so the routed
# jl_csr shows where it stands.
if {$::env(DESIGN_NAME) eq "jl_csr"} {
  watch_path log_overflow {u_log.log_free_q*} {u_log.log_overflow_q*}
}

# Prints the worst setup and hold slack from a group of ports to the
# registers whose names match a pattern, at each corner, and the worst setup
# path in full.
proc watch_port_path {name port_pattern register_pattern} {
  set from [get_ports -quiet $port_pattern]
  set to {}
  foreach register [all_registers -cells] {
    if {[string match $register_pattern [get_full_name $register]]} {
      lappend to $register
    }
  }
  if {[llength $from] == 0 || [llength $to] == 0} {
    error "watched path $name: no port matches $port_pattern or no register $register_pattern"
  }
  foreach corner $::env(CORNERS) {
    foreach {side delay} {setup max hold min} {
      set ends [find_timing_paths -from $from -to $to -path_delay $delay -corner $corner]
      if {[llength $ends] == 0} {
        error "watched path $name: no $side path at $corner"
      }
      set slack [get_property [lindex $ends 0] slack]
      puts [format "signoff path %s %s %s %.2f" $name $corner $side $slack]
    }
    report_checks -from $from -to $to -path_delay max -corner $corner -fields {fanout}
  }
}

# A lane result for the head slot goes through the head compare and the merge
# into the output buffer of jl_rob in the cycle it arrives, 750 ps after the
# clock, so the routed jl_rob shows what is left of that path.
if {$::env(DESIGN_NAME) eq "jl_rob"} {
  watch_port_path head_merge {prb_rob*} {u_out.*}
}
