# -----------------------------------------------------------------------------
# kvr_sched_link_fv.sby : kvr_sched side of the prefetch queue handshake
# -----------------------------------------------------------------------------

# k-induction of two clock cycles proves, for any inputs of kvr_sched, the
# rules on which the other two proofs meet. An entry is popped only while the
# prefetch queue presents one, and no two of pop, start and flush fall in one
# cycle. The stream proof of kvr_sched_fetch_fv.sby assumes these rules.
#
# Multiclock mode turns the enable latch of kvr_icg and every flop into logic
# of the solver step, and the harness toggles the clock at every step, so the
# depths below count half cycles.
#
# The cover task reaches a pop and a pop that ends an iteration (cycle 7), a
# flush (cycle 9) and a start while the previous result waits for its final
# pass (cycle 10).

[tasks]
prove
cover

[options]
multiclock on
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 40

[engines]
smtbmc yices

[script]
read_slang --no-synthesis-define --ignore-assertions --ignore-timing -I . \
  kvr_pkg.sv kvr_ram_pkg.sv kvr_ram_1rw.sv kvr_ram_1r1w.sv kvr_icg.sv \
  kvr_sched_fetch.sv kvr_sched_issue.sv kvr_sched_wback.sv \
  kvr_sched_verdict.sv kvr_sched.sv kvr_sched_link_fv_core.sv \
  --top kvr_sched_link_fv_core
read_verilog -formal kvr_sched_link_fv_top.v
prep -top kvr_sched_link_fv_top

[files]
../../rtl/kvr_typedef.svh
../../rtl/kvr_pkg.sv
../../rtl/kvr_ram_pkg.sv
../../rtl/kvr_ram_1rw.sv
../../rtl/kvr_ram_1r1w.sv
../../rtl/kvr_icg.sv
../../rtl/kvr_sched_fetch.sv
../../rtl/kvr_sched_issue.sv
../../rtl/kvr_sched_wback.sv
../../rtl/kvr_sched_verdict.sv
../../rtl/kvr_sched.sv
kvr_sched_fv_cfg.svh
kvr_sched_link_fv_core.sv
kvr_sched_link_fv_top.v
