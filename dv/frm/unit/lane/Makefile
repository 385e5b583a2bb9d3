# -----------------------------------------------------------------------------
# Makefile : unit testbench and lint of the receive lane
# -----------------------------------------------------------------------------

HERE    := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
ROOT    := $(abspath $(HERE)/../../../..)
RTL     := $(ROOT)/rtl
BUILD   ?= $(ROOT)/build/frm-unit/lane
PYTHON  ?= python3
SEED    ?= 1
JOBS    ?= 2
TIMEOUT ?= 120

# Builds named m<LaneFrameWords>, each with its cases and BER case length
BUILDS       ?= m256 m1024
CASES_m256   := offsets gaps errors_verify errors_locked misses false_pattern marker ber \
                enable reset
CASES_m1024  := offsets gaps errors_locked misses ber enable
FRAMES_m256  := 200
FRAMES_m1024 := 60

VERILATOR_FLAGS := --binary --timing --assert -Wall -Wno-fatal --timescale 1ns/1ps \
  --x-assign unique --x-initial unique -j $(JOBS) -I$(RTL)

# A planted fault builds from an edited copy of the unit
LANE_RTL ?= $(RTL)/kvr_frm_lane.sv

SOURCES := $(HERE)/tb.vlt $(RTL)/kvr_frm_pkg.sv $(LANE_RTL) $(HERE)/tb_kvr_frm_lane.sv

LINT_SOURCES := $(RTL)/kvr_frm_pkg.sv $(RTL)/kvr_frm_lane.sv $(HERE)/kvr_frm_lane_lint.sv

BINARIES := $(foreach build,$(BUILDS),$(BUILD)/$(build)/tb)
RESULTS  := $(foreach build,$(BUILDS),$(patsubst %,$(BUILD)/$(build)/%/result,$(CASES_$(build))))

build_of = $(firstword $(subst /, ,$(1)))

.PHONY: test faults lint clean FORCE

# =============================================================================
# Summary
# =============================================================================

# A case without a result line, including one whose build failed, fails
test:
	@rm -f $(RESULTS)
	@$(MAKE) --no-print-directory -k -j$(JOBS) -f $(HERE)/Makefile $(BINARIES) || true
	@$(MAKE) --no-print-directory -k -j$(JOBS) -f $(HERE)/Makefile $(RESULTS) || true
	@passed=0; failed=0; \
	for result in $(RESULTS); do \
	  line=$$(cat $$result 2>/dev/null); \
	  echo "$${line:-FAIL $$result: no result}"; \
	  case "$$line" in \
	    *" PASS "*) passed=$$((passed + 1));; \
	    *) failed=$$((failed + 1));; \
	  esac; \
	done; \
	echo "lane: $$passed passed, $$failed failed"; \
	test $$failed -eq 0

# =============================================================================
# Builds
# =============================================================================

# The folder is cleared first so that a failed build leaves no old binary
$(BUILD)/%/tb: $(SOURCES) $(RTL)/kvr_frm_typedef.svh
	@rm -rf $(@D)
	@mkdir -p $(@D)
	@echo "build: $*"
	@verilator $(VERILATOR_FLAGS) +define+KVR_FRM_FRAME_WORDS=$(patsubst m%,%,$*) \
	  --top-module tb_kvr_frm_lane -Mdir $(@D) -o tb $(SOURCES) > $(@D)/build.log 2>&1 \
	  || { tail -n 20 $(@D)/build.log; rm -f $@; exit 1; }

# =============================================================================
# Cases
# =============================================================================

# Any assertion, runtime error or non-zero exit fails the case
$(BUILD)/%/result: FORCE
	@build=$(call build_of,$*); name=$(notdir $*); dir=$(@D); \
	rm -rf $$dir; mkdir -p $$dir; \
	if [ ! -x $(BUILD)/$$build/tb ]; then \
	  echo "$$build FAIL $$name: build failed, see $(BUILD)/$$build/build.log" > $@; exit 0; \
	fi; \
	if ! $(PYTHON) $(HERE)/lane_ref.py --case $$name --frame-words $${build#m} \
	    --frames $(FRAMES_$(call build_of,$*)) --seed $(SEED) --out $$dir > $$dir/gen.log 2>&1; then \
	  echo "$$build FAIL $$name: generator error, see $$dir/gen.log" > $@; exit 0; \
	fi; \
	timeout $(TIMEOUT) $(BUILD)/$$build/tb +case=$$name +dir=$$dir +verilator+seed+$(SEED) \
	  +verilator+rand+reset+2 > $$dir/run.log 2>&1; status=$$?; \
	line=$$(grep -E '^(PASS|FAIL) ' $$dir/run.log | tail -n 1); \
	if grep -qE '%Error|%Fatal|Assertion failed' $$dir/run.log; then \
	  echo "$$build FAIL $$name: assertion or runtime error, see $$dir/run.log" > $@; \
	elif [ $$status -ne 0 ] || [ "$${line%% *}" != PASS ]; then \
	  echo "$$build $${line:-FAIL $$name: no result, exit $$status}, see $$dir/run.log" > $@; \
	else \
	  echo "$$build $$line" > $@; \
	fi

FORCE:

# =============================================================================
# Planted faults
# =============================================================================

# Each fault is name:edit. The edit must change exactly one line of a copy of
# the unit, and at least one case of the M = 256 build must then fail.
FAULTS := \
  'tolerance:s/return counts\[0\] <= MaxErrors/return counts[0] < MaxErrors/' \
  'saturation:s/(sum > {1.b0, Saturated}) ? Saturated : CountWidth.(sum)/CountWidth'"'"'(sum)/' \
  'lock_misses:s/MissWidth.(LockMisses - 1)/MissWidth'"'"'(LockMisses - 2)/' \
  'highest_offset:s/picks\[2\*index\].hit ?/!picks[2*index+1].hit ?/' \
  'verify_once:s/end else if (lane_q.seen) begin/end else if (1'"'"'b1) begin/' \
  'count_cycles:s/search_valid_q <= take \&\& primed_q/search_valid_q <= enable_i \&\& primed_q/' \
  'first_row:s/lane_d.row    = FirstRow + 1.b1;/lane_d.row    = FirstRow;/' \
  'frame_length:s/RowWidth.(FrameWords - 1)/RowWidth'"'"'(FrameWords - 2)/' \
  'align_from_match:s/LaneLocked \&\& frame_start;/LaneLocked \&\& frame_start \&\& search_found_q;/' \
  'number_once:s/(lane_q.pending_valid \&\& marker_lane == pending_q)/lane_q.pending_valid/' \
  'number_range:s/lane_q.number_valid \&\& lane_q.number < number_t.(MaxLanes)/lane_q.number_valid/' \
  'marker_check:s/marker_lane == ~marker_lane_n/marker_lane != marker_lane_n/'

faults:
	@missed=0; \
	for fault in $(FAULTS); do \
	  name=$${fault%%:*}; edit=$${fault#*:}; dir=$(BUILD)/fault/$$name; \
	  rm -rf $$dir; mkdir -p $$dir; \
	  sed "$$edit" $(RTL)/kvr_frm_lane.sv > $$dir/kvr_frm_lane.sv; \
	  changed=$$(diff $(RTL)/kvr_frm_lane.sv $$dir/kvr_frm_lane.sv | grep -c '^>'); \
	  if [ "$$changed" != 1 ]; then \
	    echo "fault $$name: changes $$changed lines, not applied"; missed=$$((missed + 1)); continue; \
	  fi; \
	  if $(MAKE) --no-print-directory -f $(HERE)/Makefile test BUILD=$$dir BUILDS=m256 \
	      LANE_RTL=$$dir/kvr_frm_lane.sv > $$dir/cases.log 2>&1; then \
	    echo "fault $$name: MISSED"; missed=$$((missed + 1)); \
	  else \
	    echo "fault $$name: caught, $$(grep -c ' FAIL ' $$dir/cases.log) cases failed"; \
	  fi; \
	done; \
	test $$missed -eq 0

# =============================================================================
# Lint of the unit alone
# =============================================================================

lint:
	@echo "lint: verilator kvr_frm_lane"
	@verilator --lint-only -Wall -I$(RTL) $(HERE)/tb.vlt $(LINT_SOURCES) \
	  --top-module kvr_frm_lane_lint
	@echo "lint: slang kvr_frm_lane"
	@slang -q -I$(RTL) $(LINT_SOURCES) --top kvr_frm_lane_lint
	@echo "lint: clean"

clean:
	rm -rf $(BUILD)
