# -----------------------------------------------------------------------------
# Makefile : build, lint, test and implementation entry points
# -----------------------------------------------------------------------------

ROOT    := $(abspath .)
BUILD   ?= $(ROOT)/build
PYTHON  ?= python3
JOBS    ?= $(shell nproc)

RTL_F   := $(ROOT)/rtl/kvr_top.f
UNITS   := ram rot wram cnu sched csr ingest egress

BPS_F   := $(ROOT)/rtl/kvr_bps_top.f
FRM_F   := $(ROOT)/rtl/kvr_frm_top.f

# Kinvara-FRM lint builds as l<NumLanes>_m<LaneFrameWords>_d<DeskewDepth>
FRM_LINT_BUILDS := l4_m1024_d128 l2_m256_d64 l8_m4096_d128
FRM_UNITS       := lane deskew deframe

# Shipped builds: default (ZMax 128) and layout (ZMax 32)
LINT_BUILDS := 128 32

# CI targets run one after another while the proofs run beside them
CI_STEPS    := coverage mutants params bps-params bps-mutants frm-test

# Compiler cache for every simulator build below this folder. Verilator
# rewrites all of its C++ files on each run, so make alone would recompile
# objects whose source did not change.
ifneq ($(shell command -v ccache 2>/dev/null),)
export OBJCACHE   ?= ccache
export CCACHE_DIR ?= $(BUILD)/ccache
endif

.PHONY: ci lint elab test unit-tests model-tests sw-check top-tests \
        perf accuracy params formal coverage synth pnr mutants equivalence \
        gate-smoke gate-xcheck clean \
        bps-lint bps-elab bps-test bps-unit-tests bps-params bps-perf bps-accuracy bps-synth \
        bps-mutants bps-equivalence bps-pnr bps-gate-smoke bps-gate-xcheck bps-coverage \
        bps-formal \
        frm-lint frm-elab frm-test frm-unit-tests frm-params frm-perf frm-synth frm-mutants model \
        decoder-synth decoder-pnr frm-pnr

# =============================================================================
# CI entry
# =============================================================================

# The unit and top-level tests of `test` and `bps-test` run once, in the
# coverage builds, which keep the assertions of the plain builds and fail on
# any failed run. The proofs take one or two cores, so they run beside the
# simulations.
ci: lint elab sw-check model-tests bps-lint bps-elab frm-lint frm-elab
	@mkdir -p $(BUILD)
	@$(MAKE) --no-print-directory formal bps-formal > $(BUILD)/ci-formal.log 2>&1 & formal=$$!; \
	status=0; \
	for target in $(CI_STEPS); do \
	  $(MAKE) --no-print-directory $$target || status=1; \
	done; \
	wait $$formal || status=1; \
	cat $(BUILD)/ci-formal.log; \
	exit $$status

# =============================================================================
# Lint
# =============================================================================

lint:
	@set -e; for z in $(LINT_BUILDS); do \
	  echo "lint: verilator ZMax $$z"; \
	  verilator --lint-only -Wall -Wno-MULTITOP \
	    +define+KVR_ZMAX=$$z -F $(RTL_F) $(ROOT)/rtl/kvr_lint.vlt --top-module kvr_top; \
	  echo "lint: slang ZMax $$z"; \
	  slang -q -DKVR_ZMAX=$$z -F $(RTL_F) --top kvr_top; \
	done
	@echo "lint: clean"

# =============================================================================
# Elaboration check
# =============================================================================

elab:
	@mkdir -p $(BUILD)/elab
	yosys -q -l $(BUILD)/elab/yosys.log -c $(ROOT)/syn/elab.tcl
	@echo "elab: clean"

# =============================================================================
# Tests
# =============================================================================

test: sw-check model-tests unit-tests top-tests

sw-check:
	$(PYTHON) $(ROOT)/sw/check_regs.py

model-tests:
	$(PYTHON) $(ROOT)/dv/model/test_model.py

# Four unit testbenches at a time, each building with its own threads
unit-tests:
	$(MAKE) --no-print-directory -j4 $(addprefix unit-,$(UNITS))

unit-%:
	@echo "unit: $*"
	@$(MAKE) --no-print-directory -C $(ROOT)/dv/unit/$* test BUILD=$(BUILD)/unit/$*

top-tests:
	$(MAKE) --no-print-directory -C $(ROOT)/dv/tb test BUILD=$(BUILD)/tb

perf:
	$(MAKE) --no-print-directory -C $(ROOT)/dv/tb perf BUILD=$(BUILD)/tb

params:
	$(MAKE) --no-print-directory -C $(ROOT)/dv/tb params BUILD=$(BUILD)/tb

accuracy:
	$(MAKE) --no-print-directory -C $(ROOT)/dv/tb accuracy BUILD=$(BUILD)/tb

formal:
	$(MAKE) --no-print-directory -C $(ROOT)/dv/formal formal BUILD=$(BUILD)/formal

# Each block has its own figures and gate
coverage:
	@status=0; \
	$(MAKE) --no-print-directory -C $(ROOT)/dv/coverage coverage BUILD=$(BUILD)/coverage JOBS=$(JOBS) || status=1; \
	$(MAKE) --no-print-directory bps-coverage || status=1; \
	exit $$status

bps-coverage:
	$(MAKE) --no-print-directory -C $(ROOT)/dv/coverage bps-coverage BUILD=$(BUILD)/bps-coverage JOBS=$(JOBS)

mutants:
	$(PYTHON) $(ROOT)/dv/mutants/run.py --build $(BUILD)/mutants --jobs 4

bps-mutants:
	$(PYTHON) $(ROOT)/dv/mutants/run.py --block bps --build $(BUILD)/bps-mutants --jobs 4

# Equivalence proofs of surviving mutants, outside CI. The control must fail
# on a killed mutant.
equivalence:
	cd $(ROOT)/dv/mutants && $(PYTHON) prove.py --build $(BUILD)/equivalence
	cd $(ROOT)/dv/mutants && $(PYTHON) prove.py --build $(BUILD)/equivalence --control 16 cnu.ys

bps-equivalence:
	cd $(ROOT)/dv/mutants && $(PYTHON) prove.py --block bps --build $(BUILD)/bps-equivalence
	cd $(ROOT)/dv/mutants && $(PYTHON) prove.py --block bps --build $(BUILD)/bps-equivalence \
	  --control 31 window.eqy --control 27 derot.eqy --control 36 csr.eqy

# =============================================================================
# Implementation (outside CI)
# =============================================================================

# Every block is synthesized and laid out on its own. A failed block does not
# stop the others, and the target fails if any block failed.
SYNTH_BLOCKS := decoder-synth bps-synth frm-synth
PNR_BLOCKS   := decoder-pnr bps-pnr frm-pnr

synth pnr:
	@status=0; failed=; \
	for target in $(if $(filter synth,$@),$(SYNTH_BLOCKS),$(PNR_BLOCKS)); do \
	  $(MAKE) --no-print-directory $$target || { status=1; failed="$$failed $$target"; }; \
	done; \
	test $$status = 0 || echo "$@: failed:$$failed"; \
	exit $$status

decoder-synth:
	$(MAKE) --no-print-directory -C $(ROOT)/syn synth BUILD=$(BUILD)/synth ZMAX=128

decoder-pnr:
	$(MAKE) --no-print-directory -C $(ROOT)/syn pnr BUILD=$(BUILD)/pnr ZMAX=32

# Gate-level checks of the layout netlist, outside CI (make pnr first)
gate-smoke:
	$(MAKE) --no-print-directory -C $(ROOT)/dv/gate smoke BUILD=$(BUILD)/gate PNR=$(BUILD)/pnr

gate-xcheck:
	$(MAKE) --no-print-directory -C $(ROOT)/dv/gate xcheck BUILD=$(BUILD)/gate PNR=$(BUILD)/pnr

# The Kinvara-BPS checks take the routed netlist of make bps-pnr
bps-gate-smoke:
	$(MAKE) --no-print-directory -C $(ROOT)/dv/gate bps-smoke BUILD=$(BUILD)/gate PNR=$(BUILD)/bps-pnr

bps-gate-xcheck:
	$(MAKE) --no-print-directory -C $(ROOT)/dv/gate bps-xcheck BUILD=$(BUILD)/gate PNR=$(BUILD)/bps-pnr

# =============================================================================
# Kinvara-BPS
# =============================================================================

bps-lint:
	@echo "lint: verilator kvr_bps_top"
	@verilator --lint-only -Wall -F $(BPS_F) $(ROOT)/rtl/kvr_bps_lint.vlt --top-module kvr_bps_top
	@echo "lint: slang kvr_bps_top"
	@slang -q -F $(BPS_F) --top kvr_bps_top
	@echo "lint: clean"

bps-elab:
	@mkdir -p $(BUILD)/bps-elab
	KVR_TOP=kvr_bps_top yosys -q -l $(BUILD)/bps-elab/yosys.log -c $(ROOT)/syn/elab.tcl
	@echo "elab: clean"

bps-test: bps-unit-tests

bps-unit-tests:
	$(MAKE) --no-print-directory -C $(ROOT)/dv/bps/unit test BUILD=$(BUILD)/bps/unit

bps-test bps-params bps-perf bps-accuracy: bps-%:
	$(MAKE) --no-print-directory -C $(ROOT)/dv/bps $* BUILD=$(BUILD)/bps

bps-synth:
	$(MAKE) --no-print-directory -C $(ROOT)/syn bps-synth BUILD=$(BUILD)/bps-synth

bps-formal:
	$(MAKE) --no-print-directory -C $(ROOT)/dv/formal/bps formal BUILD=$(BUILD)/bps-formal

bps-pnr:
	$(MAKE) --no-print-directory -C $(ROOT)/syn bps-pnr BUILD=$(BUILD)/bps-pnr

clean:
	rm -rf $(BUILD)

# =============================================================================
# Kinvara-FRM
# =============================================================================

frm-lint:
	@set -e; for b in $(FRM_LINT_BUILDS); do \
	  defines="+define+KVR_FRM_LANES=$$(echo $$b | sed 's/^l\([0-9]*\)_.*/\1/')"; \
	  defines="$$defines +define+KVR_FRM_FRAME_WORDS=$$(echo $$b | sed 's/.*_m\([0-9]*\)_.*/\1/')"; \
	  defines="$$defines +define+KVR_FRM_DESKEW_DEPTH=$$(echo $$b | sed 's/.*_d\([0-9]*\)$$/\1/')"; \
	  echo "lint: verilator kvr_frm_top $$b"; \
	  verilator --lint-only -Wall $$defines -F $(FRM_F) $(ROOT)/rtl/kvr_frm_lint.vlt --top-module kvr_frm_top; \
	  echo "lint: slang kvr_frm_top $$b"; \
	  slang -q $$(echo $$defines | sed 's/+define+/-D/g') -F $(FRM_F) --top kvr_frm_top; \
	done
	@echo "lint: clean"

frm-elab:
	@mkdir -p $(BUILD)/frm-elab
	KVR_TOP=kvr_frm_top yosys -q -l $(BUILD)/frm-elab/yosys.log -c $(ROOT)/syn/elab.tcl
	@echo "elab: clean"

frm-test: frm-unit-tests
	$(PYTHON) $(ROOT)/sw/check_frm_regs.py
	$(MAKE) --no-print-directory -C $(ROOT)/dv/frm test BUILD=$(BUILD)/frm JOBS=$(JOBS)

frm-unit-tests:
	@set -e; for unit in $(FRM_UNITS); do \
	  echo "unit: frm $$unit"; \
	  $(MAKE) --no-print-directory -C $(ROOT)/dv/frm/unit/$$unit test BUILD=$(BUILD)/frm-unit/$$unit; \
	done

frm-params frm-perf: frm-%:
	$(MAKE) --no-print-directory -C $(ROOT)/dv/frm $* BUILD=$(BUILD)/frm JOBS=$(JOBS)

frm-synth:
	$(MAKE) --no-print-directory -C $(ROOT)/syn frm-synth BUILD=$(BUILD)/frm-synth

frm-pnr:
	$(MAKE) --no-print-directory -C $(ROOT)/syn frm-pnr BUILD=$(BUILD)/frm-pnr

frm-mutants:
	$(PYTHON) $(ROOT)/dv/mutants/run.py --block frm --build $(BUILD)/frm-mutants --jobs 4

# Switching protocol models, outside CI
model:
	$(MAKE) --no-print-directory -C $(ROOT)/dv/frm/model model BUILD=$(BUILD)/frm-model
