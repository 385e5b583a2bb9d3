# -----------------------------------------------------------------------------
# kvr_sched_fetch_fv.sby : prefetch queue output obeys the edge stream rules
# -----------------------------------------------------------------------------

# k-induction of two clock cycles proves that the prefetch queue presents the
# edge stream that the scoreboard proof of kvr_sched_fv.sby assumes, for any
# table contents and host traffic. Entries appear only between start and flush,
# carry the position, layer and iteration that their place in the stream gives,
# end a layer at the largest degree and stop after the final iteration, and the
# head stays until it is taken. The column rule of that stream is a profile
# rule and is not proved here.
#
# The held frame fields (base, cap, cols, z, layers) are assumed to take their
# new value in the cycle after start and to keep it until the cycle after the
# next start, as copy_frame_q of kvr_sched provides them. kvr_sched checks this
# with assert_fetch_frame_held. The cap is assumed between 1 and MaxIter, which
# kvr_csr enforces on submission.
#
# The clock gates of the range end and the queue entries are proved as written.
# Multiclock mode turns the enable latch of kvr_icg and every flop into logic
# of the solver step, and the harness toggles the clock at every step, so the
# depths below count half cycles.
#
# The cover task reaches the second iteration at the head (cycle 6), a full
# queue (cycle 8) and a layer of the largest degree taken (cycle 8).

[tasks]
prove
cover

[options]
multiclock on
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 32

[engines]
smtbmc yices

[script]
read_slang --no-synthesis-define --ignore-assertions --ignore-timing -I . \
  kvr_pkg.sv kvr_ram_pkg.sv kvr_ram_1rw.sv kvr_icg.sv kvr_sched_fetch.sv \
  kvr_sched_fetch_fv_core.sv --top kvr_sched_fetch_fv_core
read_verilog -formal kvr_sched_fetch_fv_top.v
prep -top kvr_sched_fetch_fv_top

[files]
../../rtl/kvr_typedef.svh
../../rtl/kvr_pkg.sv
../../rtl/kvr_ram_pkg.sv
../../rtl/kvr_ram_1rw.sv
../../rtl/kvr_icg.sv
../../rtl/kvr_sched_fetch.sv
kvr_sched_fv_cfg.svh
kvr_sched_fetch_fv_core.sv
kvr_sched_fetch_fv_top.v
