# =============================================================================
# formal.mk : SymbiYosys proofs
# =============================================================================

FORMAL_MAKE   := $(firstword $(MAKEFILE_LIST))
FORMAL_DIR    := $(ROOT)/dv/formal
FORMAL_BUILD  := $(BUILD)/formal
FORMAL_PROOFS := mont_k2 mont_k4 ring
SBY           ?= sby

.PHONY: formal $(addprefix formal-,$(FORMAL_PROOFS))

# Every proof runs, and the target fails if any did not pass
formal:
	@status=0; for proof in $(FORMAL_PROOFS); do \
	  $(MAKE) --no-print-directory -f $(FORMAL_MAKE) formal-$$proof || status=1; \
	done; exit $$status

# A proof passes only on the PASS status of its run. The file lists of the
# .sby files are relative to this folder. A failed, undecided or
# timed-out run, or an error in the setup, fails the target.
$(addprefix formal-,$(FORMAL_PROOFS)): formal-%: $(FORMAL_DIR)/%.sby
	@mkdir -p $(FORMAL_BUILD)
	@rm -rf $(FORMAL_BUILD)/$*
	@cd $(FORMAL_DIR) && \
	  if $(SBY) -d $(FORMAL_BUILD)/$* $*.sby > $(FORMAL_BUILD)/$*.log 2>&1 && \
	     grep -q 'DONE (PASS' $(FORMAL_BUILD)/$*.log; then \
	    grep 'summary:' $(FORMAL_BUILD)/$*.log; echo "PASS formal-$*"; \
	  else \
	    tail -n 20 $(FORMAL_BUILD)/$*.log; \
	    status=$$(sed -n 's/.*DONE (\([A-Z]*\).*/\1/p' $(FORMAL_BUILD)/$*.log); \
	    echo "FAIL formal-$*: $${status:-no result}"; \
	    exit 1; \
	  fi
