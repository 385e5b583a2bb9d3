# -----------------------------------------------------------------------------
# pins.tcl : clock pin of the kvr_cnu hard block
# -----------------------------------------------------------------------------

# The clock pin goes to the top edge between the macro columns. The clock tree
# synthesis puts a chain of delay buffers in front of the ungated register
# tree on the straight line from the clock pin. From a corner pin that line
# crossed the macros, and detailed placement scattered the chain over about
# 250 um of wire, which made the ungated flops 170 ps later than the gated ones.
set_io_pin_constraint -pin_names {clk_i} -region top:75-85
