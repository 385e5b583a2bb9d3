# -----------------------------------------------------------------------------
# pdn_top.tcl : power grid of a top with hard blocks
# -----------------------------------------------------------------------------

# =============================================================================
# Nets
# =============================================================================

add_global_connection -net {VDD} -inst_pattern {.*} -pin_pattern {^VDD$} -power
add_global_connection -net {VSS} -inst_pattern {.*} -pin_pattern {^VSS$} -ground
global_connect

set_voltage_domain -name {CORE} -power {VDD} -ground {VSS}

# =============================================================================
# Standard cell grid
# =============================================================================

define_pdn_grid -name {core} -voltage_domains {CORE} -pins {M7}

add_pdn_stripe -grid {core} -layer {M1} -width {0.018} -pitch {0.54} -offset {0} -followpins
add_pdn_stripe -grid {core} -layer {M2} -width {0.018} -pitch {0.54} -offset {0} -followpins
# The rows between two macros are 4 um wide, so the M5 pitch leaves a VDD
# and a VSS stripe over each of them
add_pdn_stripe -grid {core} -layer {M5} -width {0.12} -spacing {0.072} -pitch {2.976} \
  -offset {0.300}
add_pdn_stripe -grid {core} -layer {M6} -width {0.288} -spacing {0.096} -pitch {5.4} \
  -offset {0.513}
add_pdn_stripe -grid {core} -layer {M7} -width {0.288} -spacing {0.096} -pitch {10.8} \
  -offset {2.0}

add_pdn_connect -grid {core} -layers {M1 M2}
add_pdn_connect -grid {core} -layers {M2 M5}
add_pdn_connect -grid {core} -layers {M5 M6}
add_pdn_connect -grid {core} -layers {M6 M7}

# =============================================================================
# Hard blocks
# =============================================================================

# Each block brings its own grid up to M6, reached from the M7 stripes
define_pdn_grid -name {blocks} -voltage_domains {CORE} -macro -cells $::env(BLOCKS) \
  -halo {2.0 2.0 2.0 2.0}
add_pdn_connect -grid {blocks} -layers {M6 M7}

# =============================================================================
# Memory macros
# =============================================================================

define_pdn_grid -name {macro_vertical} -voltage_domains {CORE} -macro \
  -orient {R0 R180 MX MY} -halo {2.0 2.0 2.0 2.0} -default
add_pdn_connect -grid {macro_vertical} -layers {M4 M5}

define_pdn_grid -name {macro_horizontal} -voltage_domains {CORE} -macro \
  -orient {R90 R270 MXR90 MYR90} -halo {2.0 2.0 2.0 2.0} -default
add_pdn_connect -grid {macro_horizontal} -layers {M4 M5}
