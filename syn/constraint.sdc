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

# rst_ni is timed like any other input
set data_inputs [all_inputs -no_clocks]

set_input_delay  -clock clk_i -max $input_max  $data_inputs
set_input_delay  -clock clk_i -min $input_min  $data_inputs
set_output_delay -clock clk_i -max $output_max [all_outputs]
set_output_delay -clock clk_i -min $output_min [all_outputs]
