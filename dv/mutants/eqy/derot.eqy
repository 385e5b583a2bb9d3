# -----------------------------------------------------------------------------
# derot.eqy : derotation saturation equivalence of a surviving mutant
# -----------------------------------------------------------------------------

# Build with B = 16 and N = 3. The saturation depends on the sample width
# only, which keeps its default of 8 bits. SYNTHESIS stays undefined for the
# behavioural symbol store.

[options]

[gold]
read_slang --no-synthesis-define --ignore-assertions --ignore-timing -D KVR_BPS_PHASES=16 -D KVR_BPS_HALF_WINDOW=3 -I gold/rtl gold/rtl/kvr_bps_pkg.sv gold/rtl/kvr_bps_trig_pkg.sv gold/rtl/kvr_ram_1r1w.sv gold/rtl/kvr_bps_derot.sv kvr_eqv_bps_derot.sv --top kvr_eqv_bps_derot
prep -top kvr_eqv_bps_derot
flatten
memory_map
opt_clean

[gate]
read_slang --no-synthesis-define --ignore-assertions --ignore-timing -D KVR_BPS_PHASES=16 -D KVR_BPS_HALF_WINDOW=3 -I gate/rtl gate/rtl/kvr_bps_pkg.sv gate/rtl/kvr_bps_trig_pkg.sv gate/rtl/kvr_ram_1r1w.sv gate/rtl/kvr_bps_derot.sv kvr_eqv_bps_derot.sv --top kvr_eqv_bps_derot
prep -top kvr_eqv_bps_derot
flatten
memory_map
opt_clean

[strategy sby]
use sby
depth 4
engine smtbmc bitwuzla
