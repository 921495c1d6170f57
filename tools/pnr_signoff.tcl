# Sign-off checks of the routed design, at every corner of the flow

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
extract_parasitics -for_timing -ext_model_file $::env(RCX_RULES)

report_worst_slack -max
report_worst_slack -min
report_tns -max
report_tns -min

# one line per corner and side, read by scripts/pnr_report.py
foreach corner $::env(CORNERS) {
  puts [format "signoff slack %s setup %.2f" $corner [worst_slack -max -corner $corner]]
  puts [format "signoff slack %s hold %.2f" $corner [worst_slack -min -corner $corner]]
}

# worst paths of each corner, reset recovery and removal included
foreach corner $::env(CORNERS) {
  report_checks -path_delay max -corner $corner -group_path_count 3 -format end
  report_checks -path_delay min -corner $corner -group_path_count 3 -format end
}
report_checks -path_delay max -corner WC -path_group clk

# paths that a unit watches, from syn/
source $::env(SIGNOFF_PATHS_TCL)

# The run record passes only if all of these pass.
check_run -last {routed route_violations setup hold}
