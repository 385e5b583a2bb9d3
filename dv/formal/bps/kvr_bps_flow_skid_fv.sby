# -----------------------------------------------------------------------------
# kvr_bps_flow_skid_fv.sby : read data against a full skid register
# -----------------------------------------------------------------------------

# k-induction proves that kvr_bps_egress alone never has read data in flight
# while its skid register is full, for every beat and output ready and any
# beat that finds room in the FIFO. The build is the default one, at which the
# coverage is measured.
#
# The cover task reaches read data that the skid register catches and a full
# skid register.

[tasks]
prove
cover
bug

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 12
bug: mode bmc
bug: depth 12

[engines]
smtbmc yices

[script]
read_slang --no-synthesis-define --ignore-assertions --ignore-timing -I . \
  kvr_bps_pkg.sv kvr_ram_pkg.sv kvr_ram_1r1w.sv kvr_bps_egress.sv \
  kvr_bps_flow_skid_fv_core.sv --top kvr_bps_flow_skid_fv_core
bug: verilog_defines -DKVR_BPS_FV_ALONE
read_verilog -formal kvr_bps_flow_skid_fv_top.v
prep -top kvr_bps_flow_skid_fv_top

[files]
../../../rtl/kvr_bps_typedef.svh
../../../rtl/kvr_bps_pkg.sv
../../../rtl/kvr_ram_pkg.sv
../../../rtl/kvr_ram_1r1w.sv
../../../rtl/kvr_bps_egress.sv
kvr_bps_flow_skid_fv_core.sv
kvr_bps_flow_skid_fv_top.v
