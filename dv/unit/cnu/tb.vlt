// -----------------------------------------------------------------------------
// tb.vlt : Verilator waivers of the check-node unit testbench build
// -----------------------------------------------------------------------------

`verilator_config

// The packages serve every unit, and one unit uses few of their items
lint_off -rule UNUSEDPARAM -file "*/rtl/kvr_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*/rtl/kvr_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*/rtl/kvr_ram_pkg.sv"

// Assertions sample rst_ni on the clock while the unit resets on it
lint_off -rule SYNCASYNCNET -file "*/dv/unit/cnu/tb_kvr_cnu.sv"

// Loop and index variables of the testbench are plain ints
lint_off -rule UNUSEDSIGNAL -file "*/dv/unit/cnu/tb_kvr_cnu.sv"

// The weighting sweep checks the C2V magnitudes only
lint_off -rule UNUSEDSIGNAL -file "*/dv/unit/cnu/tb_kvr_cnu_weigh.sv"
