# -----------------------------------------------------------------------------
# Makefile : top-level testbench builds and case runs
# -----------------------------------------------------------------------------

ROOT            := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
TB              := $(ROOT)/dv/tb
BUILD           ?= $(ROOT)/build/tb
PYTHON          ?= python3
JOBS            ?= $(shell nproc)

CONFIG          ?= z128_a8_w6
PARAMS          := z32_a8_w6 z64_a8_w6 z256_a8_w6 z128_a7_w6 z128_a9_w6 z128_a8_w4 z128_a8_w8
PARAMS_CASES    := test_eight_profiles_et,test_weights_per_edge,test_weight_sweep,test_ingest_sweep,test_regs

# One case only: make test CASE=test_worder [SEED=3 SRC_GAP=20 SINK_STALL=50]
CASE            ?=
SEED            ?=
SRC_GAP         ?=
SINK_STALL      ?=

# A smaller ACCURACY_FRAMES (400) gives a short check of the full run
ACCURACY_FRAMES ?= 4000

# COVERAGE=1 instruments the build and binds the cover points, and each case
# writes <case>.dat into the coverage folder of its build
COVERAGE        ?=

RTL_F           := $(ROOT)/rtl/kvr_top.f
SOURCES         := $(wildcard $(ROOT)/rtl/*.sv $(ROOT)/rtl/*.svh $(ROOT)/rtl/*.f) \
                   $(wildcard $(TB)/*.sv $(TB)/*.f $(TB)/*.vlt) \
                   $(if $(COVERAGE),$(wildcard $(ROOT)/dv/coverage/*.sv $(ROOT)/dv/coverage/*.vlt))

# Lint of the design is the lint target's job, so its warnings do not stop a
# test build. Testbench warnings are waived only in kvr_tb.vlt.
VERILATOR_FLAGS := --binary --timing --assert -Wall -Wno-fatal \
                   --x-assign unique --x-initial unique --timescale 1ns/1ps \
                   --top-module kvr_tb -j $(JOBS)

COVERAGE_FLAGS  := --coverage-line --coverage-user --coverage-expr \
                   $(ROOT)/dv/coverage/cov.vlt $(ROOT)/dv/coverage/kvr_cover.sv

RUN             := $(PYTHON) $(TB)/kvr_run.py --build $(BUILD) --jobs $(JOBS)
RUN_ONE         := $(if $(CASE),--only $(CASE)) $(if $(SEED),--seed $(SEED)) \
                   $(if $(SRC_GAP),--gap $(SRC_GAP)) $(if $(SINK_STALL),--stall $(SINK_STALL))

field            = $(patsubst $(1)%,%,$(filter $(1)%,$(subst _, ,$(2))))

.PHONY: build test perf params accuracy

# =============================================================================
# Verilator models, one folder per configuration
# =============================================================================

build: $(BUILD)/$(CONFIG)/Vkvr_tb

$(BUILD)/%/Vkvr_tb: $(SOURCES)
	@mkdir -p $(BUILD)/$*$(if $(COVERAGE), $(BUILD)/$*/coverage)
	@echo "build: $* (ZMax $(call field,z,$*), AppWidth $(call field,a,$*), WeightWidth $(call field,w,$*))"
	@verilator $(VERILATOR_FLAGS) \
	  +define+KVR_ZMAX=$(call field,z,$*) \
	  +define+KVR_APP_WIDTH=$(call field,a,$*) \
	  +define+KVR_WEIGHT_WIDTH=$(call field,w,$*) \
	  -Mdir $(BUILD)/$* -o Vkvr_tb \
	  $(TB)/kvr_tb.vlt -F $(RTL_F) -F $(TB)/kvr_tb.f \
	  $(if $(COVERAGE),$(COVERAGE_FLAGS) '+define+KVR_COV_DIR="$(BUILD)/$*/coverage"') \
	  > $(BUILD)/$*/build.log 2>&1 \
	  || { tail -40 $(BUILD)/$*/build.log; echo "build: $* failed"; exit 1; }
	@grep -c '^%Warning' $(BUILD)/$*/build.log | sed 's/^/build: warnings /' || true

# =============================================================================
# Case runs
# =============================================================================

test: $(BUILD)/$(CONFIG)/Vkvr_tb
	@$(RUN) test --sim $< --config $(CONFIG) $(RUN_ONE)

perf: $(BUILD)/$(CONFIG)/Vkvr_tb
	@$(RUN) perf --sim $< --config $(CONFIG)

# Each build runs a multi-frame case with early termination on over trained
# weights per edge, one with wild and trained weights per edge, the weighting
# and ingest sweeps and the register map. The builds and their runs go in
# pairs of threads, so several configurations share the cores.
params:
	@mkdir -p $(BUILD)
	@rm -f $(addprefix $(BUILD)/params-,$(addsuffix .log,$(PARAMS)))
	@status=0; \
	$(MAKE) --no-print-directory -k -j$$(( $(JOBS) > 2 ? $(JOBS) / 2 : 1 )) JOBS=2 \
	  $(addprefix params-,$(PARAMS)) || status=1; \
	for c in $(PARAMS); do \
	  echo "params: $$c"; \
	  cat $(BUILD)/params-$$c.log 2>/dev/null || { echo "FAIL $$c: no result"; status=1; }; \
	done; \
	if [ $$status -eq 0 ]; then echo "params: all configurations passed"; \
	else echo "params: failed"; fi; exit $$status

params-%: $(BUILD)/%/Vkvr_tb
	@$(RUN) smoke --sim $< --config $* --only $(PARAMS_CASES) > $(BUILD)/params-$*.log 2>&1

# =============================================================================
# Error rate against the floating-point model (outside CI)
# =============================================================================

accuracy: $(BUILD)/$(CONFIG)/Vkvr_tb
	@mkdir -p $(BUILD)/accuracy
	@status=0; \
	$(PYTHON) $(ROOT)/dv/model/accuracy.py build $(BUILD)/accuracy/case \
	  --frames $(ACCURACY_FRAMES) $$(echo $(CONFIG) | sed -E 's/z([0-9]+)_a([0-9]+)_w([0-9]+)/--zmax \1 --app-width \2 --weight-width \3/') \
	  || status=1; \
	$(BUILD)/$(CONFIG)/Vkvr_tb +case=$(BUILD)/accuracy/case +seed=1 \
	  +dump=$(BUILD)/accuracy/beats.txt +verilator+rand+reset+2 +verilator+seed+1 \
	  > $(BUILD)/accuracy/run.log 2>&1 || status=1; \
	grep -E "^[0-9]+ passed" $(BUILD)/accuracy/run.log; \
	$(PYTHON) $(ROOT)/dv/model/accuracy.py report $(BUILD)/accuracy/case \
	  $(BUILD)/accuracy/run.log --dump $(BUILD)/accuracy/beats.txt || status=1; \
	exit $$status
