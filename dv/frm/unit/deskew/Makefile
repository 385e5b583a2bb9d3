# -----------------------------------------------------------------------------
# Makefile : kvr_frm_deskew unit testbench and lint
# -----------------------------------------------------------------------------

HERE    := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
ROOT    := $(abspath $(HERE)/../../../..)
RTL     := $(ROOT)/rtl
BUILD   ?= $(ROOT)/build/frm-unit/deskew
JOBS    ?= 2
TIMEOUT ?= 60

# The cases run for seconds, so the C++ is compiled without optimization,
# which halves the build time
VERILATOR_FLAGS := --binary --timing --assert -Wall -Wno-fatal \
  --x-assign unique --x-initial unique -j $(JOBS) -I$(RTL) \
  -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"

# Builds named l<NumLanes>_m<LaneFrameWords>_d<DeskewDepth>. Those ending in
# _macros map the stores as synthesis does, to a register-file tile at a depth
# of 128, a forced register file at 64 and flops at 8.
BUILDS := l4_m1024_d128_macros l2_m256_d64 l8_m256_d64_macros l3_m32_d8_macros

# Cases named <case>_s<seed>, each run in every build
RUNS := orders_s1 skew_zero_s2 skew_limit_s3 skew_over_s4 gaps_s5 gaps_s6 \
  lock_loss_s7 number_change_s8 flag_mismatch_s9 overflow_s10 enable_s11 reset_s12 \
  straddle_s13 reset_edge_s14 spread_s15

CASES := $(foreach build,$(BUILDS),$(addprefix $(build)/,$(RUNS)))

RAM_SOURCES   := $(addprefix $(RTL)/,kvr_ram_pkg.sv kvr_ram_1r1w.sv)
MACRO_SOURCES := $(addprefix $(RTL)/,kvr_ram_tiled.sv kvr_ram_flops.sv kvr_ram_macro.sv \
  kvr_icg.sv) $(wildcard $(ROOT)/dv/macros/*.sv)
UNIT_SOURCES  := $(RTL)/kvr_frm_pkg.sv $(RAM_SOURCES) $(RTL)/kvr_frm_deskew.sv
DEPENDS       := $(UNIT_SOURCES) $(MACRO_SOURCES) $(RTL)/kvr_frm_typedef.svh \
  $(HERE)/tb.vlt $(HERE)/tb_kvr_frm_deskew.sv $(HERE)/Makefile

macros  = $(filter macros,$(subst _, ,$(1)))
digits  = 0% 1% 2% 3% 4% 5% 6% 7% 8% 9%
field   = $(patsubst $(1)%,%,$(filter $(addprefix $(1),$(digits)),$(subst _, ,$(2))))
defines = +define+KVR_FRM_LANES=$(call field,l,$(1)) \
  +define+KVR_FRM_FRAME_WORDS=$(call field,m,$(1)) \
  +define+KVR_FRM_DESKEW_DEPTH=$(call field,d,$(1)) \
  $(if $(call macros,$(1)),+define+KVR_USE_MACROS)
sources = $(HERE)/tb.vlt $(UNIT_SOURCES) $(if $(call macros,$(1)),$(MACRO_SOURCES)) \
  $(HERE)/tb_kvr_frm_deskew.sv
seed    = $(patsubst s%,%,$(lastword $(subst _, ,$(1))))
name    = $(patsubst %_s$(call seed,$(1)),%,$(1))

.PHONY: test lint faults clean FORCE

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
	echo "deskew: $$passed passed, $$failed failed"; \
	test $$failed -eq 0

# =============================================================================
# Builds
# =============================================================================

# A failed build leaves no binary, so its cases report it
$(BUILD)/%/tb: $(DEPENDS)
	@rm -rf $(@D)
	@mkdir -p $(@D)
	@echo "build: $*"
	@verilator $(VERILATOR_FLAGS) $(call defines,$*) --top-module tb_kvr_frm_deskew \
	  -Mdir $(@D)/obj -o ../tb $(call sources,$*) > $(@D)/build.log 2>&1 || rm -f $@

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

# =============================================================================
# Lint
# =============================================================================

LINT_SOURCES := $(UNIT_SOURCES) $(MACRO_SOURCES) $(HERE)/kvr_frm_deskew_lint.sv

lint:
	@set -e; for lanes in 2 3 4 5 8; do \
	  echo "lint: verilator and slang, L $$lanes"; \
	  verilator --lint-only --quiet -Wall -I$(RTL) +define+KVR_FRM_LANES=$$lanes \
	    $(RTL)/kvr_frm_lint.vlt $(LINT_SOURCES) --top-module kvr_frm_deskew_lint; \
	  slang -q -I $(RTL) -DKVR_FRM_LANES=$$lanes $(LINT_SOURCES) --top kvr_frm_deskew_lint; \
	done; \
	for depth in 8 64 128; do \
	  echo "lint: verilator and slang, macros at DeskewDepth $$depth"; \
	  verilator --lint-only --quiet -Wall -I$(RTL) +define+KVR_USE_MACROS \
	    +define+KVR_FRM_DESKEW_DEPTH=$$depth $(RTL)/kvr_frm_lint.vlt $(LINT_SOURCES) \
	    --top-module kvr_frm_deskew_lint; \
	  slang -q -I $(RTL) -DKVR_USE_MACROS -DKVR_FRM_DESKEW_DEPTH=$$depth $(LINT_SOURCES) \
	    --top kvr_frm_deskew_lint; \
	done
	@echo "lint: clean"

# =============================================================================
# Planted faults
# =============================================================================

# Each fault edits one line of a copy of the unit, and at least one case of
# the fault build must then fail. An edit that no longer applies is reported.
FAULT_BUILD := l4_m256_d64
FAULTS := \
  'skew_limit:s@(Depth / 2)@(Depth / 2 + 1)@' \
  'lane_map:s@lane_map_q\[lane\]\[number\]@lane_map_q[number][lane]@' \
  'flag_check:s@read_q && |row_flags@read_q \&\& \&row_flags@' \
  'overflow:s@|(full & word_valid)@|(full \& word_valid \& ~full)@' \
  'number_hold:s@(engaged ? numbers_kept : &numbers_covered)@\&numbers_covered@' \
  'number_check:s@: &numbers_covered)@: |numbers_covered)@' \
  'soft_reset:s@align_loss = enable_i && aligned_q@align_loss = aligned_q@' \
  'read_empty:s@(read ? holds_two\[lane\] : avail_q\[lane\])@avail_q[lane]@' \
  'row_drop:s@row_valid_q <= read_q && !flush@row_valid_q <= read_q@' \
  'retry:s@started_q <= flush ? .0 : started_q | write@started_q <= started_q | write@' \
  'skew_capture:s@skew_q <= wr_ptr_q@skew_q <= wr_ptr_next@' \
  'attempt_start:s@armed \&\& (attempt_q || .*);@armed;@' \
  'lane_zero_count:s@(zero_row \&\& zero_seen_q)@zero_row@'

faults:
	@missed=0; \
	for fault in $(FAULTS); do \
	  name=$${fault%%:*}; edit=$${fault#*:}; dir=$(BUILD)/fault/$$name; \
	  rm -rf $$dir; mkdir -p $$dir; \
	  sed "$$edit" $(RTL)/kvr_frm_deskew.sv > $$dir/kvr_frm_deskew.sv; \
	  changed=$$(diff $(RTL)/kvr_frm_deskew.sv $$dir/kvr_frm_deskew.sv | grep -c '^>'); \
	  if [ "$$changed" != 1 ]; then \
	    echo "fault $$name: changes $$changed lines, not applied"; \
	    missed=$$((missed + 1)); continue; \
	  fi; \
	  if ! verilator $(VERILATOR_FLAGS) $(call defines,$(FAULT_BUILD)) \
	      --top-module tb_kvr_frm_deskew -Mdir $$dir/obj -o ../tb $(HERE)/tb.vlt \
	      $(RTL)/kvr_frm_pkg.sv $(RAM_SOURCES) $$dir/kvr_frm_deskew.sv \
	      $(HERE)/tb_kvr_frm_deskew.sv > $$dir/build.log 2>&1; then \
	    echo "fault $$name: build failed, see $$dir/build.log"; \
	    missed=$$((missed + 1)); continue; \
	  fi; \
	  caught=""; \
	  for run in $(RUNS); do \
	    case=$${run%_s*}; seed=$${run##*_s}; \
	    timeout $(TIMEOUT) $$dir/tb +case=$$case +seed=$$seed +verilator+seed+$$seed \
	      +verilator+rand+reset+2 > $$dir/$$run.log 2>&1; \
	    if ! grep -qE "^PASS $$case\$$" $$dir/$$run.log \
	        || grep -qE 'Assertion failed|%Error' $$dir/$$run.log; then \
	      caught="$$caught $$run"; \
	    fi; \
	  done; \
	  if [ -n "$$caught" ]; then \
	    echo "fault $$name: caught by$$caught"; \
	  else \
	    echo "fault $$name: MISSED"; missed=$$((missed + 1)); \
	  fi; \
	done; \
	test $$missed -eq 0

clean:
	rm -rf $(BUILD)
