# -----------------------------------------------------------------------------
# kvr_sched_fv.sby : no decode read of a column with a pending write
# -----------------------------------------------------------------------------

# Bounded proof of 22 cycles from reset. Neither abc pdr nor k-induction
# converges on this harness, so the depth is the stated bound. Depth 24 also
# passes but takes about seven minutes. The cover task shows that the bound
# reaches a slot handed to a new layer after its last write-back (cycle 15),
# a read right behind its column's write-back (cycle 14) and an
# early-termination discard with open reads (cycle 17).

[tasks]
bmc
cover

[options]
bmc: mode bmc
cover: mode cover
depth 22

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang --no-synthesis-define --ignore-assertions --ignore-timing -I . \
  kvr_pkg.sv kvr_ram_pkg.sv kvr_ram_1r1w.sv \
  kvr_sched_issue.sv kvr_sched_wback.sv kvr_sched_verdict.sv \
  kvr_sched_fv_core.sv --top kvr_sched_fv_core
read_verilog -formal kvr_sched_fv_top.v
prep -top kvr_sched_fv_top

[files]
../../rtl/kvr_typedef.svh
../../rtl/kvr_pkg.sv
../../rtl/kvr_ram_pkg.sv
../../rtl/kvr_ram_1r1w.sv
../../rtl/kvr_sched_issue.sv
../../rtl/kvr_sched_wback.sv
../../rtl/kvr_sched_verdict.sv
kvr_sched_fv_core.sv
kvr_sched_fv_top.v
