// -----------------------------------------------------------------------------
// tb.vlt : Verilator waivers of the sequencer testbench build
// -----------------------------------------------------------------------------

`verilator_config

// The packages serve every unit, and one unit uses few of their items
lint_off -rule UNUSEDPARAM -file "*/rtl/kvr_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*/rtl/kvr_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*/rtl/kvr_ram_pkg.sv"

// Assertions sample rst_ni on the clock while the unit resets on it
lint_off -rule SYNCASYNCNET -file "*/dv/unit/sched/tb_kvr_sched.sv"

// Testbench models use plain ints and mixed widths throughout
lint_off -rule UNUSEDSIGNAL -file "*/dv/unit/sched/tb_kvr_sched.sv"
lint_off -rule WIDTHEXPAND -file "*/dv/unit/sched/tb_kvr_sched.sv"
lint_off -rule WIDTHTRUNC -file "*/dv/unit/sched/tb_kvr_sched.sv"
lint_off -rule BLKSEQ -file "*/dv/unit/sched/tb_kvr_sched.sv"
lint_off -rule MULTIDRIVEN -file "*/dv/unit/sched/tb_kvr_sched.sv"

// Testbench state starts from declaration values before the clock runs
lint_off -rule PROCASSINIT -file "*/dv/unit/sched/tb_kvr_sched.sv"
