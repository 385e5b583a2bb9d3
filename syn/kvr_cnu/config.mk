# -----------------------------------------------------------------------------
# config.mk : OpenROAD flow configuration of the kvr_cnu hard block
# -----------------------------------------------------------------------------

KVR_SYN   := $(abspath $(dir $(DESIGN_CONFIG))/..)
KVR_ROOT  := $(abspath $(KVR_SYN)/..)
KVR_RTL   := $(KVR_ROOT)/rtl
KVR_BLOCK := $(KVR_SYN)/kvr_cnu

export ZMAX ?= 128

# =============================================================================
# Design
# =============================================================================

# The flow finds the block's results under the top's nickname
export DESIGN_NAME     = kvr_cnu
export DESIGN_NICKNAME = kvr_top_z$(ZMAX)_kvr_cnu

KVR_LIST_FILES := $(shell sed -e 's/\#.*//' -e '/^[[:space:]]*[+-]/d' $(KVR_RTL)/kvr_top.f)
KVR_RAM_FILES  := kvr_ram_pkg.sv kvr_ram_macro.sv kvr_ram_tiled.sv kvr_ram_flops.sv

# The RTL goes to library rtl, so the name kvr_cnu finds the configuration of
# kvr_cnu_block.sv, which sets the type parameters of kvr_top
export VERILOG_FILES    = $(addprefix $(KVR_RTL)/,$(sort $(KVR_LIST_FILES) $(KVR_RAM_FILES))) \
                          $(KVR_BLOCK)/kvr_cnu_block.sv
export VERILOG_DEFINES  = -D KVR_ZMAX=$(ZMAX) -D KVR_USE_MACROS
export SYNTH_SLANG_ARGS = --libmap $(KVR_BLOCK)/kvr_cnu.map

KVR_MACROS := fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64 \
              fakeram7_64x25 fakeram_512x8 fakeram7_2048x39

# =============================================================================
# Floorplan
# =============================================================================

# The register-file macros have every pin on one edge, and the placer sets
# them side by side along the block's edges. A 4 um halo leaves 8 um channels
# for the pins and room beside them for the clock and hold buffers, which the
# lower utilization pays for.
export CORE_UTILIZATION ?= 40
export MACRO_PLACE_HALO  = 4 4

# Clock pin away from the macros (pins.tcl)
export PRE_IO_PLACEMENT_TCL = $(KVR_BLOCK)/pins.tcl

# The clock tree options stay at the flow's defaults. Smaller sink clusters,
# a shorter buffer distance, a smaller root buffer, macro clustering and
# -no_insertion_delay each spread the flops over 186 ps or more at WC, against
# 127 ps with the clock pin moved, and -delay_buffer_derate and
# -balance_levels changed nothing in this OpenROAD.

# Clock pin of an ungated flop, whose insertion delay after clock tree
# synthesis lies near the mean of the block's sinks at both corners
# (make -C syn pnr-clock CLOCK_BLOCK=kvr_cnu)
export KVR_PORT_REFERENCE = chk_group_q[0]$$_DFF_P_/CLK

# =============================================================================
# Power and routing
# =============================================================================

# The macros block M1 to M4, so the signals of the block route on M2 to M6,
# which gives a horizontal layer over the macro columns. The block's grid
# ends on M6, and the top reaches it from M7 stripes.
export PDN_TCL           = $(KVR_SYN)/pdn_block.tcl
export MIN_ROUTING_LAYER = M2
export MAX_ROUTING_LAYER = M6

include $(KVR_SYN)/flow.mk
