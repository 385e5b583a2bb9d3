# -----------------------------------------------------------------------------
# constraint.sdc : clock and port timing of every layout
# -----------------------------------------------------------------------------

# =============================================================================
# Clock
# =============================================================================

# Times in picoseconds
set clock_period 3125
set clock_port   clk_i

create_clock -name clk_i -period $clock_period [get_ports $clock_port]

# =============================================================================
# Ports
# =============================================================================

# Budgets as a share of the period
set input_max  [expr {0.20 * $clock_period}]
set input_min  [expr {0.03 * $clock_period}]
set output_max [expr {0.20 * $clock_period}]
set output_min [expr {0.00 * $clock_period}]

# A hard block faces flops of the top whose clock arrives with about the
# block's own insertion delay, so its port delays are moved by that latency.
# Without it every input path of kvr_cnu failed hold by about 430 ps after
# clock tree synthesis. The latency differs by corner (KVR_PORT_LATENCY_WC and
# KVR_PORT_LATENCY_BC of the block's config), and one SDC serves both corners,
# so early data and late capture take the BC latency, and late data and early
# capture the WC one. The bound holds at each corner.
set latency_early 0
set latency_late  0
if {[info exists ::env(KVR_PORT_LATENCY_BC)]} {
  set latency_early $::env(KVR_PORT_LATENCY_BC)
}
if {[info exists ::env(KVR_PORT_LATENCY_WC)]} {
  set latency_late $::env(KVR_PORT_LATENCY_WC)
}

# rst_ni is timed like any other input
set data_inputs [all_inputs -no_clocks]

set_input_delay  -clock clk_i -max [expr {$input_max + $latency_late}] $data_inputs
set_input_delay  -clock clk_i -min [expr {$input_min + $latency_early}] $data_inputs
set_output_delay -clock clk_i -max [expr {$output_max - $latency_early}] [all_outputs]
set_output_delay -clock clk_i -min [expr {$output_min - $latency_late}] [all_outputs]
