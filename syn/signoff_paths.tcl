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

# failing paths by group
# When a corner misses, the worst path of every pair of start and end groups
# is printed as "signoff group <corner> <side> <ps> <endpoints> <from> -> <to>",
# so a unit that misses shows every kind of path that needs work and not only
# the worst few endpoints. Bus and instance indices are folded to [*], and the
# pin of a register is dropped.
proc path_group {pin} {
  set name [get_full_name $pin]
  regsub {/(D|CLK|RESETN|SETN|Q|QN)$} $name {} name
  regsub -all {\[[0-9]+\]} $name {[*]} name
  regsub {\$_[A-Z0-9_]+_$} $name {} name
  return $name
}

proc report_failing_groups {corner side delay} {
  set ends [find_timing_paths -path_delay $delay -corner $corner -group_path_count 50000 \
    -endpoint_path_count 1 -slack_max 0]
  set worst [dict create]
  set count [dict create]
  foreach path $ends {
    set key "[path_group [get_property $path startpoint]] -> [path_group [get_property $path endpoint]]"
    set slack [get_property $path slack]
    dict incr count $key
    if {![dict exists $worst $key] || $slack < [dict get $worst $key]} {
      dict set worst $key $slack
    }
  }
  set rows {}
  dict for {key slack} $worst {
    lappend rows [list $slack [dict get $count $key] $key]
  }
  foreach row [lsort -real -index 0 $rows] {
    lassign $row slack endpoints key
    puts [format "signoff group %s %s %.2f %d %s" $corner $side $slack $endpoints $key]
  }
}

foreach corner $::env(CORNERS) {
  if {[worst_slack -max -corner $corner] < 0} {
    report_failing_groups $corner setup max
  }
  if {[worst_slack -min -corner $corner] < 0} {
    report_failing_groups $corner hold min
  }
}
