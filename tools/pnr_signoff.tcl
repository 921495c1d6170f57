# Sign-off checks of the routed design, at every corner of the flow

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
extract_parasitics -for_timing -ext_model_file $::env(RCX_RULES)

report_worst_slack -max
report_worst_slack -min
report_tns -max
report_tns -min

# The run record passes only if all of these pass.
check_run -last {routed route_violations setup hold}
