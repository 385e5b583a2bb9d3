// -----------------------------------------------------------------------------
// kvr_frm_lint.vlt : Kinvara-FRM lint waivers with reasons
// -----------------------------------------------------------------------------

`verilator_config

// Size functions take the whole configuration and read some fields each
lint_off -rule UNUSEDSIGNAL -file "*kvr_frm_pkg.sv" -match "*'cfg'*"

// The register map, formats and field widths are complete lists
lint_off -rule UNUSEDPARAM -file "*kvr_frm_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*kvr_ram_pkg.sv"

// Assertions use the reset in disable iff, which is not a synchronous reset
lint_off -rule SYNCASYNCNET -file "*" -match "*'rst_ni'*"

// The CRC covers overhead bits 63 to 8, so its own byte is not read
lint_off -rule UNUSEDSIGNAL -file "*kvr_frm_pkg.sv" -match "*'overhead'*"
