# Checks again on a finished layout, with its own SDC and extracted parasitics
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
read_spef $::env(RESULTS_DIR)/6_final.spef
set_propagated_clock [all_clocks]
source $::env(POST_FINAL_REPORT_TCL)
