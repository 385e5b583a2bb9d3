# -----------------------------------------------------------------------------
# Makefile : kvr_wram unit testbench
# -----------------------------------------------------------------------------

ROOT  := $(abspath ../../..)
HERE  := $(abspath .)
BUILD ?= $(ROOT)/build/unit/wram
SEED  ?= 1
JOBS  ?= $(shell nproc)

# COVERAGE=1 instruments the RTL, and each run writes a .dat file beside its
# log. A run without its data file counts as one failure.
COVERAGE ?=
COV_FLAGS = $(if $(COVERAGE),--coverage-line --coverage-user $(ROOT)/dv/coverage/cov.vlt)
COV_FILE  = $(if $(COVERAGE),+verilator+coverage+file+$(1))

# Builds named w<WeightWidth>
CONFIGS := w4 w6 w8

width = $(patsubst w%,%,$(1))

VERILATOR_FLAGS := --binary --timing --assert -Wall -Wno-DECLFILENAME \
  --x-assign unique --x-initial unique --build-jobs 2 \
  -I$(ROOT)/rtl --top-module tb_kvr_wram

SOURCES := $(HERE)/tb.vlt $(ROOT)/rtl/kvr_pkg.sv $(ROOT)/rtl/kvr_icg.sv $(ROOT)/rtl/kvr_ram_1rw.sv \
  $(ROOT)/rtl/kvr_ram_1r1w.sv $(ROOT)/rtl/kvr_wram_stream.sv $(ROOT)/rtl/kvr_wram.sv \
  $(HERE)/tb_kvr_wram.sv

RESULTS := $(foreach config,$(CONFIGS),$(BUILD)/$(config)/result.txt)

.PHONY: test results clean FORCE

# =============================================================================
# Summary over every build
# =============================================================================

test:
	@$(MAKE) --no-print-directory -j$(JOBS) results
	@passed=0; failed=0; \
	for config in $(CONFIGS); do \
	  read run_passed run_failed note < $(BUILD)/$$config/result.txt; \
	  echo "$$config: $$run_passed passed, $$run_failed failed $$note"; \
	  passed=$$((passed + run_passed)); failed=$$((failed + run_failed)); \
	done; \
	echo "$$passed passed, $$failed failed"; \
	test $$failed -eq 0

results: $(RESULTS)

# =============================================================================
# One build and run
# =============================================================================

# A failed build, an assertion or a run without a summary line counts as one
# failure, so the summary above never reads a missing result as a pass.
$(BUILD)/%/result.txt: FORCE
	@mkdir -p $(@D)
	@if verilator $(VERILATOR_FLAGS) $(COV_FLAGS) -Mdir $(@D) -o tb \
	    +define+KVR_WEIGHT_WIDTH=$(call width,$*) \
	    $(SOURCES) > $(@D)/build.log 2>&1; then \
	  $(@D)/tb +verilator+rand+reset+2 +verilator+seed+$(SEED) +seed=$(SEED) \
	    $(call COV_FILE,$(@D)/run.dat) > $(@D)/run.log 2>&1; \
	  line=$$(grep -E '^[0-9]+ passed, [0-9]+ failed$$' $(@D)/run.log | tail -n 1); \
	  run_passed=$${line%% passed*}; run_failed=$${line##*, }; run_failed=$${run_failed%% failed}; \
	  if [ -z "$$line" ]; then \
	    echo "0 1 (no result in $(@D)/run.log)"; \
	  elif grep -qE 'Assertion failed|%Error' $(@D)/run.log; then \
	    echo "$$run_passed $$((run_failed + 1)) (assertion in $(@D)/run.log)"; \
	  $(if $(COVERAGE),elif [ ! -s $(@D)/run.dat ]; then echo "$$run_passed $$((run_failed + 1)) (no coverage data)";) \
	  else \
	    echo "$$run_passed $$run_failed"; \
	  fi; \
	else \
	  echo "0 1 (build failed, see $(@D)/build.log)"; \
	fi > $@

clean:
	rm -rf $(BUILD)
