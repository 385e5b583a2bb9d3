# -----------------------------------------------------------------------------
# cnu.ys : check-node equivalence of a surviving mutant
# -----------------------------------------------------------------------------

# SYNTHESIS is left undefined so that every clock gate is its enable latch,
# which clk2fflogic then models exactly. KVR_USE_MACROS still selects the
# memories of the synthesis build, flop rows behind clock gates and register
# file macros as black boxes. The assertion blocks need --ignore-timing for
# their default clocking.

# =============================================================================
# Gold
# =============================================================================

read_liberty -lib liberty/fakeram*.lib liberty/fakeregfile*.lib
read_slang --no-synthesis-define --ignore-assertions --ignore-timing -D KVR_USE_MACROS -D KVR_ZMAX=16 -I gold/rtl gold/rtl/kvr_pkg.sv gold/rtl/kvr_ram_pkg.sv gold/rtl/kvr_icg.sv gold/rtl/kvr_ram_1r1w.sv gold/rtl/kvr_ram_1rw.sv gold/rtl/kvr_ram_macro.sv gold/rtl/kvr_ram_tiled.sv gold/rtl/kvr_ram_flops.sv gold/rtl/kvr_cnu_recode.sv gold/rtl/kvr_cnu_lanes.sv gold/rtl/kvr_cnu.sv kvr_eqv_cnu.sv --top kvr_eqv_cnu
prep -top kvr_eqv_cnu
flatten
memory_map
opt_clean
clk2fflogic
opt_clean
rename kvr_eqv_cnu gold
design -stash gold

# =============================================================================
# Gate
# =============================================================================

read_liberty -lib liberty/fakeram*.lib liberty/fakeregfile*.lib
read_slang --no-synthesis-define --ignore-assertions --ignore-timing -D KVR_USE_MACROS -D KVR_ZMAX=16 -I gate/rtl gate/rtl/kvr_pkg.sv gate/rtl/kvr_ram_pkg.sv gate/rtl/kvr_icg.sv gate/rtl/kvr_ram_1r1w.sv gate/rtl/kvr_ram_1rw.sv gate/rtl/kvr_ram_macro.sv gate/rtl/kvr_ram_tiled.sv gate/rtl/kvr_ram_flops.sv gate/rtl/kvr_cnu_recode.sv gate/rtl/kvr_cnu_lanes.sv gate/rtl/kvr_cnu.sv kvr_eqv_cnu.sv --top kvr_eqv_cnu
prep -top kvr_eqv_cnu
flatten
memory_map
opt_clean
clk2fflogic
opt_clean
rename kvr_eqv_cnu gate
design -stash gate

# =============================================================================
# Proof
# =============================================================================

read_liberty -lib liberty/fakeram*.lib liberty/fakeregfile*.lib
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make gold gate equiv
hierarchy -top equiv

# Pairing identical cells leaves one copy of each macro, fed by inputs that
# carry $equiv cells of their own, and a pair whose inputs differ stays
# unproven. The macros have no SAT model, so the outputs of a paired macro are
# free but shared by both sides.
equiv_struct -icells
equiv_simple -seq 2 -ignore-unknown-cells
equiv_induct -seq 2 -ignore-unknown-cells
equiv_status -assert
