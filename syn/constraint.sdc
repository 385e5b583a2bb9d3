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
# block's own insertion delay, so its port delays are moved by that latency
# (KVR_PORT_LATENCY of the block's config). Without it every input path of
# kvr_cnu failed hold by about 430 ps after clock tree synthesis. The figure
# of kvr_cnu is the mean of the insertion delays of its sinks at WC and BC
# after clock tree synthesis, as make -C syn pnr-clock CLOCK_BLOCK=kvr_cnu
# reports them.
set port_latency 0
if {[info exists ::env(KVR_PORT_LATENCY)]} {
  set port_latency $::env(KVR_PORT_LATENCY)
}

# rst_ni is timed like any other input
set data_inputs [all_inputs -no_clocks]

set_input_delay  -clock clk_i -max [expr {$input_max + $port_latency}] $data_inputs
set_input_delay  -clock clk_i -min [expr {$input_min + $port_latency}] $data_inputs
set_output_delay -clock clk_i -max [expr {$output_max - $port_latency}] [all_outputs]
set_output_delay -clock clk_i -min [expr {$output_min - $port_latency}] [all_outputs]
