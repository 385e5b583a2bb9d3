# -----------------------------------------------------------------------------
# Makefile : Kinvara-FRM model tests and top-level case runs
# -----------------------------------------------------------------------------

ROOT       := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
FRM        := $(ROOT)/dv/frm
BUILD      ?= $(ROOT)/build/frm
PYTHON     ?= python3
JOBS       ?= 4
BUILD_JOBS ?= 2
SEED       ?= 1
TIMEOUT    ?= 1200

RTL_F      := $(ROOT)/rtl/kvr_frm_top.f
CHECK      := $(PYTHON) $(FRM)/model/kvr_frm_check.py
SOURCES    := $(wildcard $(ROOT)/rtl/kvr_frm_*.sv $(ROOT)/rtl/kvr_frm_*.svh $(ROOT)/rtl/kvr_ram_*.sv) \
              $(RTL_F) $(wildcard $(FRM)/tb/*.sv $(FRM)/tb/*.svh $(FRM)/tb/*.f $(FRM)/tb/*.vlt) \
              $(ROOT)/dv/tb/kvr_tb_pkg.sv $(ROOT)/dv/tb/kvr_axil_master.sv

# Builds named l<NumLanes>_m<LaneFrameWords>_d<DeskewDepth>
MAIN       := l4_m256_d64
DEFAULT    := l4_m1024_d128
PARAMS     := l2_m256_d64 l8_m256_d64 l4_m4096_d128

# Runs named <build>~<case>[~<plusarg>~<value>]
OFFSETS    := $(foreach o,0 1 2 3 4 5 6 7,$(MAIN)~offsets~offset_base~$(o))
ORDERS     := $(foreach p,$(shell seq 0 23),$(MAIN)~lane_order~perm~$(p))
CASES      := link_basic loopback max_skew skew_beyond gaps alignment_errors fec_overwrite \
              far_reset far_toggle switch_basic refuse_timeout late_accept refused_writes \
              rewrite_unaligned countdown_unread all_rows underrun_overflow reset_mid enables_mid line_errors \
              switch_many order_table_check order_switch_boundary order_status_clear \
              order_counter_clear order_enable_transfer order_read_write irq_level access_after_reset \
              reset_in_countdown rx_enable_in_countdown
# Cases that need the default frame: P up to 900, skews up to 40 words
LONG_CASES := stale_accept_after_enable stale_refuse_after_enable accept_before_timeout \
              startup_skew reset_one_edge reset_stale_accept reset_stale_refuse
# Lanes spread evenly over the frame at L = 8
SPREAD     := l8_m512_d128
RATE_RUNS  := $(foreach s,1 2 3 4,$(DEFAULT)~line_error_rate~line_seed~$(s))
TEST_RUNS  := $(foreach c,$(CASES),$(MAIN)~$(c)) $(OFFSETS) $(ORDERS) $(DEFAULT)~link_basic \
              $(foreach c,$(LONG_CASES),$(DEFAULT)~$(c)) $(RATE_RUNS) $(SPREAD)~skew_spread
PARAM_RUNS := $(foreach b,$(PARAMS),$(b)~link_basic $(b)~switch_basic) l8_m256_d64~skew_spread
PERF_RUNS  := $(foreach p,1020 765 127,$(DEFAULT)~perf~rows~$(p))

# Short list that the mutant copies run
QUICK_RUNS := $(foreach c,link_basic alignment_errors far_toggle switch_basic refuse_timeout \
                refused_writes all_rows underrun_overflow enables_mid,$(MAIN)~$(c)) \
              $(MAIN)~lane_order~perm~13

VERILATOR_FLAGS := --binary --timing --assert -Wall -Wno-fatal -Werror-USERFATAL \
                   --x-assign unique --x-initial unique --timescale 1ns/1ps \
                   --top-module kvr_frm_tb -j $(BUILD_JOBS) \
                   --output-split 20000 --output-split-cfuncs 500

part  = $(word $(1),$(subst ~, ,$(2)))
field = $(patsubst $(1)%,%,$(filter $(1)%,$(subst _, ,$(2))))
builds_of = $(sort $(foreach r,$(1),$(call part,1,$(r))))

.PHONY: test params perf runs quick

# =============================================================================
# Verilator models, one folder per build
# =============================================================================

$(BUILD)/%/Vkvr_frm_tb: $(SOURCES)
	@mkdir -p $(BUILD)/$*
	@echo "build: $*"
	@verilator $(VERILATOR_FLAGS) \
	  +define+KVR_FRM_LANES=$(call field,l,$*) \
	  +define+KVR_FRM_FRAME_WORDS=$(call field,m,$*) \
	  +define+KVR_FRM_DESKEW_DEPTH=$(call field,d,$*) \
	  -Mdir $(BUILD)/$* -o Vkvr_frm_tb -I$(FRM)/tb \
	  $(FRM)/tb/kvr_frm_tb.vlt -F $(RTL_F) -F $(FRM)/tb/kvr_frm_tb.f \
	  > $(BUILD)/$*/build.log 2>&1 \
	  || { tail -40 $(BUILD)/$*/build.log; echo "build: $* failed"; exit 1; }

# =============================================================================
# Case runs: the simulation must end clean and the model must agree
# =============================================================================

$(BUILD)/runs/%.ok:
	@dir=$(BUILD)/runs/$*; rm -rf $$dir; mkdir -p $$dir; \
	plusarg=$(if $(call part,3,$*),+$(call part,3,$*)=$(call part,4,$*)); \
	timeout $(TIMEOUT) $(BUILD)/$(call part,1,$*)/Vkvr_frm_tb +case=$(call part,2,$*) \
	  +trace=$$dir +seed=$(SEED) +verilator+seed+$(SEED) +verilator+rand+reset+2 $$plusarg \
	  > $$dir/sim.log 2>&1; \
	if ! grep -q '^SIM-PASS' $$dir/sim.log; then \
	  echo "FAIL $*: simulation"; grep -m5 'FAIL\|Error\|Assertion' $$dir/sim.log; exit 1; fi; \
	if ! timeout $(TIMEOUT) $(CHECK) $$dir > $$dir/check.log 2>&1; then \
	  echo "FAIL $*: model"; tail -3 $$dir/check.log; exit 1; fi; \
	echo "PASS $*"; touch $@

# Every run of a list, then one closing count
define run_list
	@rm -f $(addprefix $(BUILD)/runs/,$(addsuffix .ok,$(1)))
	@$(MAKE) --no-print-directory -k -j$(JOBS) -f $(FRM)/Makefile BUILD=$(BUILD) \
	  $(addprefix $(BUILD)/runs/,$(addsuffix .ok,$(1))) || true
	@passed=0; failed=0; for r in $(1); do \
	  if [ -f $(BUILD)/runs/$$r.ok ]; then passed=$$((passed+1)); else failed=$$((failed+1)); fi; \
	done; echo "frm: $$passed passed, $$failed failed"; [ $$failed -eq 0 ]
endef

# Lock time of section 13, from the runs that start from any offset, order,
# skew and gaps
LOCK_RUNS  := $(OFFSETS) $(ORDERS) $(foreach c,link_basic loopback max_skew gaps,$(MAIN)~$(c))

test: $(foreach b,$(call builds_of,$(TEST_RUNS)),$(BUILD)/$(b)/Vkvr_frm_tb)
	@$(PYTHON) $(FRM)/model/test_model.py
	$(call run_list,$(TEST_RUNS))
	@$(PYTHON) $(FRM)/tb/kvr_frm_perf.py --lock $(addprefix $(BUILD)/runs/,$(LOCK_RUNS))

params: $(foreach b,$(call builds_of,$(PARAM_RUNS)),$(BUILD)/$(b)/Vkvr_frm_tb)
	$(call run_list,$(PARAM_RUNS))

# Rate, idle rows and latency of section 7.2, from the traces of the runs
perf: $(BUILD)/$(DEFAULT)/Vkvr_frm_tb
	$(call run_list,$(PERF_RUNS))
	@$(PYTHON) $(FRM)/tb/kvr_frm_perf.py $(addprefix $(BUILD)/runs/,$(PERF_RUNS))

quick: $(BUILD)/$(MAIN)/Vkvr_frm_tb
	$(call run_list,$(QUICK_RUNS))

# One run: make -C dv/frm runs RUNS='l4_m256_d64~switch_basic'
runs: $(foreach b,$(call builds_of,$(RUNS)),$(BUILD)/$(b)/Vkvr_frm_tb)
	$(call run_list,$(RUNS))
