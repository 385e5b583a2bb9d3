# -----------------------------------------------------------------------------
# lanes.eqy : lane datapath equivalence of surviving mutants
# -----------------------------------------------------------------------------

[options]

[gold]
read_slang -D KVR_ZMAX=16 -I gold/rtl gold/rtl/kvr_pkg.sv gold/rtl/kvr_cnu_lanes.sv --top kvr_cnu_lanes
prep -top kvr_cnu_lanes
flatten

[gate]
read_slang -D KVR_ZMAX=16 -I gate/rtl gate/rtl/kvr_pkg.sv gate/rtl/kvr_cnu_lanes.sv --top kvr_cnu_lanes
prep -top kvr_cnu_lanes
flatten

[strategy sby]
use sby
depth 4
engine smtbmc bitwuzla
