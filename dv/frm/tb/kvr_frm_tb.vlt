// -----------------------------------------------------------------------------
// kvr_frm_tb.vlt : Verilator waivers of the FRM testbench build
// -----------------------------------------------------------------------------

`verilator_config

// A single build uses only part of the shared packages
lint_off -rule UNUSEDPARAM -file "*kvr_frm_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*kvr_frm_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*kvr_ram_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*kvr_tb_pkg.sv"
