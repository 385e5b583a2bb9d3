# -----------------------------------------------------------------------------
# Makefile : Kinvara-BPS formal proofs
# -----------------------------------------------------------------------------

ROOT  := $(abspath ../../..)
BUILD ?= $(ROOT)/build/bps-formal

# file:task pairs, each task a k-induction proof or a cover run
PROOFS := kvr_bps_csr_fv:prove kvr_bps_csr_fv:cover \
  kvr_bps_flow_fv:p1 kvr_bps_flow_fv:p2 kvr_bps_flow_fv:p3 kvr_bps_flow_fv:p4 \
  kvr_bps_flow_fv:cover kvr_bps_flow_fv:c4_p1 kvr_bps_flow_fv:c4_p2 \
  kvr_bps_flow_fv:c4_p3 kvr_bps_flow_fv:c4_p4 kvr_bps_flow_fv:c4_cover \
  kvr_bps_flow_skid_fv:prove kvr_bps_flow_skid_fv:cover

.PHONY: formal flow-bugs csr-bugs csr-sim clean

# =============================================================================
# Proofs
# =============================================================================

# A proof that fails, errors or does not run counts as one failure.
formal:
	@test -n "$(strip $(PROOFS))" || { echo "bps-formal: no proof listed"; exit 1; }
	@mkdir -p $(BUILD)
	@passed=0; failed=0; \
	for proof in $(PROOFS); do \
	  file=$${proof%%:*}; task=$${proof#*:}; name=$$file-$$task; \
	  start=$$(date +%s); \
	  if sby -f -d $(BUILD)/$$name $$file.sby $$task > $(BUILD)/$$name.log 2>&1 \
	      && grep -q 'DONE (PASS' $(BUILD)/$$name.log; then \
	    echo "$$name: pass in $$(( $$(date +%s) - start )) s"; passed=$$((passed + 1)); \
	  else \
	    echo "$$name: fail, see $(BUILD)/$$name.log"; failed=$$((failed + 1)); \
	  fi; \
	done; \
	echo "$$passed passed, $$failed failed"; \
	test $$failed -eq 0
	@$(MAKE) --no-print-directory flow-bugs BUILD=$(BUILD)
	@$(MAKE) --no-print-directory csr-sim BUILD=$(BUILD)

# Deliberate test bugs of kvr_bps_flow_bugs.tsv, each of which must fail
flow-bugs:
	@mkdir -p $(BUILD)
	@./kvr_bps_flow_bugs.sh $(BUILD)

# Deliberate test bugs of kvr_bps_csr_fv_bugs.tsv, each of which must fail
csr-bugs:
	@mkdir -p $(BUILD)
	@./kvr_bps_csr_fv_bugs.sh $(BUILD)/csr-bugs

# The concurrent form of the CSR properties under random traffic
csr-sim:
	@mkdir -p $(BUILD)/csr-sim
	verilator --binary --timing --assert -Wall -Wno-SYNCASYNCNET -j 2 \
	  $(ROOT)/rtl/kvr_bps_lint.vlt -I$(ROOT)/rtl $(ROOT)/rtl/kvr_bps_pkg.sv \
	  $(ROOT)/rtl/kvr_bps_csr.sv kvr_bps_csr_fv_core.sv kvr_bps_csr_fv_tb.sv \
	  --top-module kvr_bps_csr_fv_tb -Mdir $(BUILD)/csr-sim -o sim > $(BUILD)/csr-sim.log 2>&1
	$(BUILD)/csr-sim/sim >> $(BUILD)/csr-sim.log 2>&1
	@grep 'kvr_bps_csr_fv_tb: pass' $(BUILD)/csr-sim.log

clean:
	rm -rf $(BUILD)
