# -----------------------------------------------------------------------------
# Makefile : Kinvara-BPS metric and window unit testbenches
# -----------------------------------------------------------------------------

HERE    := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
ROOT    := $(abspath $(HERE)/../../..)
RTL     := $(ROOT)/rtl
BUILD   ?= $(ROOT)/build/unit
PYTHON  ?= python3
SEED    ?= 1
JOBS    ?= 2
TIMEOUT ?= 300

# COVERAGE=1 instruments the RTL and binds the unit cover points, and each
# case writes cov.dat beside its log. A case without its data file fails.
COVERAGE  ?=
COV_FLAGS  = $(if $(COVERAGE),--coverage-line --coverage-user $(ROOT)/dv/coverage/cov.vlt \
               $(ROOT)/dv/coverage/kvr_bps_$(1)_cover.sv)
COV_FILE   = $(if $(COVERAGE),+verilator+coverage+file+$(1))

# Builds named b<B>_g<G>_w<SampleWidth>_d<DistWidth>_n<MaxHalfWindow>
DEFAULT       := b32_g8_w8_d6_n31
METRIC_BUILDS := $(DEFAULT) b16_g8_w8_d6_n31 b32_g8_w10_d6_n31
WINDOW_BUILDS := $(DEFAULT) b16_g8_w8_d6_n31 b32_g8_w8_d7_n31

# Planted faults as name:unit:build:file:edit. Each edit changes one line of a
# copy of the unit in the build folder, and at least one case must then fail.
FAULTS := \
  'dist_shift:metric:$(DEFAULT):kvr_bps_metric_pol.sv:s/dist_shift(Cfg)/(dist_shift(Cfg)+1)/' \
  'rot_width:metric:$(DEFAULT):kvr_bps_metric_pol.sv:s/rot_w(Cfg)/(rot_w(Cfg)-1)/' \
  'sum_width:window:b32_g8_w8_d7_n31:kvr_bps_window.sv:s/sum_w(Cfg)/(sum_w(Cfg)-1)/' \
  'history_depth:window:$(DEFAULT):kvr_bps_window.sv:s/hist_slots(Cfg)/(hist_slots(Cfg)>>1)/'

field = $(patsubst $(1)%,%,$(filter $(1)%,$(subst _, ,$(2))))

# Design warnings belong to lint, so they do not stop a testbench build
VERILATOR_FLAGS := --binary --timing --assert -Wall -Wno-fatal -Werror-USERFATAL --timescale 1ns/1ps \
  --x-assign unique --x-initial unique -j $(JOBS)

COMMON_SOURCES := $(HERE)/kvr_bps_unit.f $(HERE)/tb.vlt $(HERE)/tb_kvr_bps_unit.svh \
  $(wildcard $(RTL)/kvr_bps_pkg.sv $(RTL)/kvr_bps_trig_pkg.sv $(RTL)/kvr_bps_typedef.svh \
             $(RTL)/kvr_ram_*.sv) \
  $(if $(COVERAGE),$(wildcard $(ROOT)/dv/coverage/cov.vlt $(ROOT)/dv/coverage/kvr_bps_*_cover.sv))

unit_sources = $(sort $(wildcard $(RTL)/kvr_bps_$(1).sv $(RTL)/kvr_bps_$(1)_*.sv))

defines = +define+KVR_BPS_PHASES=$(call field,b,$(1)) \
  +define+KVR_BPS_PER_CYCLE=$(call field,g,$(1)) \
  +define+KVR_BPS_SAMPLE_WIDTH=$(call field,w,$(1)) \
  +define+KVR_BPS_DIST_WIDTH=$(call field,d,$(1)) \
  +define+KVR_BPS_HALF_WINDOW=$(call field,n,$(1))

# verilate(unit, build, folder, unit sources)
verilate = verilator $(VERILATOR_FLAGS) $(call defines,$(2)) \
  --top-module tb_kvr_bps_$(1) -Mdir $(3) -o tb \
  $(HERE)/tb.vlt -F $(HERE)/kvr_bps_unit.f $(4) $(HERE)/$(1)/tb_kvr_bps_$(1).sv \
  $(call COV_FLAGS,$(1)) > $(3)/build.log 2>&1

.PHONY: test faults fault-build clean

# =============================================================================
# Testbench builds, one folder per unit and build
# =============================================================================

define unit_rules
$(BUILD)/$(1)/%/tb: $(COMMON_SOURCES) $(call unit_sources,$(1)) $(HERE)/$(1)/tb_kvr_bps_$(1).sv
	@mkdir -p $$(@D)
	@echo "build: $(1) $$*"
	@$$(call verilate,$(1),$$*,$$(@D),$(call unit_sources,$(1))) \
	  || { tail -20 $$(@D)/build.log; rm -f $$@; exit 1; }
endef

$(eval $(call unit_rules,metric))
$(eval $(call unit_rules,window))

# =============================================================================
# Cases
# =============================================================================

# run_cases(unit, build, binary, tag) prints one line per case and adds to
# the shell counters passed and failed. A case without a PASS line fails.
define run_cases
for case in $$($(PYTHON) $(HERE)/$(1)/gen.py --config $(2) --list); do \
  out=$$(dirname $(3))/$$case; rm -rf $$out; mkdir -p $$out; \
  if ! $(PYTHON) $(HERE)/$(1)/gen.py --config $(2) --case $$case --seed $(SEED) \
      --out $$out > $$out/gen.log 2>&1; then \
    echo "$(4) FAIL $$case: generator error, see $$out/gen.log"; \
    failed=$$((failed + 1)); continue; \
  fi; \
  timeout $(TIMEOUT) $(3) +case=$$case +dir=$$out +seed=$(SEED) \
    +verilator+seed+$(SEED) +verilator+rand+reset+2 $(call COV_FILE,$$out/cov.dat) \
    > $$out/run.log 2>&1; \
  status=$$?; \
  line=$$(grep -E '^(PASS|FAIL) ' $$out/run.log | tail -n 1); \
  $(if $(COVERAGE),if [ ! -s $$out/cov.dat ]; then status=1; line="FAIL $$case: no coverage data"; fi;) \
  if [ $$status -eq 0 ] && [ "$${line%% *}" = PASS ]; then \
    echo "$(4) $$line"; passed=$$((passed + 1)); \
  else \
    error=$$(grep -m 1 -oE '(%Error|%Fatal).*' $$out/run.log | cut -c 1-100); \
    echo "$(4) $${line:-FAIL $$case: no result, exit $$status ($$error)}, see $$out/run.log"; \
    failed=$$((failed + 1)); \
  fi; \
done
endef

test:
	@passed=0; failed=0; \
	for config in $(METRIC_BUILDS); do \
	  if $(MAKE) --no-print-directory -s -f $(HERE)/Makefile $(BUILD)/metric/$$config/tb; then \
	    $(call run_cases,metric,$$config,$(BUILD)/metric/$$config/tb,metric $$config); \
	  else \
	    echo "metric $$config: build failed, see $(BUILD)/metric/$$config/build.log"; \
	    failed=$$((failed + 1)); \
	  fi; \
	done; \
	for config in $(WINDOW_BUILDS); do \
	  if $(MAKE) --no-print-directory -s -f $(HERE)/Makefile $(BUILD)/window/$$config/tb; then \
	    $(call run_cases,window,$$config,$(BUILD)/window/$$config/tb,window $$config); \
	  else \
	    echo "window $$config: build failed, see $(BUILD)/window/$$config/build.log"; \
	    failed=$$((failed + 1)); \
	  fi; \
	done; \
	echo "units: $$passed passed, $$failed failed"; \
	test $$failed -eq 0

# =============================================================================
# Planted faults
# =============================================================================

# The edit must hit exactly one line, so a fault that no longer applies is
# reported rather than run against the unchanged unit.
faults:
	@missed=0; \
	for fault in $(FAULTS); do \
	  name=$${fault%%:*}; rest=$${fault#*:}; unit=$${rest%%:*}; rest=$${rest#*:}; \
	  config=$${rest%%:*}; rest=$${rest#*:}; file=$${rest%%:*}; edit=$${rest#*:}; \
	  dir=$(BUILD)/fault/$$name; rm -rf $$dir; mkdir -p $$dir/rtl; \
	  cp $(RTL)/kvr_bps_$${unit}.sv $(RTL)/kvr_bps_$${unit}_*.sv $$dir/rtl/ 2>/dev/null; \
	  sed -i "$$edit" $$dir/rtl/$$file; \
	  changed=$$(diff $(RTL)/$$file $$dir/rtl/$$file | grep -c '^>'); \
	  if [ "$$changed" != 1 ]; then \
	    echo "fault $$name ($$unit, $$edit): changes $$changed lines, not applied"; \
	    missed=$$((missed + 1)); continue; \
	  fi; \
	  if ! $(MAKE) --no-print-directory -s -f $(HERE)/Makefile fault-build \
	      UNIT=$$unit CONFIG=$$config DIR=$$dir; then \
	    echo "fault $$name ($$unit, $$edit): build failed, see $$dir/build.log"; \
	    missed=$$((missed + 1)); continue; \
	  fi; \
	  passed=0; failed=0; \
	  $(call run_cases,$$unit,$$config,$$dir/tb,  $$unit $$config) > $$dir/cases.log; \
	  cat $$dir/cases.log; \
	  if [ $$failed -gt 0 ]; then \
	    echo "fault $$name ($$unit, $$edit): caught by $$failed of $$((passed + failed)) cases"; \
	  else \
	    echo "fault $$name ($$unit, $$edit): MISSED"; missed=$$((missed + 1)); \
	  fi; \
	done; \
	test $$missed -eq 0

fault-build:
	@$(call verilate,$(UNIT),$(CONFIG),$(DIR),$(wildcard $(DIR)/rtl/*.sv))

clean:
	rm -rf $(BUILD)/metric $(BUILD)/window $(BUILD)/fault
