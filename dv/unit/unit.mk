# -----------------------------------------------------------------------------
# unit.mk : build and run rules shared by the unit testbenches
# -----------------------------------------------------------------------------

ROOT       := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
RTL        := $(ROOT)/rtl
BUILD      ?= $(ROOT)/build/unit/$(notdir $(CURDIR))
JOBS       ?= $(shell nproc)
BUILD_JOBS ?= 2

# Lines of a failed build's log shown in the summary
BUILD_LOG_LINES ?= 30

# COVERAGE=1 instruments the RTL, and each run writes a .dat file beside its
# log. A run without its data file counts as one failure.
COVERAGE  ?=
COV_FLAGS := --coverage-line --coverage-user $(ROOT)/dv/coverage/cov.vlt

VERILATOR_FLAGS := --binary --timing --assert -Wall -Wno-DECLFILENAME \
  --x-assign unique --x-initial unique -O2 -j $(BUILD_JOBS) -I$(RTL)

# Flags added by the caller, such as -Wno-fatal for a mutant copy
EXTRA_FLAGS ?=
VERILATOR_FLAGS += $(EXTRA_FLAGS)

# =============================================================================
# Builds and cases
# =============================================================================

# Each unit sets BUILDS, TOP, SOURCES and SEEDS after including this file.
# It can also set TOP_<build>, SOURCES_<build> and DEFINES_<build> for one
# build, its own CASES and case_args, the UNCOVERED builds, a TIMEOUT in
# seconds for each run and ECHO_LINES, a pattern of run log lines to show.
# Every use below is expanded late, so these settings take effect.

# Build names carry their configuration, as in z128_a8_w6
field   = $(patsubst $(1)%,%,$(filter $(addprefix $(1),0% 1% 2% 3% 4% 5% 6% 7% 8% 9%),$(subst _, ,$(2))))
defines = $(addprefix +define+KVR_ZMAX=,$(call field,z,$(1))) \
  $(addprefix +define+KVR_APP_WIDTH=,$(call field,a,$(1))) \
  $(addprefix +define+KVR_WEIGHT_WIDTH=,$(call field,w,$(1))) \
  $(DEFINES_$(1))
top     = $(or $(TOP_$(1)),$(TOP))
sources = $(or $(SOURCES_$(1)),$(SOURCES))
covered = $(if $(COVERAGE),$(filter-out $(UNCOVERED),$(1)))

# Cases named <build>/s<seed> by default
seed_cases = $(foreach build,$(1),$(addprefix $(build)/s,$(SEEDS)))
seed       = $(patsubst s%,%,$(lastword $(subst _, ,$(1))))
seed_args  = +verilator+rand+reset+2 +verilator+seed+$(call seed,$(1)) +seed=$(call seed,$(1))
case_args  = $(call seed_args,$(2))
CASES      = $(call seed_cases,$(BUILDS))
orphans    = $(filter-out $(addsuffix /%,$(BUILDS)),$(CASES))

.PHONY: test build clean FORCE

# =============================================================================
# Summary
# =============================================================================

# A failed build counts as one failure, and its cases are not run
test: build
	@$(MAKE) --no-print-directory -j$(JOBS) $(foreach case,$(CASES),$(BUILD)/$(case).result)
	@passed=0; failed=0; \
	for build in $(BUILDS); do \
	  test -x $(BUILD)/$$build/tb && continue; \
	  echo "$$build: build failed, see $(BUILD)/$$build/build.log"; \
	  tail -n $(BUILD_LOG_LINES) $(BUILD)/$$build/build.log; \
	  failed=$$((failed + 1)); \
	done; \
	for case in $(CASES); do \
	  test -x $(BUILD)/$${case%%/*}/tb || continue; \
	  { read run_passed run_failed note < $(BUILD)/$$case.result; } 2>/dev/null \
	    || { run_passed=0; run_failed=1; note="(no result)"; }; \
	  echo "$$case: $$run_passed passed, $$run_failed failed$${note:+ $$note}"; \
	  $(if $(ECHO_LINES),grep -E '$(ECHO_LINES)' $(BUILD)/$$case.log;) \
	  passed=$$((passed + run_passed)); failed=$$((failed + run_failed)); \
	done; \
	echo "$$passed passed, $$failed failed"; \
	test $$failed -eq 0

# =============================================================================
# Builds
# =============================================================================

build:
	$(if $(strip $(CASES)),,$(error no cases))
	$(if $(orphans),$(error cases without a build: $(orphans)))
	@$(MAKE) --no-print-directory -j$(JOBS) $(foreach build,$(BUILDS),$(BUILD)/$(build)/tb)

# The folder is cleared first so that a failed build leaves no old binary
$(BUILD)/%/tb: FORCE
	@rm -rf $(@D)
	@mkdir -p $(@D)
	@verilator $(VERILATOR_FLAGS) $(if $(call covered,$*),$(COV_FLAGS)) $(call defines,$*) \
	  --top-module $(call top,$*) -Mdir $(@D) -o tb $(call sources,$*) \
	  > $(@D)/build.log 2>&1 || rm -f $@

# =============================================================================
# Runs
# =============================================================================

# Each case writes its passed and failed counts and a note. A run with no
# summary line counts as one failure, and an assertion, a runtime error, a
# non-zero exit or missing coverage data adds one.
$(BUILD)/%.result: FORCE
	@log=$(BUILD)/$*.log; dat=$(BUILD)/$*.dat; \
	rm -f $@ $$log $$dat; \
	test -x $(BUILD)/$(*D)/tb || exit 0; \
	$(if $(TIMEOUT),timeout $(TIMEOUT)) $(BUILD)/$(*D)/tb $(call case_args,$(*D),$(*F)) \
	  $(if $(call covered,$(*D)),+verilator+coverage+file+$$dat) > $$log 2>&1; status=$$?; \
	line=$$(grep -E '^[0-9]+ passed, [0-9]+ failed$$' $$log | tail -n 1); \
	if [ -z "$$line" ]; then \
	  run_passed=0; run_failed=1; note="(no result in $$log)"; \
	else \
	  run_passed=$${line%% passed*}; run_failed=$${line##*, }; run_failed=$${run_failed%% failed}; \
	  note=""; \
	  if grep -qE 'Assertion failed|%Error' $$log; then \
	    run_failed=$$((run_failed + 1)); note="(assertion or runtime error in $$log)"; \
	  elif [ $$status -ne 0 ]; then \
	    run_failed=$$((run_failed + 1)); note="(exit status $$status in $$log)"; \
	  fi; \
	fi; \
	$(if $(call covered,$(*D)),if [ ! -s $$dat ]; then \
	  run_failed=$$((run_failed + 1)); note="$$note (no coverage data)"; fi;) \
	echo "$$run_passed $$run_failed $$note" > $@

FORCE:

clean:
	rm -rf $(BUILD)
