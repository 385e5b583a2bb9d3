# -----------------------------------------------------------------------------
# Makefile : kvr_sched unit testbench
# -----------------------------------------------------------------------------

SHELL := bash
ROOT  := $(abspath ../../..)
BUILD ?= $(ROOT)/build/sched
RTL   ?= $(ROOT)/rtl

# COVERAGE=1 instruments the RTL, and each run writes a .dat file beside its
# log. A run without its data file counts as one failure.
COVERAGE ?=
COV_FLAGS = $(if $(COVERAGE),--coverage-line --coverage-user $(ROOT)/dv/coverage/cov.vlt)
COV_FILE  = $(if $(COVERAGE),+verilator+coverage+file+$(1))

# Runs as zmax:test:seed:chk_latency:flip_latency:extra plusargs
RUNS := \
  128:random:1:2:3: \
  128:random:2:4:4: \
  128:random:3:0:0: \
  128:random:4:3:1:+wt_gap=0+fin_gap=0+frame_gap=0 \
  128:errors:5:2:2: \
  128:errors:6:4:0: \
  128:et:7:1:4: \
  128:et:8:4:0:+wt_gap=0+fin_gap=0 \
  128:share:9:2:2: \
  128:share:10:0:4:+wt_gap=30 \
  128:perf:11:4:4:+wt_gap=0+fin_gap=0+frame_gap=0+host=0 \
  128:perf_et:12:4:4:+wt_gap=0+fin_gap=0+frame_gap=0+host=0 \
  128:perf:17:4:4:+wt_gap=0+fin_gap=0+frame_gap=0+host=0 \
  128:perf:18:4:4:+wt_gap=0+fin_gap=0+frame_gap=0+host=0 \
  128:perf:19:4:4:+wt_gap=0+fin_gap=0+frame_gap=0+host=0 \
  128:perf_et:20:4:4:+wt_gap=0+fin_gap=0+frame_gap=0+host=0 \
  128:reset:21:2:3: \
  128:reset:22:0:4:+wt_gap=0+fin_gap=0+frame_gap=0 \
  32:random:13:1:2: \
  32:errors:14:3:3: \
  32:et:15:0:1: \
  32:share:16:4:4:

ZMAXES := 128 32

VERILATOR_FLAGS := --binary --timing --assert -Wall -Wno-DECLFILENAME \
  --x-assign unique --x-initial unique -O2 -j 0 \
  -I$(RTL) --top-module tb_kvr_sched

SOURCES := tb.vlt \
  $(RTL)/kvr_pkg.sv \
  $(RTL)/kvr_ram_pkg.sv \
  $(RTL)/kvr_ram_flops.sv \
  $(RTL)/kvr_ram_macro.sv \
  $(RTL)/kvr_ram_tiled.sv \
  $(RTL)/kvr_ram_1r1w.sv \
  $(RTL)/kvr_ram_1rw.sv \
  $(RTL)/kvr_icg.sv \
  $(RTL)/kvr_sched_fetch.sv \
  $(RTL)/kvr_sched_issue.sv \
  $(RTL)/kvr_sched_wback.sv \
  $(RTL)/kvr_sched_verdict.sv \
  $(RTL)/kvr_sched.sv \
  $(CURDIR)/tb_kvr_sched.sv

.PHONY: test build clean

# =============================================================================
# Builds
# =============================================================================

build: $(foreach z,$(ZMAXES),$(BUILD)/z$(z)/tb)

$(BUILD)/z%/tb: $(SOURCES)
	@mkdir -p $(@D)
	@verilator $(VERILATOR_FLAGS) $(COV_FLAGS) +define+KVR_ZMAX=$* -Mdir $(@D) -o tb $(SOURCES) \
	  > $(@D)/build.log 2>&1 || (tail -n 30 $(@D)/build.log; exit 1)

# =============================================================================
# Runs
# =============================================================================

# A run that crashes, trips an assertion or prints no summary line counts as
# one failure.
test: build
	@passed=0; failed=0; \
	for run in $(RUNS); do \
	  IFS=: read -r zmax name seed chk flip extra <<< "$$run"; \
	  tag="z$$zmax $$name seed $$seed"; \
	  log=$(BUILD)/z$$zmax/$$name-$$seed.log; \
	  $(BUILD)/z$$zmax/tb +verilator+rand+reset+2 +verilator+seed+$$seed +test=$$name +seed=$$seed \
	    +chk_latency=$$chk +flip_latency=$$flip $${extra//+/ +} \
	    $(call COV_FILE,$${log%.log}.dat) > $$log 2>&1; \
	    $(if $(COVERAGE),if [ ! -s $${log%.log}.dat ]; then echo "$$tag: no coverage data"; failed=$$((failed + 1)); fi;) \
	  line=$$(grep -E '^[0-9]+ passed, [0-9]+ failed$$' $$log | tail -n 1); \
	  grep -E '^perf:' $$log || true; \
	  if [ -n "$$line" ]; then \
	    echo "$$tag: $$line"; \
	    passed=$$((passed + $${line%% passed*})); \
	    run_failed=$${line##*, }; failed=$$((failed + $${run_failed%% failed})); \
	    if grep -qE 'Assertion failed|%Error' $$log; then \
	      echo "$$tag: assertion or runtime error, see $$log"; \
	      failed=$$((failed + 1)); \
	    fi; \
	  else \
	    echo "$$tag: no result, see $$log"; \
	    failed=$$((failed + 1)); \
	  fi; \
	done; \
	echo "$$passed passed, $$failed failed"; \
	test $$failed -eq 0

clean:
	rm -rf $(BUILD)
