# -----------------------------------------------------------------------------
# window.eqy : window argmin equivalence of a surviving mutant
# -----------------------------------------------------------------------------

# Build with B = 16 and N = 3, which keeps G = 8 and so the argmin tree of the
# default build. SYNTHESIS stays undefined for the behavioural history RAM and
# the latch model of the ring clock gate.

[options]

# Leave the tail candidates unmatched. The extra pass of the mutant writes an
# entry that no later level reads, so only the registers after it must agree.
[match *]
gold-nomatch u_window.tail_cands*
gate-nomatch u_window.tail_cands*

[gold]
read_slang --no-synthesis-define --ignore-assertions --ignore-timing -D KVR_BPS_PHASES=16 -D KVR_BPS_HALF_WINDOW=3 -I gold/rtl gold/rtl/kvr_bps_pkg.sv gold/rtl/kvr_icg.sv gold/rtl/kvr_ram_1r1w.sv gold/rtl/kvr_bps_window.sv kvr_eqv_bps_window.sv --top kvr_eqv_bps_window
prep -top kvr_eqv_bps_window
flatten
memory_map
opt_clean

[gate]
read_slang --no-synthesis-define --ignore-assertions --ignore-timing -D KVR_BPS_PHASES=16 -D KVR_BPS_HALF_WINDOW=3 -I gate/rtl gate/rtl/kvr_bps_pkg.sv gate/rtl/kvr_icg.sv gate/rtl/kvr_ram_1r1w.sv gate/rtl/kvr_bps_window.sv kvr_eqv_bps_window.sv --top kvr_eqv_bps_window
prep -top kvr_eqv_bps_window
flatten
memory_map
opt_clean

[strategy sby]
use sby
depth 4
engine smtbmc bitwuzla
