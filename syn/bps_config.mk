# -----------------------------------------------------------------------------
# bps_config.mk : OpenROAD flow configuration for kvr_bps_top on ASAP7
# -----------------------------------------------------------------------------

KVR_SYN  := $(abspath $(dir $(DESIGN_CONFIG)))
KVR_ROOT := $(abspath $(KVR_SYN)/..)
KVR_RTL  := $(KVR_ROOT)/rtl

# =============================================================================
# Design
# =============================================================================

export PLATFORM        = asap7
export DESIGN_NAME     = kvr_bps_top
export DESIGN_NICKNAME = kvr_bps_top

KVR_LIST_FILES := $(shell sed -e 's/\#.*//' -e '/^[[:space:]]*[+-]/d' $(KVR_RTL)/kvr_bps_top.f)

export VERILOG_FILES        = $(addprefix $(KVR_RTL)/,$(KVR_LIST_FILES))
export VERILOG_INCLUDE_DIRS = $(KVR_RTL)
export VERILOG_DEFINES      = -D KVR_USE_MACROS
export SDC_FILE             = $(KVR_SYN)/constraint.sdc

# =============================================================================
# Memory macros
# =============================================================================

KVR_MACROS := fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64 \
              fakeram7_64x25 fakeram_512x8 fakeram7_2048x39

export ADDITIONAL_LEFS  = $(foreach m,$(KVR_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS  = $(foreach m,$(KVR_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export GDS_ALLOW_EMPTY  = fake.*
export MACRO_PLACE_HALO = 2 2

# =============================================================================
# Synthesis
# =============================================================================

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc

export ADDER_MAP_FILE =

# =============================================================================
# Corners
# =============================================================================

export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# =============================================================================
# Floorplan and placement
# =============================================================================

export CORE_UTILIZATION ?= 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export PLACE_DENSITY    ?= 0.60
