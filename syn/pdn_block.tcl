# -----------------------------------------------------------------------------
# pdn_block.tcl : power grid of a hard block, pins on M5
# -----------------------------------------------------------------------------

# M5 is the top layer of a hard block, so M6 stays free for the grid of the
# top, which connects to the M5 stripes from above.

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

define_pdn_grid -name {core} -voltage_domains {CORE} -pins {M5}

add_pdn_ring   -grid {core} -layers {M5 M4} -widths {0.12 0.12} -spacings {0.072} \
  -core_offset {0.084}
add_pdn_stripe -grid {core} -layer {M1} -width {0.018} -pitch {0.54} -offset {0} -followpins
add_pdn_stripe -grid {core} -layer {M2} -width {0.018} -pitch {0.54} -offset {0} -followpins
add_pdn_stripe -grid {core} -layer {M5} -width {0.12} -spacing {0.072} -pitch {2.976} \
  -offset {1.5} -extend_to_core_ring

add_pdn_connect -grid {core} -layers {M1 M2}
add_pdn_connect -grid {core} -layers {M2 M5}
add_pdn_connect -grid {core} -layers {M4 M5}

# =============================================================================
# Memory macros
# =============================================================================

define_pdn_grid -name {macro_vertical} -voltage_domains {CORE} -macro \
  -orient {R0 R180 MX MY} -halo {2.0 2.0 2.0 2.0} -default
add_pdn_connect -grid {macro_vertical} -layers {M4 M5}

define_pdn_grid -name {macro_horizontal} -voltage_domains {CORE} -macro \
  -orient {R90 R270 MXR90 MYR90} -halo {2.0 2.0 2.0 2.0} -default
add_pdn_connect -grid {macro_horizontal} -layers {M4 M5}
