# -----------------------------------------------------------------------------
# timing.tcl : setup timing report of the synthesized netlist
# -----------------------------------------------------------------------------

source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

# The reset net has no buffer tree before placement, so recovery and removal
# checks are left to the placed design.
set sta_recovery_removal_checks_enabled 0

set report $::env(REPORTS_DIR)/1_synth_timing.rpt
set paths 10
if {[info exists ::env(KVR_REPORT_PATHS)]} {
  set paths $::env(KVR_REPORT_PATHS)
}

report_checks -scenes WC -path_delay max -group_path_count $paths -endpoint_path_count 1 \
  -sort_by_slack -fields {fanout} -digits 1 > $report
