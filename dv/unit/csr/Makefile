# -----------------------------------------------------------------------------
# Makefile : kvr_csr unit testbench
# -----------------------------------------------------------------------------

ROOT  := $(abspath ../../..)
BUILD ?= $(ROOT)/build/unit/csr
SEEDS ?= 1 2 3
JOBS  ?= $(shell nproc)

# COVERAGE=1 instruments the RTL, and each run writes a .dat file beside its
# log. A run without its data file counts as one failure.
COVERAGE ?=
COV_FLAGS = $(if $(COVERAGE),--coverage-line --coverage-user $(ROOT)/dv/coverage/cov.vlt)
COV_FILE  = $(if $(COVERAGE),+verilator+coverage+file+$(1))
COV_CHECK = $(if $(COVERAGE),if [ ! -s $(1) ]; then echo "$(2): no coverage data"; failed=$$((failed + 1)); fi;)

# Builds as ZMax:WeightWidth
CONFIGS := 128:6 32:4 256:8

VERILATOR_FLAGS := --binary --timing --assert -Wall -Wno-DECLFILENAME -j $(JOBS) \
  --x-assign unique --x-initial unique -O2 \
  -I$(ROOT)/rtl --top-module tb_kvr_csr

SOURCES := tb.vlt $(ROOT)/rtl/kvr_pkg.sv $(ROOT)/rtl/kvr_icg.sv \
  $(addprefix $(ROOT)/rtl/,kvr_csr.sv kvr_csr_bus.sv kvr_csr_gated_reg.sv kvr_csr_irq.sv \
    kvr_csr_prof.sv kvr_csr_queue.sv) \
  tb_kvr_csr.sv

.PHONY: test clean

# =============================================================================
# Build and run every configuration
# =============================================================================

# A build that fails or a run without a summary line counts as one failure.
# Every configuration runs on each of the fixed seeds.
test:
	@mkdir -p $(BUILD)
	@passed=0; failed=0; \
	for config in $(CONFIGS); do \
	  zmax=$${config%%:*}; width=$${config##*:}; \
	  dir=$(BUILD)/z$${zmax}_w$${width}; \
	  mkdir -p $$dir; \
	  if verilator $(VERILATOR_FLAGS) $(COV_FLAGS) -Mdir $$dir -o tb \
	      +define+KVR_ZMAX=$$zmax +define+KVR_WEIGHT_WIDTH=$$width \
	      $(SOURCES) > $$dir/build.log 2>&1; then \
	    for seed in $(SEEDS); do \
	      log=$$dir/run_s$$seed.log; \
	      $$dir/tb +verilator+rand+reset+2 +verilator+seed+$$seed +seed=$$seed \
	        $(call COV_FILE,$$dir/run_s$$seed.dat) > $$log 2>&1; \
	      $(call COV_CHECK,$$dir/run_s$$seed.dat,ZMax $$zmax WeightWidth $$width seed $$seed) \
	      line=$$(grep -E '^[0-9]+ passed, [0-9]+ failed$$' $$log | tail -n 1); \
	      if [ -n "$$line" ]; then \
	        echo "ZMax $$zmax WeightWidth $$width seed $$seed: $$line"; \
	        passed=$$((passed + $${line%% passed*})); \
	        run_failed=$${line##*, }; failed=$$((failed + $${run_failed%% failed})); \
	        if grep -qE 'Assertion failed|%Error' $$log; then \
	          echo "ZMax $$zmax WeightWidth $$width seed $$seed: assertion or runtime error"; \
	          failed=$$((failed + 1)); \
	        fi; \
	      else \
	        echo "ZMax $$zmax WeightWidth $$width seed $$seed: no result, see $$log"; \
	        failed=$$((failed + 1)); \
	      fi; \
	    done; \
	  else \
	    echo "ZMax $$zmax WeightWidth $$width: build failed, see $$dir/build.log"; \
	    failed=$$((failed + 1)); \
	  fi; \
	done; \
	echo "$$passed passed, $$failed failed"; \
	test $$failed -eq 0

clean:
	rm -rf $(BUILD)
