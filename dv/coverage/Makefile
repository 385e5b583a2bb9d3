# -----------------------------------------------------------------------------
# Makefile : line, branch and cover point coverage of the RTL
# -----------------------------------------------------------------------------

ROOT    := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
HERE    := $(ROOT)/dv/coverage
BUILD   ?= $(ROOT)/build/coverage
PYTHON  ?= python3
JOBS    ?= $(shell nproc)

# Units whose builds run one after the other start first
UNITS   := csr egress ingest cnu sched rot wram ram
CONFIG  := z128_a8_w6
TB_DATA := $(BUILD)/tb/$(CONFIG)/coverage

# lcov filters only the languages it knows, so .sv is declared a C extension
# to let the exclusion list apply
LCOV    := lcov --branch-coverage --rc c_file_extensions=sv

# Kinvara-BPS, with its own data, figures, exclusions and gate
BPS_BUILD  := $(BUILD)/bps
BPS_CONFIG := b32_g8_w8_d6_n31
BPS_DATA   := $(BPS_BUILD)/tb/$(BPS_CONFIG)/coverage

.PHONY: coverage runs report tb clean bps-coverage bps-runs bps-unit bps-tb bps-report

# =============================================================================
# Full flow
# =============================================================================

# Every testbench builds and runs through its own Makefile with COVERAGE=1.
# Failed runs do not stop the report, but they fail the target.
coverage:
	@rm -rf $(BUILD)
	@mkdir -p $(BUILD)
	@start=$$(date +%s); status=0; \
	$(MAKE) --no-print-directory -k -j$(JOBS) runs || status=1; \
	$(MAKE) --no-print-directory report || status=1; \
	echo "coverage: $$(( $$(date +%s) - start )) s"; \
	exit $$status

# =============================================================================
# Builds and runs
# =============================================================================

runs: tb $(addprefix unit-,$(UNITS))

unit-%:
	@$(MAKE) --no-print-directory -C $(ROOT)/dv/unit/$* test COVERAGE=1 \
	  BUILD=$(BUILD)/unit/$* JOBS=2 > $(BUILD)/unit-$*.log 2>&1; status=$$?; \
	echo "unit $*: $$(tail -n 1 $(BUILD)/unit-$*.log)"; \
	test $$status -eq 0 || echo "unit $*: failed, see $(BUILD)/unit-$*.log"; \
	exit $$status

# A case whose log has no data file beside the model fails
tb:
	@$(MAKE) --no-print-directory -C $(ROOT)/dv/tb test COVERAGE=1 CONFIG=$(CONFIG) \
	  BUILD=$(BUILD)/tb JOBS=$(JOBS) > $(BUILD)/tb.log 2>&1; status=$$?; \
	echo "tb: $$(tail -n 1 $(BUILD)/tb.log)"; \
	test $$status -eq 0 || echo "tb: failed, see $(BUILD)/tb.log"; \
	for log in $(BUILD)/tb/logs/$(CONFIG)/*.log; do \
	  name=$$(basename $${log%-s*-g*-k*.log}); \
	  test -s $(TB_DATA)/$$name.dat || { echo "tb $$name: no coverage data"; status=1; }; \
	done; \
	exit $$status

# =============================================================================
# Merge, figures and cover points
# =============================================================================

# The figures take the line and branch points only, so the expression points
# of the top-level build do not count as branches
report:
	@find $(BUILD)/unit $(TB_DATA) -name '*.dat' ! -name '*__verFiles.dat' | sort > $(BUILD)/dat.list
	@test -s $(BUILD)/dat.list || { echo "coverage: no data files"; exit 1; }
	@echo "coverage: merging $$(wc -l < $(BUILD)/dat.list) data files"
	@verilator_coverage --write $(BUILD)/merged.dat $$(cat $(BUILD)/dat.list)
	@verilator_coverage --filter-type line --write $(BUILD)/line.dat $(BUILD)/merged.dat
	@verilator_coverage --filter-type branch --write $(BUILD)/branch.dat $(BUILD)/merged.dat
	@verilator_coverage --write-info $(BUILD)/merged.info $(BUILD)/line.dat $(BUILD)/branch.dat
	@$(LCOV) --extract $(BUILD)/merged.info '$(ROOT)/rtl/*' -o $(BUILD)/rtl.info \
	  > $(BUILD)/lcov.log 2>&1 || { cat $(BUILD)/lcov.log; exit 1; }
	@$(LCOV) --filter region --config-file $(HERE)/exclusions.lcovrc -a $(BUILD)/rtl.info \
	  -o $(BUILD)/final.info > $(BUILD)/lcov.log 2>&1 || { cat $(BUILD)/lcov.log; exit 1; }
	@sed -n '/^Filter suppressions/,/^Message summary/p' $(BUILD)/lcov.log | sed '$$d' \
	  | sed 's/^/exclusions: /'
	@$(LCOV) --summary $(BUILD)/final.info > $(BUILD)/summary.txt 2>&1 \
	  || { cat $(BUILD)/summary.txt; exit 1; }
	@rm -rf $(BUILD)/annotated
	@verilator_coverage --annotate $(BUILD)/annotated --annotate-points --annotate-all \
	  $(BUILD)/merged.dat > $(BUILD)/annotate.log
	@$(PYTHON) $(HERE)/check.py --summary $(BUILD)/summary.txt --annotated $(BUILD)/annotated \
	  --points $(HERE)/cover_points.txt --plan $(ROOT)/doc/test_plan.rst

# =============================================================================
# Kinvara-BPS
# =============================================================================

# The unit and top-level runs share the cores only when there are more than two
bps-coverage:
	@rm -rf $(BPS_BUILD)
	@mkdir -p $(BPS_BUILD)
	@start=$$(date +%s); status=0; \
	$(MAKE) --no-print-directory -k -j$$(( $(JOBS) > 2 ? 2 : 1 )) bps-runs || status=1; \
	$(MAKE) --no-print-directory bps-report || status=1; \
	echo "bps-coverage: $$(( $$(date +%s) - start )) s"; \
	exit $$status

bps-runs: bps-tb bps-unit

bps-unit:
	@$(MAKE) --no-print-directory -C $(ROOT)/dv/bps/unit test COVERAGE=1 \
	  BUILD=$(BPS_BUILD)/unit JOBS=2 > $(BPS_BUILD)/unit.log 2>&1; status=$$?; \
	echo "bps unit: $$(tail -n 1 $(BPS_BUILD)/unit.log)"; \
	test $$status -eq 0 || echo "bps unit: failed, see $(BPS_BUILD)/unit.log"; \
	exit $$status

# A case whose log has no data file beside the model fails
bps-tb:
	@$(MAKE) --no-print-directory -C $(ROOT)/dv/bps test COVERAGE=1 CONFIG=$(BPS_CONFIG) \
	  BUILD=$(BPS_BUILD)/tb JOBS=$(JOBS) BUILD_JOBS=2 > $(BPS_BUILD)/tb.log 2>&1; status=$$?; \
	grep -E '^(cover|model tests|[0-9]+ passed|$(BPS_CONFIG):)' $(BPS_BUILD)/tb.log \
	  | sed 's/^/bps tb: /'; \
	test $$status -eq 0 || echo "bps tb: failed, see $(BPS_BUILD)/tb.log"; \
	logs=$$(ls $(BPS_BUILD)/tb/logs/$(BPS_CONFIG)/*.log 2>/dev/null); \
	test -n "$$logs" || { echo "bps tb: no case logs"; status=1; }; \
	for log in $$logs; do \
	  name=$$(basename $${log%-s*-g*-k*.log}); \
	  test -s $(BPS_DATA)/$$name.dat || { echo "bps tb $$name: no coverage data"; status=1; }; \
	done; \
	exit $$status

# Only the block's own files are measured. The shared RAM and clock-gate
# wrappers are measured by the decoder report.
bps-report:
	@{ find $(BPS_BUILD)/unit -name cov.dat; find $(BPS_DATA) -name '*.dat'; } 2>/dev/null \
	  | grep -v '__verFiles.dat' | sort > $(BPS_BUILD)/dat.list
	@test -s $(BPS_BUILD)/dat.list || { echo "bps-coverage: no data files"; exit 1; }
	@echo "bps-coverage: merging $$(wc -l < $(BPS_BUILD)/dat.list) data files"
	@verilator_coverage --write $(BPS_BUILD)/merged.dat $$(cat $(BPS_BUILD)/dat.list)
	@verilator_coverage --filter-type line --write $(BPS_BUILD)/line.dat $(BPS_BUILD)/merged.dat
	@verilator_coverage --filter-type branch --write $(BPS_BUILD)/branch.dat $(BPS_BUILD)/merged.dat
	@verilator_coverage --write-info $(BPS_BUILD)/merged.info $(BPS_BUILD)/line.dat \
	  $(BPS_BUILD)/branch.dat
	@$(LCOV) --extract $(BPS_BUILD)/merged.info '$(ROOT)/rtl/kvr_bps_*' -o $(BPS_BUILD)/rtl.info \
	  > $(BPS_BUILD)/lcov.log 2>&1 || { cat $(BPS_BUILD)/lcov.log; exit 1; }
	@$(LCOV) --filter region --config-file $(HERE)/bps_exclusions.lcovrc -a $(BPS_BUILD)/rtl.info \
	  -o $(BPS_BUILD)/final.info > $(BPS_BUILD)/lcov.log 2>&1 || { cat $(BPS_BUILD)/lcov.log; exit 1; }
	@sed -n '/^Filter suppressions/,/^Message summary/p' $(BPS_BUILD)/lcov.log | sed '$$d' \
	  | sed 's/^/exclusions: /'
	@$(LCOV) --list $(BPS_BUILD)/final.info > $(BPS_BUILD)/files.txt 2>&1 \
	  || { cat $(BPS_BUILD)/files.txt; exit 1; }
	@grep -E 'kvr_bps_|Total' $(BPS_BUILD)/files.txt | sed 's/^/files: /'
	@$(LCOV) --summary $(BPS_BUILD)/final.info > $(BPS_BUILD)/summary.txt 2>&1 \
	  || { cat $(BPS_BUILD)/summary.txt; exit 1; }
	@rm -rf $(BPS_BUILD)/annotated
	@verilator_coverage --annotate $(BPS_BUILD)/annotated --annotate-points --annotate-all \
	  $(BPS_BUILD)/merged.dat > $(BPS_BUILD)/annotate.log
	@$(PYTHON) $(HERE)/check.py --summary $(BPS_BUILD)/summary.txt \
	  --annotated $(BPS_BUILD)/annotated --points $(HERE)/cover_points.txt \
	  --plan $(ROOT)/doc/bps_test_plan.rst

clean:
	rm -rf $(BUILD)
