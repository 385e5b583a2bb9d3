// -----------------------------------------------------------------------------
// tb.vlt : Verilator waivers of the weight memory testbench build
// -----------------------------------------------------------------------------

`verilator_config

// The package serves every unit, and one unit uses few of its helpers
lint_off -rule UNUSEDPARAM -file "*/kvr_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*/kvr_pkg.sv"

// Assertions disable on the asynchronous reset, which Verilator reports as a
// synchronous use
lint_off -rule SYNCASYNCNET

// Testbench integers index arrays narrower than 32 bits
lint_off -rule UNUSEDSIGNAL -file "*/tb_kvr_wram.sv"
