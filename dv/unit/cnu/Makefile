# -----------------------------------------------------------------------------
# Makefile : kvr_cnu unit testbench
# -----------------------------------------------------------------------------

ROOT  := $(abspath ../../..)
BUILD ?= $(ROOT)/build/cnu
SEEDS ?= 1 2 3
CODES ?= 12
JOBS  ?= 4

# COVERAGE=1 instruments the RTL, and each run writes a .dat file beside its
# log. A run without its data file counts as one failure.
COVERAGE ?=
COV_FLAGS = $(if $(COVERAGE),--coverage-line --coverage-user $(ROOT)/dv/coverage/cov.vlt)
COV_FILE  = $(if $(COVERAGE),+verilator+coverage+file+$(1))
COV_CHECK = $(if $(COVERAGE),if [ ! -s $(1) ]; then echo "$(2): no coverage data"; failed=$$((failed + 1)); fi;)

# Builds as ZMax:AppWidth:WeightWidth
CONFIGS := 128:8:6 16:7:4 32:9:8 16:9:6

RTL := $(ROOT)/rtl

VERILATOR_FLAGS := --binary --timing --assert -Wall -Wno-DECLFILENAME \
  --x-assign unique --x-initial unique -O2 -I$(RTL)

WEIGH_SOURCES := $(CURDIR)/tb.vlt \
  $(RTL)/kvr_pkg.sv \
  $(RTL)/kvr_cnu_recode.sv \
  $(RTL)/kvr_cnu_lanes.sv \
  $(CURDIR)/tb_kvr_cnu_weigh.sv

SOURCES := $(CURDIR)/tb.vlt \
  $(RTL)/kvr_pkg.sv \
  $(RTL)/kvr_ram_pkg.sv \
  $(RTL)/kvr_ram_flops.sv \
  $(RTL)/kvr_ram_macro.sv \
  $(RTL)/kvr_ram_tiled.sv \
  $(RTL)/kvr_ram_1r1w.sv \
  $(RTL)/kvr_icg.sv \
  $(RTL)/kvr_cnu_recode.sv \
  $(RTL)/kvr_cnu_lanes.sv \
  $(RTL)/kvr_cnu.sv \
  $(CURDIR)/tb_kvr_cnu.sv

.PHONY: test build clean

# =============================================================================
# Build every configuration and the weighting sweep in parallel
# =============================================================================

build:
	@mkdir -p $(BUILD)
	@dir=$(BUILD)/weigh; rm -rf $$dir; mkdir -p $$dir; \
	verilator $(VERILATOR_FLAGS) --top-module tb_kvr_cnu_weigh -Mdir $$dir -o tb -j $(JOBS) \
	  $(WEIGH_SOURCES) > $$dir/build.log 2>&1 & \
	for config in $(CONFIGS); do \
	  zmax=$${config%%:*}; rest=$${config#*:}; app=$${rest%%:*}; weight=$${rest#*:}; \
	  dir=$(BUILD)/z$${zmax}_a$${app}_w$${weight}; \
	  rm -rf $$dir; mkdir -p $$dir; \
	  verilator $(VERILATOR_FLAGS) $(COV_FLAGS) --top-module tb_kvr_cnu -Mdir $$dir -o tb -j $(JOBS) \
	    +define+KVR_ZMAX=$$zmax +define+KVR_APP_WIDTH=$$app +define+KVR_WEIGHT_WIDTH=$$weight \
	    $(SOURCES) > $$dir/build.log 2>&1 & \
	done; \
	wait

# =============================================================================
# Run every configuration and seed
# =============================================================================

# A build that fails or a run without a summary line counts as one failure.
# The weighting sweep covers every width pair in one run.
test: build
	@passed=0; failed=0; \
	dir=$(BUILD)/weigh; log=$$dir/run.log; \
	if [ -x $$dir/tb ]; then $$dir/tb > $$log 2>&1; fi; \
	line=$$(grep -sE '^[0-9]+ passed, [0-9]+ failed$$' $$log | tail -n 1); \
	if [ -n "$$line" ] && ! grep -qE 'Assertion failed|%Error' $$log; then \
	  echo "weigh: $$line"; \
	  passed=$$((passed + $${line%% passed*})); \
	  run_failed=$${line##*, }; failed=$$((failed + $${run_failed%% failed})); \
	else \
	  echo "weigh: no result or runtime error, see $$dir/build.log and $$log"; \
	  failed=$$((failed + 1)); \
	fi; \
	for config in $(CONFIGS); do \
	  zmax=$${config%%:*}; rest=$${config#*:}; app=$${rest%%:*}; weight=$${rest#*:}; \
	  name=z$${zmax}_a$${app}_w$${weight}; dir=$(BUILD)/$$name; \
	  if [ ! -x $$dir/tb ]; then \
	    echo "$$name: build failed, see $$dir/build.log"; \
	    failed=$$((failed + 1)); \
	    continue; \
	  fi; \
	  for seed in $(SEEDS); do \
	    log=$$dir/run_$$seed.log; \
	    $$dir/tb +verilator+rand+reset+2 +verilator+seed+$$seed +seed=$$seed +codes=$(CODES) \
	      $(call COV_FILE,$$dir/run_$$seed.dat) > $$log 2>&1; \
	    $(call COV_CHECK,$$dir/run_$$seed.dat,$$name seed $$seed) \
	    line=$$(grep -E '^[0-9]+ passed, [0-9]+ failed$$' $$log | tail -n 1); \
	    if [ -n "$$line" ]; then \
	      echo "$$name seed $$seed: $$line"; \
	      passed=$$((passed + $${line%% passed*})); \
	      run_failed=$${line##*, }; failed=$$((failed + $${run_failed%% failed})); \
	      if grep -qE 'Assertion failed|%Error' $$log; then \
	        echo "$$name seed $$seed: assertion or runtime error, see $$log"; \
	        failed=$$((failed + 1)); \
	      fi; \
	    else \
	      echo "$$name seed $$seed: no result, see $$log"; \
	      failed=$$((failed + 1)); \
	    fi; \
	  done; \
	done; \
	echo "$$passed passed, $$failed failed"; \
	test $$failed -eq 0

clean:
	rm -rf $(BUILD)
