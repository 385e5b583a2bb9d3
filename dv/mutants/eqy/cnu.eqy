# -----------------------------------------------------------------------------
# cnu.eqy : check-node equivalence of a surviving mutant
# -----------------------------------------------------------------------------

[options]

[gold]
read_liberty -lib liberty/*.lib
read_slang -D KVR_ZMAX=16 -I gold/rtl gold/rtl/kvr_pkg.sv gold/rtl/kvr_ram_pkg.sv gold/rtl/kvr_icg.sv gold/rtl/kvr_ram_1r1w.sv gold/rtl/kvr_ram_1rw.sv gold/rtl/kvr_ram_macro.sv gold/rtl/kvr_ram_tiled.sv gold/rtl/kvr_ram_flops.sv gold/rtl/kvr_cnu_recode.sv gold/rtl/kvr_cnu_lanes.sv gold/rtl/kvr_cnu.sv kvr_eqv_cnu.sv --top kvr_eqv_cnu
prep -top kvr_eqv_cnu
flatten

[gate]
read_liberty -lib liberty/*.lib
read_slang -D KVR_ZMAX=16 -I gate/rtl gate/rtl/kvr_pkg.sv gate/rtl/kvr_ram_pkg.sv gate/rtl/kvr_icg.sv gate/rtl/kvr_ram_1r1w.sv gate/rtl/kvr_ram_1rw.sv gate/rtl/kvr_ram_macro.sv gate/rtl/kvr_ram_tiled.sv gate/rtl/kvr_ram_flops.sv gate/rtl/kvr_cnu_recode.sv gate/rtl/kvr_cnu_lanes.sv gate/rtl/kvr_cnu.sv kvr_eqv_cnu.sv --top kvr_eqv_cnu
prep -top kvr_eqv_cnu
flatten

[strategy sby]
use sby
depth 4
engine smtbmc bitwuzla
