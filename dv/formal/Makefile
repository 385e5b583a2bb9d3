# -----------------------------------------------------------------------------
# Makefile : formal proofs
# -----------------------------------------------------------------------------

ROOT  := $(abspath ../..)
BUILD ?= $(ROOT)/build/formal

PROOFS := kvr_sched_fv:prove kvr_sched_fv:cover \
  kvr_sched_fetch_fv:prove kvr_sched_fetch_fv:cover \
  kvr_sched_link_fv:prove kvr_sched_link_fv:cover

.PHONY: formal clean

# =============================================================================
# Proofs
# =============================================================================

# A proof that fails, errors or does not run counts as one failure.
formal:
	@mkdir -p $(BUILD)
	@passed=0; failed=0; \
	for proof in $(PROOFS); do \
	  file=$${proof%%:*}; task=$${proof#*:}; name=$$file-$$task; \
	  if sby -f -d $(BUILD)/$$name $$file.sby $$task > $(BUILD)/$$name.log 2>&1 \
	      && grep -q 'DONE (PASS' $(BUILD)/$$name.log; then \
	    echo "$$name: pass"; passed=$$((passed + 1)); \
	  else \
	    echo "$$name: fail, see $(BUILD)/$$name.log"; failed=$$((failed + 1)); \
	  fi; \
	done; \
	echo "$$passed passed, $$failed failed"; \
	test $$failed -eq 0

clean:
	rm -rf $(BUILD)
