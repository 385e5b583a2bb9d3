// -----------------------------------------------------------------------------
// tb.vlt : Verilator waivers of the rotator testbench build
// -----------------------------------------------------------------------------

`verilator_config

// The package serves every unit, and one unit uses few of its helpers
lint_off -rule UNUSEDPARAM -file "*/kvr_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*/kvr_pkg.sv"
