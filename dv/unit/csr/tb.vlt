// -----------------------------------------------------------------------------
// tb.vlt : Verilator waivers of the register testbench build
// -----------------------------------------------------------------------------

`verilator_config

// The package serves every unit, and one unit uses few of its helpers
lint_off -rule UNUSEDPARAM -file "*/kvr_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*/kvr_pkg.sv"

// Testbench processes on the falling edge use blocking assignments on purpose,
// and helper variables are wider than the fields they are cut from
lint_off -rule BLKSEQ -file "*tb_kvr_csr.sv"
lint_off -rule UNUSEDSIGNAL -file "*tb_kvr_csr.sv"
// The testbench reset is both a clocked input of the stand-ins and the reset
lint_off -rule SYNCASYNCNET -file "*tb_kvr_csr.sv"

// The clock starts from its declaration value, so it has no edge at time zero
lint_off -rule PROCASSINIT -file "*tb_kvr_csr.sv"
