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

.PHONY: coverage runs report tb clean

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

clean:
	rm -rf $(BUILD)
