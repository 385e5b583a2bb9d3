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
# Port constraints
# =============================================================================

# Constant and unconnected ports carry no path
proc port_is_timed {port} {
  set pin [sta::get_port_pin $port]
  if {[sta::pin_sim_logic_value $pin] != "X"} {
    return 0
  }
  set count 0
  set pins [$pin connected_pin_iterator]
  while {[$pins has_next]} {
    $pins next
    incr count
  }
  $pins finish
  return [expr {$count > 1}]
}

# check_setup takes a port with only a max or only a min delay as
# constrained, so every port must start or end paths of both kinds at each
# corner
set untimed 0
foreach corner $::env(CORNERS) {
  foreach delay {max min} {
    foreach {side ports} [list -from [all_inputs -no_clocks] -to [all_outputs]] {
      foreach port $ports {
        if {[port_is_timed $port]
            && [llength [find_timing_paths $side $port -scenes $corner -path_delay $delay]] == 0} {
          puts $report "untimed port [get_full_name $port] $corner $delay"
          incr untimed
        }
      }
    }
  }
}
puts $report "ports untimed $untimed"

# check_setup returns 1 when it finds nothing
set clean [check_setup -verbose -unconstrained_endpoints -no_input_delay -no_output_delay \
             -no_clock -loops]
puts $report "check_setup [expr {$clean ? "clean" : "warnings"}]"

foreach clock [all_clocks] {
  puts $report [format "clock %s period %.1f" [get_name $clock] [get_property $clock period]]
}

# =============================================================================
# Slack per corner
# =============================================================================

# A slack above 1e30 means that no path was timed
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup -max hold -min} {
    set ws  [sta::worst_slack -scene $corner $delay]
    set wns [sta::worst_negative_slack -scene $corner $delay]
    set tns [sta::total_negative_slack -scene $corner $delay]
    puts $report [format "%s %s ws %.3f wns %.3f tns %.3f negative %d timed %d" \
                    $corner $check $ws $wns $tns [expr {$ws < 0}] [expr {$ws < 1e30}]]
  }
}

close $report
