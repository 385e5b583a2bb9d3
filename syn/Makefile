# -----------------------------------------------------------------------------
# Makefile : synthesis and layout runs in the OpenROAD flow
# -----------------------------------------------------------------------------

SYN     := $(abspath .)
ROOT    := $(abspath ..)
BUILD   ?= $(ROOT)/build/synth
ZMAX    ?= 128
PYTHON  ?= python3

NICKNAME := kvr_top_z$(ZMAX)
REPORTS  := $(BUILD)/reports/asap7/$(NICKNAME)/base

ORFS = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
         DESIGN_CONFIG=$(SYN)/config.mk WORK_HOME=$(BUILD) ZMAX=$(ZMAX)

.PHONY: synth pnr report check-flow

check-flow:
	@test -n "$(FLOW_HOME)" -a -f "$(FLOW_HOME)/Makefile" || \
	  { echo "FLOW_HOME must point to the OpenROAD flow directory"; exit 1; }

# =============================================================================
# Synthesis and timing
# =============================================================================

synth: check-flow
	$(ORFS) synth
	$(ORFS) run RUN_SCRIPT=$(SYN)/timing.tcl RUN_LOG_NAME_STEM=1_synth_timing
	$(PYTHON) $(SYN)/report.py --reports $(REPORTS) --zmax $(ZMAX)

report:
	$(PYTHON) $(SYN)/report.py --reports $(REPORTS) --zmax $(ZMAX)

# =============================================================================
# Layout
# =============================================================================

pnr: synth
	$(ORFS) finish
