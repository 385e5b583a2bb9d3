// -----------------------------------------------------------------------------
// tb.vlt : Verilator waivers of the lane unit testbench and lint
// -----------------------------------------------------------------------------

`verilator_config

// The package holds the complete register map and the helpers of every unit
lint_off -rule UNUSEDPARAM -file "*kvr_frm_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*kvr_frm_pkg.sv" -match "*'overhead'*"

// Assertions use the reset in disable iff, which is not a synchronous reset
lint_off -rule SYNCASYNCNET -file "*" -match "*rst_ni'*"

// Size functions take the whole configuration and read some fields each
lint_off -rule UNUSEDSIGNAL -file "*kvr_frm_pkg.sv" -match "*'cfg'*"
