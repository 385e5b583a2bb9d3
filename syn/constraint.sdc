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
# block's own insertion delay, which differs by corner. Its port delays are
# therefore taken from the clock arrival at one of its own flops
# (KVR_PORT_REFERENCE of the block's config), which is 0 while clocks are
# ideal and the propagated insertion delay of each corner after clock tree
# synthesis. Without it every input path of kvr_cnu failed hold by about
# 430 ps after clock tree synthesis.
set reference {}
if {[info exists ::env(KVR_PORT_REFERENCE)]} {
  set reference [get_pins $::env(KVR_PORT_REFERENCE)]
  if {[llength $reference] != 1} {
    error "KVR_PORT_REFERENCE $::env(KVR_PORT_REFERENCE) names no single pin"
  }
  set reference [list -reference_pin $reference]
}

# rst_ni is timed like any other input
set data_inputs [all_inputs -no_clocks]

set_input_delay  -clock clk_i {*}$reference -max $input_max  $data_inputs
set_input_delay  -clock clk_i {*}$reference -min $input_min  $data_inputs
set_output_delay -clock clk_i {*}$reference -max $output_max [all_outputs]
set_output_delay -clock clk_i {*}$reference -min $output_min [all_outputs]
