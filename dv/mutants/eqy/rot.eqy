# -----------------------------------------------------------------------------
# rot.eqy : rotator equivalence of a surviving mutant
# -----------------------------------------------------------------------------

[options]

[gold]
read_slang -D KVR_ZMAX=16 -I gold/rtl gold/rtl/kvr_pkg.sv gold/rtl/kvr_rot.sv kvr_eqv_rot.sv --top kvr_eqv_rot
prep -top kvr_eqv_rot
flatten

[gate]
read_slang -D KVR_ZMAX=16 -I gate/rtl gate/rtl/kvr_pkg.sv gate/rtl/kvr_rot.sv kvr_eqv_rot.sv --top kvr_eqv_rot
prep -top kvr_eqv_rot
flatten

[strategy sby]
use sby
depth 4
engine smtbmc bitwuzla
