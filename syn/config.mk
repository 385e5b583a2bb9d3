# -----------------------------------------------------------------------------
# config.mk : OpenROAD flow configuration for kvr_top
# -----------------------------------------------------------------------------

KVR_SYN  := $(abspath $(dir $(DESIGN_CONFIG)))
KVR_ROOT := $(abspath $(KVR_SYN)/..)
KVR_RTL  := $(KVR_ROOT)/rtl

# ZMax 128 for synthesis, 32 for layout
export ZMAX ?= 128

# =============================================================================
# Design
# =============================================================================

export DESIGN_NAME     = kvr_top
export DESIGN_NICKNAME = kvr_top_z$(ZMAX)

# Sources of the file list, plus the macro tiling that only synthesis uses
KVR_LIST_FILES := $(shell sed -e 's/\#.*//' -e '/^[[:space:]]*[+-]/d' $(KVR_RTL)/kvr_top.f)
KVR_RAM_FILES  := kvr_ram_pkg.sv kvr_ram_macro.sv kvr_ram_tiled.sv kvr_ram_flops.sv

# Hard blocks of the layout (KVR_BLOCKS from the Makefile), each laid out
# first from the config.mk in a folder of its name. Their sources stay out of
# the top, so synthesis takes the block's library cell for the instance and
# drops the type parameters that kvr_top passes, which a black box of the
# RTL module cannot have.
KVR_FILES_kvr_cnu := kvr_cnu.sv kvr_cnu_lanes.sv kvr_cnu_recode.sv
KVR_BLOCK_FILES   := $(foreach b,$(KVR_BLOCKS),$(KVR_FILES_$(b)))

ifneq ($(KVR_BLOCKS),)
export BLOCKS = $(KVR_BLOCKS)
endif

export VERILOG_FILES   = $(addprefix $(KVR_RTL)/,$(filter-out $(KVR_BLOCK_FILES), \
                           $(sort $(KVR_LIST_FILES) $(KVR_RAM_FILES))))
export VERILOG_DEFINES = -D KVR_ZMAX=$(ZMAX) -D KVR_USE_MACROS

KVR_MACROS := fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64 \
              fakeram7_64x25 fakeram_512x8 fakeram7_2048x39

# =============================================================================
# Floorplan
# =============================================================================

# The kvr_cnu block counts as used area. The register-file macros have every
# pin on one edge, so a 4 um halo leaves 8 um channels between them, with
# rows for the clock and hold buffers beside the pins, as in the block.
export CORE_UTILIZATION ?= 50
export MACRO_PLACE_HALO  = 4 4

# Hold repair cap (repair.tcl)
export PRE_CTS_TCL          = $(KVR_SYN)/repair.tcl
export PRE_GLOBAL_ROUTE_TCL = $(KVR_SYN)/repair.tcl

include $(KVR_SYN)/flow.mk
