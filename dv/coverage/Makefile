# -----------------------------------------------------------------------------
# Makefile : line, branch and cover point coverage of the RTL
# -----------------------------------------------------------------------------

ROOT    := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
HERE    := $(ROOT)/dv/coverage
BUILD   ?= $(ROOT)/build/coverage
PYTHON  ?= python3
JOBS    ?= $(shell nproc)

MERGED  := $(BUILD)/merged.dat

.PHONY: coverage runs merge report clean

# =============================================================================
# Full flow
# =============================================================================

# Failed runs do not stop the merge, so the report still shows the figures.
# The report counts them as failures.
coverage:
	@start=$$(date +%s); \
	$(MAKE) --no-print-directory runs || echo "coverage: some builds or runs failed"; \
	$(MAKE) --no-print-directory merge || echo "coverage: merge failed"; \
	$(MAKE) --no-print-directory report; status=$$?; \
	echo "coverage: $$(( $$(date +%s) - start )) s"; \
	exit $$status

# =============================================================================
# Steps
# =============================================================================

runs:
	@mkdir -p $(BUILD)
	@$(PYTHON) $(HERE)/cov_run.py --build $(BUILD) --jobs $(JOBS)

# A stale merge must never stand in for a failed one
merge:
	@rm -rf $(MERGED) $(BUILD)/annotated
	@find $(BUILD)/dat -name '*.dat' | sort > $(BUILD)/dat.list
	@test -s $(BUILD)/dat.list || { echo "merge: no coverage files in $(BUILD)/dat"; exit 1; }
	@verilator_coverage --write $(MERGED) $$(cat $(BUILD)/dat.list) > $(BUILD)/merge.log 2>&1 \
	  || { cat $(BUILD)/merge.log; exit 1; }
	@verilator_coverage --annotate $(BUILD)/annotated --annotate-min 1 $(MERGED) \
	  > $(BUILD)/annotate.log 2>&1 || { cat $(BUILD)/annotate.log; exit 1; }
	@echo "merge: $$(wc -l < $(BUILD)/dat.list) coverage files into $(MERGED)"

report:
	@$(PYTHON) $(HERE)/report.py --root $(ROOT) --dat $(MERGED) --runs $(BUILD)/runs.txt \
	  --exclusions $(HERE)/exclusions.txt --points $(HERE)/cover_points.txt \
	  --plan $(ROOT)/doc/test_plan.rst --sources $(BUILD)/snapshot --out $(BUILD)/report.txt

clean:
	rm -rf $(BUILD)
