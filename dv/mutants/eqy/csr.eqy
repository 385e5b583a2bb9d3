# -----------------------------------------------------------------------------
# csr.eqy : register block equivalence of a surviving mutant
# -----------------------------------------------------------------------------

# The default build. The unit holds no memory, so both sides are plain logic.

[options]

[gold]
read_slang --no-synthesis-define --ignore-assertions --ignore-timing -I gold/rtl gold/rtl/kvr_bps_pkg.sv gold/rtl/kvr_bps_csr.sv --top kvr_bps_csr
prep -top kvr_bps_csr
flatten
memory_map
opt_clean

[gate]
read_slang --no-synthesis-define --ignore-assertions --ignore-timing -I gate/rtl gate/rtl/kvr_bps_pkg.sv gate/rtl/kvr_bps_csr.sv --top kvr_bps_csr
prep -top kvr_bps_csr
flatten
memory_map
opt_clean

[strategy sby]
use sby
depth 4
engine smtbmc bitwuzla
