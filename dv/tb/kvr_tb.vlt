// -----------------------------------------------------------------------------
// kvr_tb.vlt : Verilator waivers of the testbench build
// -----------------------------------------------------------------------------

`verilator_config

// A single build uses only part of the shared package
lint_off -rule UNUSEDPARAM -file "*kvr_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*kvr_pkg.sv"

// The reset checks sample rst_ni on the clock while the design resets on it
lint_off -rule SYNCASYNCNET -file "*kvr_tb.sv"
