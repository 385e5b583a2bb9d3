// -----------------------------------------------------------------------------
// kvr_bps_lint.vlt : Kinvara-BPS lint waivers with reasons
// -----------------------------------------------------------------------------

`verilator_config

// Size functions take the whole configuration and read some fields each
lint_off -rule UNUSEDSIGNAL -file "*kvr_bps_pkg.sv" -match "*'cfg'*"

// The register map, field widths and coefficient tables are complete lists
lint_off -rule UNUSEDPARAM -file "*kvr_bps_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*kvr_bps_trig_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*kvr_ram_pkg.sv"

// Assertions use the reset in disable iff, which is not a synchronous reset
lint_off -rule SYNCASYNCNET -file "*" -match "*'rst_ni'*"
