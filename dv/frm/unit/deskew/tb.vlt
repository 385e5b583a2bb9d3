// -----------------------------------------------------------------------------
// tb.vlt : Verilator waivers of the deskew testbench build
// -----------------------------------------------------------------------------

`verilator_config

// The packages serve every unit, and one unit uses few of their entries
lint_off -rule UNUSEDPARAM -file "*kvr_frm_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*kvr_ram_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*kvr_frm_pkg.sv"

// Assertions use the reset in disable iff, which is not a synchronous reset
lint_off -rule SYNCASYNCNET -file "*" -match "*'rst_ni'*"
lint_off -rule SYNCASYNCNET -file "*tb_kvr_frm_deskew.sv"

// The testbench works on the falling edge with blocking assignments, and its
// clock starts from its declaration value
lint_off -rule BLKSEQ -file "*tb_kvr_frm_deskew.sv"
lint_off -rule PROCASSINIT -file "*tb_kvr_frm_deskew.sv"

// Testbench counters are plain integers cut to the fields they fill, and the
// reference model indexes its lane table with a number it has range-checked
lint_off -rule WIDTHEXPAND -file "*tb_kvr_frm_deskew.sv"
lint_off -rule WIDTHTRUNC -file "*tb_kvr_frm_deskew.sv"
lint_off -rule UNUSEDSIGNAL -file "*tb_kvr_frm_deskew.sv"
