# -----------------------------------------------------------------------------
# Makefile : Murphi models of the FEC-mode switch
# -----------------------------------------------------------------------------

ROOT    := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)
MODEL   := $(ROOT)/dv/frm/model
BUILD   ?= $(ROOT)/build/frm-model
CC      ?= cc
LIMIT   ?= 300

MODELS  := frm_switch frm_table

.PHONY: model clean

# =============================================================================
# Build and run
# =============================================================================

# A model that is missing its tool, fails to build, finds an error or runs
# past the limit counts as failed.
model:
	@command -v rumur > /dev/null || { echo "model: rumur not found"; exit 1; }
	@mkdir -p $(BUILD)
	@passed=0; failed=0; \
	for name in $(MODELS); do \
	  log=$(BUILD)/$$name.log; \
	  if rumur --output $(BUILD)/$$name.c $(MODEL)/$$name.m > $$log 2>&1 \
	      && $(CC) -O2 -mcx16 -o $(BUILD)/$$name $(BUILD)/$$name.c -lpthread >> $$log 2>&1 \
	      && timeout $(LIMIT) $(BUILD)/$$name >> $$log 2>&1 \
	      && grep -q 'No error found' $$log; then \
	    echo "$$name: pass, $$(grep -o '[0-9]* states, [0-9]* rules fired in [0-9]*s' $$log)"; \
	    passed=$$((passed + 1)); \
	  else \
	    echo "$$name: fail, see $$log"; failed=$$((failed + 1)); \
	  fi; \
	done; \
	echo "$$passed passed, $$failed failed"; \
	test $$failed -eq 0

clean:
	rm -rf $(BUILD)
