# -----------------------------------------------------------------------------
# frm_config.mk : OpenROAD flow configuration for kvr_frm_top
# -----------------------------------------------------------------------------

KVR_SYN  := $(abspath $(dir $(DESIGN_CONFIG)))
KVR_ROOT := $(abspath $(KVR_SYN)/..)
KVR_RTL  := $(KVR_ROOT)/rtl

# =============================================================================
# Design
# =============================================================================

export DESIGN_NAME     = kvr_frm_top
export DESIGN_NICKNAME = kvr_frm_top

KVR_LIST_FILES := $(shell sed -e 's/\#.*//' -e '/^[[:space:]]*[+-]/d' $(KVR_RTL)/kvr_frm_top.f)

export VERILOG_FILES   = $(addprefix $(KVR_RTL)/,$(KVR_LIST_FILES))
export VERILOG_DEFINES = -D KVR_USE_MACROS

KVR_MACROS := fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64

# =============================================================================
# Floorplan
# =============================================================================

export CORE_UTILIZATION ?= 45

include $(KVR_SYN)/flow.mk
