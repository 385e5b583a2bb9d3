# -----------------------------------------------------------------------------
# finish.tcl : routed nets and slack per corner of the layout
# -----------------------------------------------------------------------------

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]
read_spef $::env(RESULTS_DIR)/6_final.spef

set report [open $::env(REPORTS_DIR)/6_finish_corners.rpt w]

# =============================================================================
# Nets
# =============================================================================

# Nets with fewer than two pins need no wire
set routed   0
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial]} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] == "NULL"} {
    incr unrouted
  } else {
    incr routed
  }
}
puts $report "nets routed $routed unrouted $unrouted"

# =============================================================================
# Slack per corner
# =============================================================================

foreach corner $::env(CORNERS) {
  foreach {check delay} {setup -max hold -min} {
    set ws  [sta::worst_slack -scene $corner $delay]
    set wns [sta::worst_negative_slack -scene $corner $delay]
    set tns [sta::total_negative_slack -scene $corner $delay]
    puts $report [format "%s %s ws %.1f wns %.1f tns %.1f" $corner $check $ws $wns $tns]
  }
}

close $report
