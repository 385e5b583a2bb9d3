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

export VERILOG_FILES   = $(addprefix $(KVR_RTL)/,$(sort $(KVR_LIST_FILES) $(KVR_RAM_FILES)))
export VERILOG_DEFINES = -D KVR_ZMAX=$(ZMAX) -D KVR_USE_MACROS

KVR_MACROS := fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64 \
              fakeram7_64x25 fakeram_512x8 fakeram7_2048x39

include $(KVR_SYN)/flow.mk
