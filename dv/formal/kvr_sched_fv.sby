# -----------------------------------------------------------------------------
# kvr_sched_fv.sby : no decode read of a column with a pending write
# -----------------------------------------------------------------------------

# k-induction of two clock cycles proves the read and write-back properties
# for every state of the decode and after its end. The harness invariants tie
# every pending bit to exactly one write in flight of its owner slot, and the
# layer order, the read register and the write-order check to the slot states.
# Without them abc pdr did not converge within five minutes.
#
# No write-back follows the end of the decode because the write path is empty
# when the verdict that ends it arrives. A second group of invariants carries
# the iteration of every write step to its flip report, keeps the iterations
# in order along the write path, the layer order and the stream, matches the
# flip queue of kvr_sched_verdict to the write path, and allows a flip done bit
# only for an iteration whose last flip report has arrived. With early
# termination no layer writes ahead of the verdict of the iteration before it.
#
# The column owner and rotation registers of kvr_sched_issue sit behind clock
# gates, which are proved as written. Multiclock mode turns the enable latch of
# kvr_icg and every flop into logic of the solver step, and the harness toggles
# the clock at every step, so the depths below count half cycles.
#
# The cover task reaches a slot handed to a new layer after its last write-back
# (cycle 15), a read right behind its column's write-back (cycle 14), an
# early-termination discard with open reads (cycle 17), all three slots in
# flight while a layer writes (cycle 11), a read released by the write-back of
# its column in the same cycle (cycle 13), two layers in the write pipeline
# (cycle 13), a permuted write step (cycle 11) and a first read still waiting
# when the decode ends (cycle 17).

[tasks]
prove
cover

[options]
multiclock on
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 44

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang --no-synthesis-define --ignore-assertions --ignore-timing -I . \
  kvr_pkg.sv kvr_ram_pkg.sv kvr_ram_1r1w.sv kvr_icg.sv \
  kvr_sched_issue.sv kvr_sched_wback.sv kvr_sched_verdict.sv \
  kvr_sched_fv_core.sv --top kvr_sched_fv_core
read_verilog -formal kvr_sched_fv_top.v
prep -top kvr_sched_fv_top

[files]
../../rtl/kvr_typedef.svh
../../rtl/kvr_pkg.sv
../../rtl/kvr_ram_pkg.sv
../../rtl/kvr_ram_1r1w.sv
../../rtl/kvr_icg.sv
../../rtl/kvr_sched_issue.sv
../../rtl/kvr_sched_wback.sv
../../rtl/kvr_sched_verdict.sv
kvr_sched_fv_cfg.svh
kvr_sched_fv_core.sv
kvr_sched_fv_top.v
