# -----------------------------------------------------------------------------
# Makefile : gate-level checks of the layout netlist
# -----------------------------------------------------------------------------

ROOT     := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
GATE     := $(ROOT)/dv/gate
TB       := $(ROOT)/dv/tb
BUILD    ?= $(ROOT)/build/gate
PNR      ?= $(ROOT)/build/pnr
PYTHON   ?= python3
JOBS     ?= 2

# The layout build is ZMax 32 with the default widths. NETLIST=routed takes
# the netlist after routing, whose tap, filler and decap cells are empty.
CONFIG   := z32_a8_w6
STAGE    := $(if $(filter routed,$(NETLIST)),6_final,1_2_yosys)
NETLIST  ?= $(PNR)/results/asap7/kvr_top_z32/base/1_2_yosys.v
ifeq ($(NETLIST),routed)
override NETLIST := $(PNR)/results/asap7/kvr_top_z32/base/6_final.v
endif

# The layout holds its hard blocks as macros, so the netlist of each block at
# the same stage joins that of the top. PNR_BLOCKS= suits a flat layout.
PNR_BLOCKS     ?= kvr_cnu
BLOCK_NETLISTS := $(foreach b,$(PNR_BLOCKS),$(PNR)/results/asap7/kvr_top_z32_$(b)/base/$(STAGE).v)

# Library cell models, with the sequential ones replaced for Verilator
CELLS    := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
COMB     := $(addprefix $(CELLS)/asap7sc7p5t_,AO_RVT_TT_201020.v INVBUF_RVT_TT_201020.v \
              OA_RVT_TT_201020.v SIMPLE_RVT_TT_201020.v) $(CELLS)/empty.v
SEQ      := $(CELLS)/asap7sc7p5t_SEQ_RVT_TT_220101.v
MACROS   := $(wildcard $(ROOT)/dv/macros/*.sv)
MODELS   := $(COMB) $(SEQ) $(MACROS)

# The netlist has no Cfg parameter, so the one the testbench passes is dropped.
# Both take their configuration from the same defines. Optimized C++ of the
# netlist takes far longer to compile than the smoke case takes to run.
# KVR_GATE_NETLIST tells a testbench that the units inside the top are gone.
NETLIST_FLAGS   := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
                   -Wno-SPECIFYIGN -Wno-PINNOTFOUND \
                   --x-assign unique --x-initial unique --timescale 1ns/1ps \
                   -j $(JOBS) -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0" +define+KVR_GATE_NETLIST
VERILATOR_FLAGS := $(NETLIST_FLAGS) --top-module kvr_tb \
                   +define+KVR_ZMAX=32 +define+KVR_APP_WIDTH=8 +define+KVR_WEIGHT_WIDTH=6

.PHONY: smoke xcheck bps-smoke bps-xcheck

$(NETLIST) $(BLOCK_NETLISTS):
	@echo "gate: no netlist $@, run make pnr first (its synthesis step writes it)"
	@exit 1

$(MODELS):
	@echo "gate: no simulation model $@, FLOW_HOME must point to the OpenROAD flow"
	@exit 1

# Every sequential cell of a netlist needs a stand-in model for Verilator, or
# its build would fall back to the library model without a word
SEQ_CELLS  := DFF|DHL|DLL|ICG|SDF
seq_models  = used=$$(grep -hoE '^ *($(SEQ_CELLS))[A-Za-z0-9]*_ASAP7_75t_R\b' $(1) | sort -u); \
              for cell in $$used; do \
                grep -q "^module $$cell " $(GATE)/asap7_seq_cells.v || \
                  { echo "gate: no Verilator model of $$cell in asap7_seq_cells.v"; exit 1; }; \
              done

# =============================================================================
# Smoke case on the netlist (Verilator)
# =============================================================================

$(BUILD)/smoke/Vkvr_tb: $(NETLIST) $(BLOCK_NETLISTS) $(MODELS) $(GATE)/asap7_seq_cells.v \
                        $(wildcard $(TB)/*.sv $(TB)/*.f $(TB)/*.vlt)
	@mkdir -p $(BUILD)/smoke
	@$(call seq_models,$(NETLIST) $(BLOCK_NETLISTS))
	@echo "gate: building the netlist testbench"
	@verilator $(VERILATOR_FLAGS) -Mdir $(BUILD)/smoke -o Vkvr_tb \
	  $(TB)/kvr_tb.vlt $(ROOT)/rtl/kvr_pkg.sv -F $(TB)/kvr_tb.f $(NETLIST) $(BLOCK_NETLISTS) \
	  $(COMB) $(GATE)/asap7_seq_cells.v $(MACROS) \
	  > $(BUILD)/smoke/build.log 2>&1 \
	  || { tail -40 $(BUILD)/smoke/build.log; echo "gate: build failed"; exit 1; }

smoke: $(BUILD)/smoke/Vkvr_tb
	$(PYTHON) $(TB)/kvr_run.py smoke --sim $< --build $(BUILD)/smoke --config $(CONFIG) --jobs 1

# =============================================================================
# Known control outputs after reset (Icarus)
# =============================================================================

$(BUILD)/xcheck/xcheck.vvp: $(GATE)/kvr_gate_xcheck.sv $(NETLIST) $(BLOCK_NETLISTS) $(MODELS)
	@mkdir -p $(BUILD)/xcheck
	@iverilog -g2012 -s kvr_gate_xcheck -o $@ $^ > $(BUILD)/xcheck/build.log 2>&1 \
	  || { tail -40 $(BUILD)/xcheck/build.log; echo "gate: build failed"; exit 1; }

xcheck: $(BUILD)/xcheck/xcheck.vvp
	@vvp -n $< > $(BUILD)/xcheck/run.log 2>&1; status=$$?; \
	cat $(BUILD)/xcheck/run.log; \
	test $$status -eq 0 && grep -q '^xcheck: passed' $(BUILD)/xcheck/run.log

# =============================================================================
# Kinvara-BPS
# =============================================================================

# The default build on the routed netlist. BPS_NETLIST=synth takes the
# netlist of the synthesis step instead.
BPS_TB       := $(ROOT)/dv/bps/tb
BPS_CONFIG   := b32_g8_w8_d6_n31
BPS_RESULTS  := $(PNR)/results/asap7/kvr_bps_top/base
BPS_NETLIST  ?= $(BPS_RESULTS)/6_final.v
ifeq ($(BPS_NETLIST),synth)
override BPS_NETLIST := $(BPS_RESULTS)/1_2_yosys.v
endif
BPS_CASES    ?= worked_example,quarter_slips

BPS_VERILATOR_FLAGS := $(NETLIST_FLAGS) --top-module kvr_bps_tb

$(BPS_NETLIST):
	@echo "gate: no netlist $@, run make bps-pnr first"
	@exit 1

$(BUILD)/bps-smoke/Vkvr_bps_tb: $(BPS_NETLIST) $(MODELS) $(GATE)/asap7_seq_cells.v \
                                $(ROOT)/rtl/kvr_bps_pkg.sv \
                                $(wildcard $(BPS_TB)/*.sv $(BPS_TB)/*.f $(BPS_TB)/*.vlt)
	@mkdir -p $(BUILD)/bps-smoke
	@$(call seq_models,$(BPS_NETLIST))
	@echo "gate: building the Kinvara-BPS netlist testbench"
	@verilator $(BPS_VERILATOR_FLAGS) -Mdir $(BUILD)/bps-smoke -o Vkvr_bps_tb \
	  $(BPS_TB)/kvr_bps_tb.vlt $(ROOT)/rtl/kvr_bps_pkg.sv -F $(BPS_TB)/kvr_bps_tb.f \
	  $(BPS_NETLIST) $(COMB) $(GATE)/asap7_seq_cells.v $(MACROS) \
	  > $(BUILD)/bps-smoke/build.log 2>&1 \
	  || { tail -40 $(BUILD)/bps-smoke/build.log; echo "gate: build failed"; exit 1; }

bps-smoke: $(BUILD)/bps-smoke/Vkvr_bps_tb
	$(PYTHON) $(BPS_TB)/kvr_bps_run.py smoke --sim $< --build $(BUILD)/bps-smoke \
	  --config $(BPS_CONFIG) --only $(BPS_CASES) --jobs 1

$(BUILD)/bps-xcheck/xcheck.vvp: $(GATE)/kvr_bps_gate_xcheck.sv $(BPS_NETLIST) $(MODELS)
	@mkdir -p $(BUILD)/bps-xcheck
	@iverilog -g2012 -s kvr_bps_gate_xcheck -o $@ $^ > $(BUILD)/bps-xcheck/build.log 2>&1 \
	  || { tail -40 $(BUILD)/bps-xcheck/build.log; echo "gate: build failed"; exit 1; }

bps-xcheck: $(BUILD)/bps-xcheck/xcheck.vvp
	@vvp -n $< > $(BUILD)/bps-xcheck/run.log 2>&1; status=$$?; \
	cat $(BUILD)/bps-xcheck/run.log; \
	test $$status -eq 0 && grep -q '^xcheck: passed' $(BUILD)/bps-xcheck/run.log
