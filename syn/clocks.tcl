# -----------------------------------------------------------------------------
# clocks.tcl : clock tree levels and insertion delay per branch
# -----------------------------------------------------------------------------

source $::env(SCRIPTS_DIR)/load.tcl
load_design 4_cts.odb 4_cts.sdc
set_propagated_clock [all_clocks]
estimate_parasitics -placement

# Arrivals of every pin, for the sinks below
report_worst_slack -min -digits 1

# =============================================================================
# Tree walk
# =============================================================================

# Each sink is filed under its branch, the clock gate above it or the ungated
# tree, with the buffers on its path from the clock port. Dummy loads (clock
# inverters without an output net) are left out.
set sinks {}
set used  {}

proc walk {net branch buffers} {
  global sinks
  foreach iterm [$net getITerms] {
    if {![$iterm isInputSignal]} {
      continue
    }
    set inst   [$iterm getInst]
    set master [[$inst getMaster] getName]
    if {[regexp {^(BUF|INV|CKINV|HB)} $master]} {
      set output [$inst getFirstOutput]
      if {$output != "NULL" && [$output getNet] != "NULL"} {
        walk [$output getNet] $branch [concat $buffers [list [$inst getName]]]
      }
    } elseif {[regexp {^ICG} $master]} {
      if {[[$iterm getMTerm] getName] != "CLK"} {
        continue
      }
      lappend sinks [list "clock gates" $iterm $buffers]
      walk [[$inst getFirstOutput] getNet] [string map {\\ {}} [$inst getName]] $buffers
    } else {
      set kind [expr {[[$inst getMaster] isBlock] ? "macros" : "flops"}]
      lappend sinks [list "$branch $kind" $iterm $buffers]
    }
  }
}

set port [[ord::get_db_block] findBTerm clk_i]
walk [$port getNet] ungated {}

# =============================================================================
# Insertion delay per branch
# =============================================================================

# Latest rise arrival at WC and earliest at BC, in picoseconds
proc arrival {iterm min_max} {
  set pin    [get_pins [$iterm getName]]
  set vertex [lindex [$pin vertices] 0]
  set path   [sta::vertex_worst_arrival_path_rf $vertex rise $min_max]
  return [expr {[$path arrival] * 1e12}]
}

proc stats {values} {
  set sum 0.0
  foreach value $values {
    set sum [expr {$sum + $value}]
  }
  return [list [tcl::mathfunc::min {*}$values] [expr {$sum / [llength $values]}] \
            [tcl::mathfunc::max {*}$values]]
}

foreach sink $sinks {
  lassign $sink branch iterm buffers
  lappend levels($branch) [llength $buffers]
  lappend late($branch)   [arrival $iterm max]
  lappend early($branch)  [arrival $iterm min]
  foreach buffer $buffers {
    dict set used $branch $buffer 1
  }
  if {$branch != "clock gates"} {
    lappend all_late  [lindex $late($branch) end]
    lappend all_early [lindex $early($branch) end]
  }
}

set report [open $::env(REPORTS_DIR)/4_clocks.rpt w]
puts $report [format "%-56s %6s %7s %8s  %-20s %-20s" branch sinks levels buffers \
                "WC min/mean/max ps" "BC min/mean/max ps"]
foreach branch [lsort [array names levels]] {
  lassign [stats $levels($branch)] low - high
  puts $report [format "%-56s %6d %3d-%-3d %8d  %-20s %-20s" $branch [llength $levels($branch)] \
                  $low $high [dict size [dict get $used $branch]] \
                  [format "%.0f/%.0f/%.0f" {*}[stats $late($branch)]] \
                  [format "%.0f/%.0f/%.0f" {*}[stats $early($branch)]]]
}
lassign [stats $all_late] late_min late_mean late_max
lassign [stats $all_early] early_min early_mean early_max
puts $report [format "sinks WC %.0f to %.0f ps (skew %.0f, mean %.0f), BC %.0f to %.0f ps (skew %.0f, mean %.0f)" \
                $late_min $late_max [expr {$late_max - $late_min}] $late_mean \
                $early_min $early_max [expr {$early_max - $early_min}] $early_mean]
close $report

puts [exec cat $::env(REPORTS_DIR)/4_clocks.rpt]
