# Synthesis of one design from a file list, set up by SYNTH_* variables

proc setting {name {default ""}} {
  if {[info exists ::env($name)] && $::env($name) ne ""} {
    return $::env($name)
  }
  if {$default eq ""} {
    error "$name is not set"
  }
  return $default
}

set top [setting SYNTH_TOP]
set file_list [setting SYNTH_FILES]
set out_dir [setting SYNTH_OUT]
set sdc [setting SYNTH_SDC]
set libs [setting SYNTH_LIBS]
set dont_use [setting SYNTH_DONT_USE none]
set defines [setting SYNTH_DEFINES none]
set params [setting SYNTH_PARAMS none]
set units [setting SYNTH_UNITS none]
set threads [setting SYNTH_THREADS 1]
file mkdir $out_dir

# libraries
foreach lib $libs {
  read_liberty $lib
}
if {$dont_use ne "none"} {
  set_dont_use $dont_use
}

# sources from the file list
set sources {}
set includes {}
set list_file [open $file_list]
foreach line [split [read $list_file] "\n"] {
  regsub {//.*$} $line {} line
  foreach word $line {
    if {[regexp {^\+incdir\+(.*)$} $word -> dirs]} {
      foreach dir [split [string trimright $dirs +] +] {
        lappend includes $dir
      }
    } elseif {[string index $word 0] in {+ -}} {
      error "$file_list: option $word is not handled"
    } else {
      lappend sources $word
    }
  }
}
close $list_file

set read_args [list -top $top]
foreach dir $includes {
  lappend read_args -include $dir
}
if {$defines ne "none"} {
  foreach define $defines {
    lappend read_args -define $define
  }
}
if {$params ne "none"} {
  foreach param $params {
    lappend read_args -parameter $param
  }
}
read_rtl {*}$read_args $sources

# Units are kept in place so that area and slack can be read per unit.
if {$units ne "none"} {
  set_keep_hierarchy -in_place $units
}

set_thread_count $threads
set_design_rules -same_polarity
link_design $top
read_sdc $sdc
synthesize -stages $out_dir/stages

# reports
write_netlist -flat $out_dir/$top.v
report_results > $out_dir/results.rpt
report_design_area > $out_dir/area.rpt
report_cell_usage >> $out_dir/area.rpt
report_memories > $out_dir/memories.rpt
report_worst_slack -max > $out_dir/timing.rpt
report_tns -max >> $out_dir/timing.rpt
report_checks -path_count 10 >> $out_dir/timing.rpt
report_check_types -violators >> $out_dir/timing.rpt

# worst endpoint of each kept unit
if {$units ne "none"} {
  set instances {}
  foreach cell [get_cells *] {
    set name [get_full_name $cell]
    set slash [string first / $name]
    if {$slash > 0} {
      dict set instances [string range $name 0 [expr {$slash - 1}]] 1
    }
  }
  file delete $out_dir/units.rpt
  foreach instance [lsort [dict keys $instances]] {
    report_checks -to $instance/* -format end -path_count 1 >> $out_dir/units.rpt
  }

  # worst path from each kept unit into each other one
  file delete $out_dir/between.rpt
  foreach from [lsort [dict keys $instances]] {
    foreach to [lsort [dict keys $instances]] {
      if {$from ne $to} {
        set report [open $out_dir/between.rpt a]
        puts $report "$from to $to"
        close $report
        report_checks -from $from/* -to $to/* -format end -path_count 1 >> $out_dir/between.rpt
      }
    }
  }
}
