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
NETLIST  ?= $(PNR)/results/asap7/kvr_top_z32/base/1_2_yosys.v
ifeq ($(NETLIST),routed)
override NETLIST := $(PNR)/results/asap7/kvr_top_z32/base/6_final.v
endif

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
VERILATOR_FLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
                   -Wno-SPECIFYIGN -Wno-PINNOTFOUND \
                   --x-assign unique --x-initial unique --timescale 1ns/1ps \
                   --top-module kvr_tb -j $(JOBS) -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0" \
                   +define+KVR_ZMAX=32 +define+KVR_APP_WIDTH=8 +define+KVR_WEIGHT_WIDTH=6

.PHONY: smoke xcheck

$(NETLIST):
	@echo "gate: no netlist $@, run make pnr first (its synthesis step writes it)"
	@exit 1

$(MODELS):
	@echo "gate: no simulation model $@, FLOW_HOME must point to the OpenROAD flow"
	@exit 1

# =============================================================================
# Smoke case on the netlist (Verilator)
# =============================================================================

$(BUILD)/smoke/Vkvr_tb: $(NETLIST) $(MODELS) $(GATE)/asap7_seq_cells.v \
                        $(wildcard $(TB)/*.sv $(TB)/*.f $(TB)/*.vlt)
	@mkdir -p $(BUILD)/smoke
	@echo "gate: building the netlist testbench"
	@verilator $(VERILATOR_FLAGS) -Mdir $(BUILD)/smoke -o Vkvr_tb \
	  $(TB)/kvr_tb.vlt $(ROOT)/rtl/kvr_pkg.sv -F $(TB)/kvr_tb.f $(NETLIST) \
	  $(COMB) $(GATE)/asap7_seq_cells.v $(MACROS) \
	  > $(BUILD)/smoke/build.log 2>&1 \
	  || { tail -40 $(BUILD)/smoke/build.log; echo "gate: build failed"; exit 1; }

smoke: $(BUILD)/smoke/Vkvr_tb
	$(PYTHON) $(TB)/kvr_run.py smoke --sim $< --build $(BUILD)/smoke --config $(CONFIG) --jobs 1

# =============================================================================
# Known control outputs after reset (Icarus)
# =============================================================================

$(BUILD)/xcheck/xcheck.vvp: $(GATE)/kvr_gate_xcheck.sv $(NETLIST) $(MODELS)
	@mkdir -p $(BUILD)/xcheck
	@iverilog -g2012 -s kvr_gate_xcheck -o $@ $^ > $(BUILD)/xcheck/build.log 2>&1 \
	  || { tail -40 $(BUILD)/xcheck/build.log; echo "gate: build failed"; exit 1; }

xcheck: $(BUILD)/xcheck/xcheck.vvp
	@vvp -n $< > $(BUILD)/xcheck/run.log 2>&1; status=$$?; \
	cat $(BUILD)/xcheck/run.log; \
	test $$status -eq 0 && grep -q '^xcheck: passed' $(BUILD)/xcheck/run.log
