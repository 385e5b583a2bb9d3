# -----------------------------------------------------------------------------
# Makefile : RAM wrapper and clock gate unit tests
# -----------------------------------------------------------------------------

ROOT  := $(abspath ../../..)
BUILD ?= $(ROOT)/build/ram
SEEDS ?= 1 7

# COVERAGE=1 instruments the RTL, and each run writes a .dat file beside its
# log. A run without its data file counts as one failure.
COVERAGE ?=
COV_FLAGS = $(if $(COVERAGE),--coverage-line --coverage-user $(ROOT)/dv/coverage/cov.vlt)
COV_FILE  = $(if $(COVERAGE),+verilator+coverage+file+$(1))

RTL_DIR   := $(ROOT)/rtl
MACRO_DIR := $(ROOT)/dv/macros
TB_DIR    := $(abspath .)

WRAPPERS := $(RTL_DIR)/kvr_icg.sv $(RTL_DIR)/kvr_ram_1r1w.sv $(RTL_DIR)/kvr_ram_1rw.sv
TILING   := $(RTL_DIR)/kvr_ram_pkg.sv $(RTL_DIR)/kvr_ram_macro.sv \
            $(RTL_DIR)/kvr_ram_tiled.sv $(RTL_DIR)/kvr_ram_flops.sv \
            $(wildcard $(MACRO_DIR)/*.sv)
TB       := $(TB_DIR)/kvr_ram_1r1w_checker.sv $(TB_DIR)/kvr_ram_1rw_checker.sv \
            $(TB_DIR)/kvr_ram_tb.sv

VERILATOR_FLAGS := --binary -j 0 --timing --assert -Wall --x-assign unique --x-initial unique \
                   --top-module kvr_ram_tb

.PHONY: test clean

# =============================================================================
# Builds
# =============================================================================

# Behavioral models as the other units see them
$(BUILD)/behav/Vkvr_ram_tb: $(WRAPPERS) $(TB)
	verilator $(VERILATOR_FLAGS) $(COV_FLAGS) -Mdir $(BUILD)/behav $(WRAPPERS) $(TB) > $(BUILD)/behav.log 2>&1 || \
	  { cat $(BUILD)/behav.log; exit 1; }

# Macro tiling and clock-gated flops as synthesis builds them
$(BUILD)/macros/Vkvr_ram_tb: $(WRAPPERS) $(TILING) $(TB)
	verilator $(VERILATOR_FLAGS) $(COV_FLAGS) +define+KVR_USE_MACROS -Mdir $(BUILD)/macros \
	  $(TILING) $(WRAPPERS) $(TB) > $(BUILD)/macros.log 2>&1 || \
	  { cat $(BUILD)/macros.log; exit 1; }

$(BUILD):
	mkdir -p $@

# =============================================================================
# Runs
# =============================================================================

# A run without a summary line or with a non-zero exit counts as one failure
test: | $(BUILD)
	@passed=0; failed=0; \
	for build in behav macros; do \
	  if ! $(MAKE) --no-print-directory -s $(BUILD)/$$build/Vkvr_ram_tb; then \
	    echo "$$build: build failed"; failed=$$((failed + 1)); continue; \
	  fi; \
	  for seed in $(SEEDS); do \
	    log=$(BUILD)/$$build.seed$$seed.log; \
	    timeout 120 $(BUILD)/$$build/Vkvr_ram_tb +verilator+rand+reset+2 \
	      +verilator+seed+$$seed $(call COV_FILE,$(BUILD)/$$build.seed$$seed.dat) \
	      > $$log 2>&1; status=$$?; \
	    line=$$(grep -E '^[0-9]+ passed, [0-9]+ failed$$' $$log | tail -n 1); \
	    if [ -z "$$line" ]; then \
	      tail -n 20 $$log; run_passed=0; run_failed=1; \
	    else \
	      run_passed=$${line%% passed*}; run_failed=$${line#*passed, }; \
	      run_failed=$${run_failed%% failed}; \
	      if [ $$status -ne 0 ] && [ $$run_failed -eq 0 ]; then run_failed=1; fi; \
	      $(if $(COVERAGE),if [ ! -s $(BUILD)/$$build.seed$$seed.dat ]; then run_failed=$$((run_failed + 1)); fi;) \
	    fi; \
	    echo "$$build seed $$seed: $$run_passed passed, $$run_failed failed"; \
	    if [ $$run_failed -ne 0 ]; then grep -v "^-" $$log | tail -n 20; fi; \
	    passed=$$((passed + run_passed)); failed=$$((failed + run_failed)); \
	  done; \
	done; \
	echo "$$passed passed, $$failed failed"; \
	test $$failed -eq 0

clean:
	rm -rf $(BUILD)/behav $(BUILD)/macros $(BUILD)/*.log
