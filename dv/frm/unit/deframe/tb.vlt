// -----------------------------------------------------------------------------
// tb.vlt : Verilator waivers of the deframe testbench build
// -----------------------------------------------------------------------------

`verilator_config

// The package serves every unit, and one unit uses few of its entries
lint_off -rule UNUSEDPARAM -file "*kvr_frm_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*kvr_frm_pkg.sv"

// Assertions use the reset in disable iff, which is not a synchronous reset
lint_off -rule SYNCASYNCNET -file "*" -match "*'rst_ni'*"
lint_off -rule SYNCASYNCNET -file "*tb_kvr_frm_deframe.sv"

// The testbench drives on the falling edge with blocking assignments, its
// clock starts from its declaration value, its counters are plain integers
// cut to the fields they fill, and it reads only the outputs it checks
lint_off -rule BLKSEQ -file "*tb_kvr_frm_deframe.sv"
lint_off -rule PROCASSINIT -file "*tb_kvr_frm_deframe.sv"
lint_off -rule WIDTHEXPAND -file "*tb_kvr_frm_deframe.sv"
lint_off -rule WIDTHTRUNC -file "*tb_kvr_frm_deframe.sv"
lint_off -rule UNUSEDSIGNAL -file "*tb_kvr_frm_deframe.sv"
