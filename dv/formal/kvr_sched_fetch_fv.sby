# -----------------------------------------------------------------------------
# kvr_sched_fetch_fv.sby : prefetch queue output obeys the edge stream rules
# -----------------------------------------------------------------------------

# k-induction of length 2 proves that the prefetch queue presents the edge
# stream that the scoreboard proof of kvr_sched_fv.sby assumes, for any table
# contents and host traffic. Entries appear only between start and flush, carry
# the position, layer and iteration that their place in the stream gives, end
# a layer at the largest degree and stop after the final iteration, and the
# head stays until it is taken. The column rule of that stream is a profile
# rule and is not proved here.
#
# The cover task reaches the second iteration at the head (cycle 6), a full
# queue (cycle 8) and a layer of the largest degree taken (cycle 8).

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 16

[engines]
smtbmc yices

[script]
read_slang --no-synthesis-define --ignore-assertions --ignore-timing -I . \
  kvr_pkg.sv kvr_ram_pkg.sv kvr_ram_1rw.sv kvr_sched_fetch.sv \
  kvr_sched_fetch_fv_core.sv --top kvr_sched_fetch_fv_core
read_verilog -formal kvr_sched_fetch_fv_top.v
prep -top kvr_sched_fetch_fv_top

[files]
../../rtl/kvr_typedef.svh
../../rtl/kvr_pkg.sv
../../rtl/kvr_ram_pkg.sv
../../rtl/kvr_ram_1rw.sv
../../rtl/kvr_sched_fetch.sv
kvr_sched_fetch_fv_core.sv
kvr_sched_fetch_fv_top.v
