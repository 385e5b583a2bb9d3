# -----------------------------------------------------------------------------
# Makefile : Kinvara-BPS model tests and top-level case runs
# -----------------------------------------------------------------------------

ROOT            := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
BPS             := $(ROOT)/dv/bps
BUILD           ?= $(ROOT)/build/bps
PYTHON          ?= python3
JOBS            ?= 4
BUILD_JOBS      ?= 2

# Configurations are named b<B>_g<G>_w<SampleWidth>_d<DistWidth>_n<MaxHalfWindow>
CONFIG          ?= b32_g8_w8_d6_n31

# Between them the parameter builds take every legal value of each parameter
PARAMS          := b16_g8_w8_d6_n31 b16_g4_w9_d5_n7 b32_g16_w10_d7_n31 \
                   b64_g16_w8_d7_n3 b64_g4_w10_d6_n15 b32_g4_w8_d5_n3
PARAMS_CASES    := worked_example,short_bursts,half_window_limits,full_scale_noise,quarter_slips,start_after_gap,access_rules,decision_boundaries,restart_marks,held_writes

# One case only: make test CASE=short_bursts [SEED=3 SRC_GAP=20 SINK_STALL=50]
# More stimulus: make test MODEL_SEEDS=20 runs model seeds 1 to 20
# Mutant copies: CASES=DIR reuses the finished cases in DIR, and FAIL_FAST=1
# stops at the first failed run
CASES           ?=
FAIL_FAST       ?=
CASE            ?=
MODEL_SEEDS     ?=
SEED            ?=
SRC_GAP         ?=
SINK_STALL      ?=

# A smaller ACCURACY_BURSTS (8) gives a short check of the full run
ACCURACY_BURSTS ?= 64

# COVERAGE=1 instruments the build and binds the cover points, and each case
# writes <case>.dat into the coverage folder of its build
COVERAGE        ?=

RTL_F           := $(ROOT)/rtl/kvr_bps_top.f

# Symbol flow assertions of the proofs, bound into the RTL build only
FLOW_CHECKS     := $(ROOT)/dv/formal/bps/kvr_bps_flow_checks.sv $(ROOT)/dv/formal/bps/kvr_bps_flow_bind.sv
SOURCES         := $(wildcard $(ROOT)/rtl/kvr_bps_*.sv $(ROOT)/rtl/kvr_bps_*.svh $(ROOT)/rtl/kvr_ram_*.sv) \
                   $(RTL_F) $(wildcard $(BPS)/tb/*.sv $(BPS)/tb/*.f $(BPS)/tb/*.vlt) \
                   $(FLOW_CHECKS) $(wildcard $(ROOT)/dv/tb/kvr_tb_pkg.sv $(ROOT)/dv/tb/kvr_axi*.sv $(ROOT)/dv/tb/kvr_tb_watchdog.sv) \
                   $(if $(COVERAGE),$(wildcard $(ROOT)/dv/coverage/kvr_bps_*.sv $(ROOT)/dv/coverage/cov.vlt))

# Design warnings belong to lint, so they do not stop a test build. An
# elaboration $fatal of the design still does.
VERILATOR_FLAGS := --binary --timing --assert -Wall -Wno-fatal -Werror-USERFATAL \
                   --x-assign unique --x-initial unique --timescale 1ns/1ps \
                   --top-module kvr_bps_tb -j $(BUILD_JOBS)

COVERAGE_FLAGS  := --coverage-line --coverage-user --coverage-expr $(ROOT)/dv/coverage/cov.vlt \
                   $(wildcard $(ROOT)/dv/coverage/kvr_bps_*.sv)

RUN             := $(PYTHON) $(BPS)/tb/kvr_bps_run.py --build $(BUILD) --jobs $(JOBS) \
                   $(if $(CASES),--cases $(CASES)) $(if $(FAIL_FAST),--fail-fast)
RUN_ONE         := $(if $(CASE),--only $(CASE)) $(if $(SEED),--seed $(SEED)) \
                   $(if $(SRC_GAP),--gap $(SRC_GAP)) $(if $(SINK_STALL),--stall $(SINK_STALL)) \
                   $(if $(MODEL_SEEDS),--model-seeds $(MODEL_SEEDS))

field            = $(patsubst $(1)%,%,$(filter $(1)%,$(subst _, ,$(2))))

.PHONY: build model-tests test params perf accuracy

# =============================================================================
# Verilator models, one folder per configuration
# =============================================================================

build: $(BUILD)/$(CONFIG)/Vkvr_bps_tb

$(BUILD)/%/Vkvr_bps_tb: $(SOURCES)
	@mkdir -p $(BUILD)/$*$(if $(COVERAGE), $(BUILD)/$*/coverage)
	@echo "build: $*"
	@verilator $(VERILATOR_FLAGS) \
	  +define+KVR_BPS_PHASES=$(call field,b,$*) \
	  +define+KVR_BPS_PER_CYCLE=$(call field,g,$*) \
	  +define+KVR_BPS_SAMPLE_WIDTH=$(call field,w,$*) \
	  +define+KVR_BPS_DIST_WIDTH=$(call field,d,$*) \
	  +define+KVR_BPS_HALF_WINDOW=$(call field,n,$*) \
	  -Mdir $(BUILD)/$* -o Vkvr_bps_tb \
	  $(BPS)/tb/kvr_bps_tb.vlt -F $(RTL_F) -F $(BPS)/tb/kvr_bps_tb.f $(FLOW_CHECKS) \
	  $(if $(COVERAGE),$(COVERAGE_FLAGS) '+define+KVR_COV_DIR="$(BUILD)/$*/coverage"') \
	  > $(BUILD)/$*/build.log 2>&1 \
	  || { tail -40 $(BUILD)/$*/build.log; echo "build: $* failed"; exit 1; }
	@grep -c '^%Warning' $(BUILD)/$*/build.log | sed 's/^/build: warnings /' || true

# =============================================================================
# Model self-tests and case runs
# =============================================================================

model-tests:
	@$(PYTHON) $(BPS)/model/test_model.py

test: model-tests $(BUILD)/$(CONFIG)/Vkvr_bps_tb
	@$(RUN) test --sim $(BUILD)/$(CONFIG)/Vkvr_bps_tb --config $(CONFIG) $(RUN_ONE)

# Each parameter build runs a short list of cases, bit-exact against the model
params: $(foreach c,$(PARAMS),$(BUILD)/$(c)/Vkvr_bps_tb)
	@status=0; for c in $(PARAMS); do \
	  $(RUN) smoke --sim $(BUILD)/$$c/Vkvr_bps_tb --config $$c --only $(PARAMS_CASES) || status=1; \
	done; \
	if [ $$status -eq 0 ]; then echo "params: all configurations passed"; \
	else echo "params: failed"; fi; exit $$status

perf: $(BUILD)/$(CONFIG)/Vkvr_bps_tb
	@$(RUN) perf --sim $< --config $(CONFIG)

# =============================================================================
# Symbol error ratio against the floating-point model (outside CI)
# =============================================================================

accuracy: $(BUILD)/$(CONFIG)/Vkvr_bps_tb
	@$(RUN) accuracy --sim $< --config $(CONFIG) --bursts $(ACCURACY_BURSTS)
