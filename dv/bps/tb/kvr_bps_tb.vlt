// -----------------------------------------------------------------------------
// kvr_bps_tb.vlt : Verilator waivers of the BPS testbench build
// -----------------------------------------------------------------------------

`verilator_config

// A single build uses only part of the shared packages
lint_off -rule UNUSEDPARAM -file "*kvr_bps_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*kvr_bps_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*kvr_bps_trig_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*kvr_ram_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*kvr_tb_pkg.sv"

// The reset checks sample rst_ni on the clock while the design resets on it
lint_off -rule SYNCASYNCNET -file "*kvr_bps_tb.sv"
