# -----------------------------------------------------------------------------
# Makefile : synthesis and layout runs in the OpenROAD flow
# -----------------------------------------------------------------------------

SYN     := $(abspath .)
ROOT    := $(abspath ..)
BUILD   ?= $(ROOT)/build/synth
ZMAX    ?= 128
PYTHON  ?= python3
CORES   ?= $(shell nproc)

NICKNAME := kvr_top_z$(ZMAX)
FLOW_DIR := asap7/$(NICKNAME)/base
REPORTS  := $(BUILD)/reports/$(FLOW_DIR)
LOGS     := $(BUILD)/logs/$(FLOW_DIR)
UNITS    := $(BUILD)/units

# A keep threshold of zero keeps every module, so no unit is merged into its
# parent whatever its size
UNIT_KEEP_SIZE ?= 0

ORFS = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
         DESIGN_CONFIG=$(SYN)/config.mk WORK_HOME=$(BUILD) ZMAX=$(ZMAX) \
         NUM_CORES=$(CORES)

ORFS_UNITS = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
               DESIGN_CONFIG=$(SYN)/config.mk WORK_HOME=$(UNITS) ZMAX=$(ZMAX) NUM_CORES=$(CORES) \
               SYNTH_HIERARCHICAL=1 SYNTH_MINIMUM_KEEP_SIZE=$(UNIT_KEEP_SIZE)

.PHONY: synth synth-flat synth-units report pnr pnr-blocks pnr-top pnr-report pnr-drc pnr-clock check-flow \
        bps-synth bps-pnr bps-pnr-report bps-pnr-drc frm-synth frm-pnr frm-pnr-report

# One flow run at a time, for memory
.NOTPARALLEL:

check-flow:
	@test -n "$(FLOW_HOME)" -a -f "$(FLOW_HOME)/Makefile" || \
	  { echo "FLOW_HOME must point to the OpenROAD flow directory"; exit 1; }

# =============================================================================
# Synthesis and timing
# =============================================================================

# The headline figure comes from the flat run. A second, hierarchical run of
# the same configuration splits the cells by unit.
synth: synth-flat synth-units
	$(MAKE) --no-print-directory report

synth-flat: check-flow
	$(ORFS) synth
	$(ORFS) run RUN_SCRIPT=$(SYN)/timing.tcl RUN_LOG_NAME_STEM=1_synth_timing

synth-units: check-flow
	$(ORFS_UNITS) $(UNITS)/results/$(FLOW_DIR)/1_2_yosys.v

report:
	$(PYTHON) $(SYN)/report.py synth --reports $(REPORTS) \
	  --units $(UNITS)/reports/$(FLOW_DIR) --zmax $(ZMAX)

# =============================================================================
# Layout
# =============================================================================

# Hard blocks of the decoder, each laid out from syn/<block>/config.mk by the
# flow's BLOCKS rules before the top, which holds them as macros
PNR_BLOCKS ?= kvr_cnu

ORFS_PNR    = $(ORFS) KVR_BLOCKS="$(PNR_BLOCKS)"
orfs_block  = $(ORFS) DESIGN_CONFIG=$(SYN)/$(1)/config.mk
block_dir   = asap7/$(NICKNAME)_$(1)/base
PNR_RUNS    = $(foreach b,$(PNR_BLOCKS),--run $(b) $(BUILD)/reports/$(call block_dir,$(b)) \
                $(BUILD)/logs/$(call block_dir,$(b))) --run kvr_top $(REPORTS) $(LOGS)

pnr: pnr-blocks pnr-top
	$(MAKE) --no-print-directory pnr-report

# A block whose LEF is older than any of its sources or flow settings is laid
# out again, because the flow's abstract rule has no prerequisites. The
# typical library name of each block is linked to its WC library. The flow's
# abstract rule names a typical library that the abstract step never
# writes when corners are set, so make would otherwise rerun the abstract, and
# the top's synthesis after it, each time the top needs the block's LEF.
pnr-blocks: check-flow
	for b in $(PNR_BLOCKS); do \
	  lef=$(BUILD)/results/$(call block_dir,$$b)/$$b.lef; \
	  if test -e $$lef && test -n "$$(find $(ROOT)/rtl $(SYN)/flow.mk $(SYN)/constraint.sdc \
	        $(SYN)/pdn_block.tcl $(SYN)/$$b -type f -newer $$lef | head -1)"; then \
	    echo "pnr-blocks: sources changed since the layout of $$b, laying it out again"; \
	    $(call orfs_block,$$b) clean_all || exit 1; \
	  fi; \
	done
	$(ORFS_PNR) build_macros
	for b in $(PNR_BLOCKS); do \
	  dir=$(BUILD)/results/$(call block_dir,$$b); \
	  for file in $$b.lef $${b}_WC.lib; do \
	    test -s $$dir/$$file || { echo "pnr-blocks: $$file missing in $$dir"; exit 1; }; \
	  done; \
	  ln -sf $${b}_WC.lib $$dir/$${b}_typ.lib; \
	  $(call orfs_block,$$b) run RUN_SCRIPT=$(SYN)/finish.tcl RUN_LOG_NAME_STEM=6_finish_corners \
	    || exit 1; \
	done

pnr-top: check-flow
	$(ORFS_PNR) synth
	$(ORFS_PNR) run RUN_SCRIPT=$(SYN)/timing.tcl RUN_LOG_NAME_STEM=1_synth_timing
	$(PYTHON) $(SYN)/report.py synth --reports $(REPORTS) --blocks $(PNR_BLOCKS)
	$(ORFS_PNR) finish
	$(ORFS_PNR) run RUN_SCRIPT=$(SYN)/finish.tcl RUN_LOG_NAME_STEM=6_finish_corners

pnr-report:
	$(PYTHON) $(SYN)/report.py layout $(PNR_RUNS)

# Clock tree levels, buffers and insertion delay per branch after clock tree
# synthesis. CLOCK_BLOCK=kvr_cnu reports a block instead of the top.
CLOCK_BLOCK ?=

pnr-clock: check-flow
ifeq ($(CLOCK_BLOCK),)
	$(ORFS_PNR) run RUN_SCRIPT=$(SYN)/clocks.tcl RUN_LOG_NAME_STEM=4_clocks
else
	$(call orfs_block,$(CLOCK_BLOCK)) run RUN_SCRIPT=$(SYN)/clocks.tcl RUN_LOG_NAME_STEM=4_clocks
endif

# Census of the last detailed-routing DRC report, for example after a run with
# DETAILED_ROUTE_END_ITERATION=1. DRC_BLOCK=kvr_cnu counts a block instead.
DRC_BLOCK ?=

pnr-drc: check-flow
ifeq ($(DRC_BLOCK),)
	$(ORFS_PNR) run RUN_SCRIPT=$(SYN)/instances.tcl RUN_LOG_NAME_STEM=5_instances
	$(PYTHON) $(SYN)/report.py drc --reports $(REPORTS)
else
	$(call orfs_block,$(DRC_BLOCK)) run RUN_SCRIPT=$(SYN)/instances.tcl RUN_LOG_NAME_STEM=5_instances
	$(PYTHON) $(SYN)/report.py drc --reports $(BUILD)/reports/$(call block_dir,$(DRC_BLOCK))
endif

# =============================================================================
# Kinvara-BPS synthesis and timing
# =============================================================================

BPS_FLOW_DIR := asap7/kvr_bps_top/base

ORFS_BPS = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
             DESIGN_CONFIG=$(SYN)/bps_config.mk WORK_HOME=$(BUILD) NUM_CORES=$(CORES)

bps-synth: check-flow
	$(ORFS_BPS) synth
	$(ORFS_BPS) run RUN_SCRIPT=$(SYN)/timing.tcl RUN_LOG_NAME_STEM=1_synth_timing
	$(ORFS_BPS) WORK_HOME=$(UNITS) SYNTH_HIERARCHICAL=1 SYNTH_MINIMUM_KEEP_SIZE=$(UNIT_KEEP_SIZE) \
	  $(UNITS)/results/$(BPS_FLOW_DIR)/1_2_yosys.v
	$(PYTHON) $(SYN)/report.py synth --top kvr_bps_top --reports $(BUILD)/reports/$(BPS_FLOW_DIR) \
	  --units $(UNITS)/reports/$(BPS_FLOW_DIR)

# =============================================================================
# Kinvara-BPS layout
# =============================================================================

BPS_REPORTS := $(BUILD)/reports/$(BPS_FLOW_DIR)
BPS_LOGS    := $(BUILD)/logs/$(BPS_FLOW_DIR)

bps-pnr: check-flow
	$(ORFS_BPS) synth
	$(ORFS_BPS) run RUN_SCRIPT=$(SYN)/timing.tcl RUN_LOG_NAME_STEM=1_synth_timing
	$(PYTHON) $(SYN)/report.py synth --top kvr_bps_top --reports $(BPS_REPORTS)
	$(ORFS_BPS) finish
	$(ORFS_BPS) run RUN_SCRIPT=$(SYN)/finish.tcl RUN_LOG_NAME_STEM=6_finish_corners
	$(MAKE) --no-print-directory bps-pnr-report

bps-pnr-report:
	$(PYTHON) $(SYN)/report.py layout --run kvr_bps_top $(BPS_REPORTS) $(BPS_LOGS)

bps-pnr-drc: check-flow
	$(ORFS_BPS) run RUN_SCRIPT=$(SYN)/instances.tcl RUN_LOG_NAME_STEM=5_instances
	$(PYTHON) $(SYN)/report.py drc --reports $(BPS_REPORTS)

# =============================================================================
# Kinvara-FRM synthesis and timing
# =============================================================================

FRM_FLOW_DIR := asap7/kvr_frm_top/base

ORFS_FRM = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
             DESIGN_CONFIG=$(SYN)/frm_config.mk WORK_HOME=$(BUILD) NUM_CORES=$(CORES)

frm-synth: check-flow
	$(ORFS_FRM) synth
	$(ORFS_FRM) run RUN_SCRIPT=$(SYN)/timing.tcl RUN_LOG_NAME_STEM=1_synth_timing
	$(ORFS_FRM) WORK_HOME=$(UNITS) SYNTH_HIERARCHICAL=1 SYNTH_MINIMUM_KEEP_SIZE=$(UNIT_KEEP_SIZE) \
	  $(UNITS)/results/$(FRM_FLOW_DIR)/1_2_yosys.v
	$(PYTHON) $(SYN)/report.py synth --top kvr_frm_top --reports $(BUILD)/reports/$(FRM_FLOW_DIR) \
	  --units $(UNITS)/reports/$(FRM_FLOW_DIR)

# =============================================================================
# Kinvara-FRM layout
# =============================================================================

FRM_REPORTS := $(BUILD)/reports/$(FRM_FLOW_DIR)
FRM_LOGS    := $(BUILD)/logs/$(FRM_FLOW_DIR)

frm-pnr: check-flow
	$(ORFS_FRM) synth
	$(ORFS_FRM) run RUN_SCRIPT=$(SYN)/timing.tcl RUN_LOG_NAME_STEM=1_synth_timing
	$(PYTHON) $(SYN)/report.py synth --top kvr_frm_top --reports $(FRM_REPORTS)
	$(ORFS_FRM) finish
	$(ORFS_FRM) run RUN_SCRIPT=$(SYN)/finish.tcl RUN_LOG_NAME_STEM=6_finish_corners
	$(MAKE) --no-print-directory frm-pnr-report

frm-pnr-report:
	$(PYTHON) $(SYN)/report.py layout --run kvr_frm_top $(FRM_REPORTS) $(FRM_LOGS)
