# -----------------------------------------------------------------------------
# Makefile : kvr_cnu unit testbench
# -----------------------------------------------------------------------------

ROOT  := $(abspath ../../..)
BUILD ?= $(ROOT)/build/cnu
SEEDS ?= 1 2 3
CODES ?= 12

# Builds as ZMax:AppWidth:WeightWidth
CONFIGS := 128:8:6 16:7:4 32:9:8 16:9:6

RTL := $(ROOT)/rtl

VERILATOR_FLAGS := --binary --timing --assert -Wall -Wno-DECLFILENAME \
  --x-assign unique --x-initial unique -O2 \
  -I$(RTL) --top-module tb_kvr_cnu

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
# Build every configuration in parallel
# =============================================================================

build:
	@mkdir -p $(BUILD)
	@for config in $(CONFIGS); do \
	  zmax=$${config%%:*}; rest=$${config#*:}; app=$${rest%%:*}; weight=$${rest#*:}; \
	  dir=$(BUILD)/z$${zmax}_a$${app}_w$${weight}; \
	  rm -rf $$dir; mkdir -p $$dir; \
	  verilator $(VERILATOR_FLAGS) -Mdir $$dir -o tb -j 4 \
	    +define+KVR_ZMAX=$$zmax +define+KVR_APP_WIDTH=$$app +define+KVR_WEIGHT_WIDTH=$$weight \
	    $(SOURCES) > $$dir/build.log 2>&1 & \
	done; \
	wait

# =============================================================================
# Run every configuration and seed
# =============================================================================

# A build that fails or a run without a summary line counts as one failure.
test: build
	@passed=0; failed=0; \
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
	      > $$log 2>&1; \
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
