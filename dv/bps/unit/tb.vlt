// -----------------------------------------------------------------------------
// tb.vlt : Verilator waivers of the Kinvara-BPS unit testbenches
// -----------------------------------------------------------------------------

`verilator_config

// A unit uses few of the package helpers and constants
lint_off -rule UNUSEDSIGNAL -file "*kvr_bps_pkg.sv" -match "*'cfg'*"
lint_off -rule UNUSEDPARAM -file "*kvr_bps_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*kvr_bps_trig_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*kvr_ram_pkg.sv"
lint_off -rule SYNCASYNCNET -file "*" -match "*rst_ni'*"
