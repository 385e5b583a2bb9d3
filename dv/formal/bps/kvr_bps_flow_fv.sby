# -----------------------------------------------------------------------------
# kvr_bps_flow_fv.sby : symbol flow, FIFO bound, credits and input wait
# -----------------------------------------------------------------------------

# Tasks p1 to p4 prove one property each by k-induction of 12 cycles, with all
# helper invariants, at B 16, G 8 and N_max 3. The bug tasks check one property
# alone for 32 cycles and are run by kvr_bps_flow_bugs.sh on a copy of the RTL
# that carries a deliberate test bug.
#
# The track unit's copy of the window estimate and the derotator's products are
# cut points. Each is driven by a free value in every cycle, which only adds
# behaviours, and no property reads them.
#
# The cover task reaches the watched beat at the output, a watched beat written
# behind two others, a credit count of 0 and an input beat waiting 2 cycles.

[tasks]
p1 prove
p2 prove
p3 prove
p4 prove
cover
bug_p1 bug
bug_p2 bug
bug_p3 bug
bug_p4 bug

[options]
prove: mode prove
prove: depth 12
cover: mode cover
cover: depth 40
bug: mode bmc
bug: depth 32

[engines]
smtbmc yices

[script]
read_slang --no-synthesis-define --ignore-assertions --ignore-timing -I . \
  -D KVR_BPS_PHASES=16 -D KVR_BPS_PER_CYCLE=8 -D KVR_BPS_HALF_WINDOW=3 \
  -D KVR_BPS_FV_ACCEPT_BOUND=3 \
  kvr_bps_pkg.sv kvr_bps_trig_pkg.sv kvr_ram_pkg.sv kvr_bps_csr.sv \
  kvr_bps_ingest.sv kvr_bps_metric.sv kvr_bps_metric_pol.sv kvr_bps_window.sv \
  kvr_bps_track.sv kvr_bps_derot.sv kvr_bps_egress.sv kvr_icg.sv \
  kvr_ram_1r1w.sv kvr_bps_top.sv kvr_bps_flow_fv_core.sv \
  --top kvr_bps_flow_fv_core
cutpoint kvr_bps_flow_fv_core/w:u_top.u_track.test kvr_bps_flow_fv_core/w:u_top.u_derot.sum_q
p1: read_verilog -formal -D KVR_BPS_FV_P1 kvr_bps_flow_fv_top.v
p2: read_verilog -formal -D KVR_BPS_FV_P2 kvr_bps_flow_fv_top.v
p3: read_verilog -formal -D KVR_BPS_FV_P3 kvr_bps_flow_fv_top.v
p4: read_verilog -formal -D KVR_BPS_FV_P4 kvr_bps_flow_fv_top.v
cover: read_verilog -formal kvr_bps_flow_fv_top.v
bug_p1: read_verilog -formal -D KVR_BPS_FV_P1 -D KVR_BPS_FV_ALONE kvr_bps_flow_fv_top.v
bug_p2: read_verilog -formal -D KVR_BPS_FV_P2 -D KVR_BPS_FV_ALONE kvr_bps_flow_fv_top.v
bug_p3: read_verilog -formal -D KVR_BPS_FV_P3 -D KVR_BPS_FV_ALONE kvr_bps_flow_fv_top.v
bug_p4: read_verilog -formal -D KVR_BPS_FV_P4 -D KVR_BPS_FV_ALONE kvr_bps_flow_fv_top.v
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
