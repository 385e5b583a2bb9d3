# -----------------------------------------------------------------------------
# flow.mk : OpenROAD flow settings shared by every block on ASAP7
# -----------------------------------------------------------------------------

# A block's config sets KVR_SYN, DESIGN_NAME, DESIGN_NICKNAME, VERILOG_FILES,
# KVR_MACROS and its floorplan, then includes this file.

export PLATFORM             = asap7
export VERILOG_INCLUDE_DIRS = $(KVR_RTL)
export SDC_FILE             = $(KVR_SYN)/constraint.sdc

# =============================================================================
# Memory macros and hard blocks
# =============================================================================

KVR_MACRO_LIBS  = $(foreach m,$(KVR_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
kvr_block_libs  = $(foreach b,$(BLOCKS),$(WORK_HOME)/results/$(PLATFORM)/$(DESIGN_NICKNAME)_$(b)/base/$(b)_$(1).lib)

export ADDITIONAL_LEFS  = $(foreach m,$(KVR_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS  = $(KVR_MACRO_LIBS)
export GDS_ALLOW_EMPTY  = fake.*
export MACRO_PLACE_HALO ?= 2 2

# The flow adds a typical library of each block, but the abstract step writes
# one library per corner instead, so the list is replaced here. Synthesis
# reads the WC library of a block, and each corner its own.
ifneq ($(BLOCKS),)
override export ADDITIONAL_LIBS = $(KVR_MACRO_LIBS) $(call kvr_block_libs,WC)
export PDN_TCL = $(KVR_SYN)/pdn_top.tcl
endif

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
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(KVR_MACRO_LIBS) $(call kvr_block_libs,WC)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(KVR_MACRO_LIBS) $(call kvr_block_libs,BC)

# =============================================================================
# Floorplan and placement
# =============================================================================

export CORE_UTILIZATION ?= 40
export CORE_ASPECT_RATIO ?= 1
export CORE_MARGIN       ?= 2
export PLACE_DENSITY     ?= 0.60

# =============================================================================
# Clock tree
# =============================================================================

# The flow's arguments, with macros more than 5 um apart on leaf buffers of
# their own. A leaf shared by a row of register-file macros reached their clock
# pins, which face one side, through about 500 ps of wire after global routing,
# against under 100 ps in the estimate after placement, so the hold repair of
# the routed estimate ran out of room.
export CTS_ARGS ?= -sink_clustering_enable -repair_clock_nets -macro_clustering_max_diameter 5

# =============================================================================
# Timing repair
# =============================================================================

# Hold is repaired to 20 ps, because paths into register-file macro pins lost
# up to 3.8 ps of BC hold slack between the estimate after global routing and
# the extraction after detailed routing
export HOLD_SLACK_MARGIN ?= 20
