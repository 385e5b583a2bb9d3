# -----------------------------------------------------------------------------
# kvr_bps_flow_fv.sby : symbol flow, FIFO bound, credits and input wait
# -----------------------------------------------------------------------------

# Tasks p1 to p4 prove one property each by k-induction of 12 cycles, with all
# helper invariants, at B 16, G 8 and N_max 3, where C is 2 and the input bound
# 3 cycles. Tasks c4_p1 to c4_p4 prove the same at B 32, G 8 and N_max 3, where
# C is 4 and the bound 7 cycles. The bug tasks check one property alone for 48
# cycles and are run by kvr_bps_flow_bugs.sh on a copy of the RTL that carries
# a deliberate test bug.
#
# The track unit's copy of the window estimate and the derotator's products are
# cut points. Each is driven by a free value in every cycle, which only adds
# behaviours, and no property reads them.
#
# The cover tasks reach the watched beat at the output, a watched beat written
# behind two others, a credit count of 0, an input beat waiting 2C - 2 cycles
# and read data caught by the skid register.

[tasks]
p1 prove c2 order
p2 prove c2 room
p3 prove c2 credit
p4 prove c2 accept
cover reach c2
c4_p1 prove c4 order
c4_p2 prove c4 room
c4_p3 prove c4 credit
c4_p4 prove c4 accept
c4_cover reach c4
bug_p1 bug c2 order
bug_p2 bug c2 room
bug_p3 bug c2 credit
bug_p4 bug c2 accept
c4_bug_p1 bug c4 order
c4_bug_p2 bug c4 room
c4_bug_p3 bug c4 credit
c4_bug_p4 bug c4 accept

[options]
prove: mode prove
prove: depth 12
reach: mode cover
cover: depth 40
c4_cover: depth 56
bug: mode bmc
bug: depth 48

[engines]
smtbmc yices

[script]
# Each task keeps the read_slang line of its own build, C = 2 or C = 4
c2: read_slang -D KVR_BPS_PHASES=16 -D KVR_BPS_FV_ACCEPT_BOUND=3 \
c4: read_slang -D KVR_BPS_PHASES=32 -D KVR_BPS_FV_ACCEPT_BOUND=7 \
  -D KVR_BPS_PER_CYCLE=8 -D KVR_BPS_HALF_WINDOW=3 \
  --no-synthesis-define --ignore-assertions --ignore-timing -I . \
  kvr_bps_pkg.sv kvr_bps_trig_pkg.sv kvr_ram_pkg.sv kvr_bps_csr.sv \
  kvr_bps_ingest.sv kvr_bps_metric.sv kvr_bps_metric_pol.sv kvr_bps_window.sv \
  kvr_bps_track.sv kvr_bps_derot.sv kvr_bps_egress.sv kvr_icg.sv \
  kvr_ram_1r1w.sv kvr_bps_top.sv kvr_bps_flow_fv_core.sv \
  --top kvr_bps_flow_fv_core
cutpoint kvr_bps_flow_fv_core/w:u_top.u_track.test kvr_bps_flow_fv_core/w:u_top.u_derot.sum_q
bug: verilog_defines -DKVR_BPS_FV_ALONE
order: verilog_defines -DKVR_BPS_FV_P1
room: verilog_defines -DKVR_BPS_FV_P2
credit: verilog_defines -DKVR_BPS_FV_P3
accept: verilog_defines -DKVR_BPS_FV_P4
read_verilog -formal kvr_bps_flow_fv_top.v
prep -top kvr_bps_flow_fv_top

[files]
../../../rtl/kvr_bps_typedef.svh
../../../rtl/kvr_bps_pkg.sv
../../../rtl/kvr_bps_trig_pkg.sv
../../../rtl/kvr_ram_pkg.sv
../../../rtl/kvr_bps_csr.sv
../../../rtl/kvr_bps_ingest.sv
../../../rtl/kvr_bps_metric.sv
../../../rtl/kvr_bps_metric_pol.sv
../../../rtl/kvr_bps_window.sv
../../../rtl/kvr_bps_track.sv
../../../rtl/kvr_bps_derot.sv
../../../rtl/kvr_bps_egress.sv
../../../rtl/kvr_icg.sv
../../../rtl/kvr_ram_1r1w.sv
../../../rtl/kvr_bps_top.sv
kvr_bps_flow_fv_core.sv
kvr_bps_flow_fv_top.v
