// -----------------------------------------------------------------------------
// kvr_lint.vlt : Verilator lint waivers with reasons
// -----------------------------------------------------------------------------

`verilator_config

// Width functions take the whole configuration and read one field each
lint_off -rule UNUSEDSIGNAL -file "*kvr_pkg.sv" -match "*'cfg'*"

// The register map and macro tables are complete lists, not all used by every build
lint_off -rule UNUSEDPARAM -file "*kvr_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*kvr_ram_pkg.sv"

// Assertions use the reset in disable iff, which is not a synchronous reset
lint_off -rule SYNCASYNCNET -file "*" -match "*'rst_ni'*"

// Each generate branch drives its own element of the column register
lint_off -rule MULTIDRIVEN -file "*kvr_ingest.sv" -match "*column_q*"
