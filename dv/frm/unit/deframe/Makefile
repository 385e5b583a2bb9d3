# -----------------------------------------------------------------------------
# Makefile : kvr_frm_deframe unit testbench
# -----------------------------------------------------------------------------

HERE    := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
ROOT    := $(abspath $(HERE)/../../../..)
RTL     := $(ROOT)/rtl
BUILD   ?= $(ROOT)/build/frm-unit/deframe
JOBS    ?= 2
TIMEOUT ?= 60

# The cases run for seconds, so the C++ is compiled without optimization
VERILATOR_FLAGS := --binary --timing --assert -Wall -Wno-fatal \
  --x-assign unique --x-initial unique -j $(JOBS) -I$(RTL) \
  -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"

# Builds named l<NumLanes>_m<LaneFrameWords>
BUILDS := l4_m256 l2_m256 l8_m256 l4_m1024

# Cases named <case>_s<seed>, each run in every build
RUNS := align_word_s1 align_word_s2

CASES := $(foreach build,$(BUILDS),$(addprefix $(build)/,$(RUNS)))

UNIT_SOURCES := $(RTL)/kvr_frm_pkg.sv $(RTL)/kvr_frm_deframe.sv
DEPENDS      := $(UNIT_SOURCES) $(RTL)/kvr_frm_typedef.svh $(HERE)/tb.vlt \
  $(HERE)/tb_kvr_frm_deframe.sv $(HERE)/Makefile

digits  = 0% 1% 2% 3% 4% 5% 6% 7% 8% 9%
field   = $(patsubst $(1)%,%,$(filter $(addprefix $(1),$(digits)),$(subst _, ,$(2))))
defines = +define+KVR_FRM_LANES=$(call field,l,$(1)) \
  +define+KVR_FRM_FRAME_WORDS=$(call field,m,$(1))
seed    = $(patsubst s%,%,$(lastword $(subst _, ,$(1))))
name    = $(patsubst %_s$(call seed,$(1)),%,$(1))

.PHONY: test clean FORCE

# =============================================================================
# Summary
# =============================================================================

# A case passes only with a PASS line, no assertion or runtime error and a
# zero exit status. A missing result counts as a failure.
test:
	@$(MAKE) --no-print-directory -f $(HERE)/Makefile -j$(JOBS) \
	  $(foreach case,$(CASES),$(BUILD)/$(case).result)
	@passed=0; failed=0; \
	for case in $(CASES); do \
	  line=$$(cat $(BUILD)/$$case.result 2>/dev/null); \
	  [ -n "$$line" ] || line="FAIL no result"; \
	  echo "$$case: $$line"; \
	  case "$$line" in PASS*) passed=$$((passed + 1));; *) failed=$$((failed + 1));; esac; \
	done; \
	echo "deframe: $$passed passed, $$failed failed"; \
	test $$failed -eq 0

# =============================================================================
# Builds
# =============================================================================

# A failed build leaves no binary, so its cases report it
$(BUILD)/%/tb: $(DEPENDS)
	@rm -rf $(@D)
	@mkdir -p $(@D)
	@echo "build: $*"
	@verilator $(VERILATOR_FLAGS) $(call defines,$*) --top-module tb_kvr_frm_deframe \
	  -Mdir $(@D)/obj -o ../tb $(HERE)/tb.vlt $(UNIT_SOURCES) $(HERE)/tb_kvr_frm_deframe.sv \
	  > $(@D)/build.log 2>&1 || rm -f $@

# =============================================================================
# Runs
# =============================================================================

.SECONDEXPANSION:
$(BUILD)/%.result: $(BUILD)/$$(*D)/tb FORCE
	@log=$(BUILD)/$*.log; rm -f $@ $$log; \
	if [ ! -x $(BUILD)/$(*D)/tb ]; then \
	  echo "FAIL build failed, see $(BUILD)/$(*D)/build.log" > $@; exit 0; \
	fi; \
	timeout $(TIMEOUT) $(BUILD)/$(*D)/tb +case=$(call name,$(*F)) +seed=$(call seed,$(*F)) \
	  +verilator+seed+$(call seed,$(*F)) +verilator+rand+reset+2 > $$log 2>&1; status=$$?; \
	line=$$(grep -E '^(PASS|FAIL) $(call name,$(*F))$$' $$log | tail -n 1); \
	if [ -z "$$line" ]; then \
	  echo "FAIL no result, exit status $$status, see $$log" > $@; \
	elif grep -qE 'Assertion failed|%Error' $$log; then \
	  echo "FAIL assertion or runtime error, see $$log" > $@; \
	elif [ $$status -ne 0 ]; then \
	  echo "FAIL exit status $$status, see $$log" > $@; \
	elif [ "$${line%% *}" = PASS ]; then \
	  echo "PASS $$(grep -E '^L [0-9]+,' $$log | sed 's/^.*: //')" > $@; \
	else \
	  echo "FAIL $$(grep -m 1 -E '^FAIL ' $$log), see $$log" > $@; \
	fi

FORCE:

clean:
	rm -rf $(BUILD)
