# =============================================================================
# formal.mk : SymbiYosys proofs
# =============================================================================

FORMAL_DIR     := $(ROOT)/dv/formal
FORMAL_BUILD   := $(BUILD)/formal
FORMAL_PROOFS  := ring mont_k4 mont_k2 mont_k2_nprime mont_k2_chain
FORMAL_TARGETS := $(addprefix formal-,$(FORMAL_PROOFS))
SBY            ?= sby

# Unit file list that each proof reads its RTL from
FORMAL_LIST_ring    := pri_ring.f
FORMAL_LIST_mont_k4 := pri_mont.f
FORMAL_LIST_mont_k2 := pri_mont.f
FORMAL_LIST_mont_k2_nprime := pri_mont.f
FORMAL_LIST_mont_k2_chain  := pri_mont.f

.PHONY: formal $(FORMAL_TARGETS)

# Every proof runs, longest first, and a failed proof that is not in the
# known-failures list fails the target
formal:
	TEST_PARALLEL=$(TEST_PARALLEL) $(ROOT)/dv/run_tests.sh $(FORMAL_TARGETS)

# The .sby file of a proof takes its RTL from the unit file list, so that a
# file added to the unit needs no edit here
$(FORMAL_BUILD)/%.sby: $(FORMAL_DIR)/%.sby $(ROOT)/rtl/pri_ring.f $(ROOT)/rtl/pri_mont.f
	@mkdir -p $(FORMAL_BUILD)
	@list=$(ROOT)/rtl/$(FORMAL_LIST_$*); \
	  names=$$(sed -n 's|^rtl/||p' $$list | tr '\n' ' '); \
	  files=$$(sed -n "s|^rtl/|$(ROOT)/rtl/|p" $$list | tr '\n' ' '); \
	  test -n "$$names" || { echo "FAIL formal-$*: no RTL in $$list"; exit 1; }; \
	  awk -v root="$(ROOT)" -v names="$$names" -v files="$$files" \
	    '{ gsub("@ROOT@", root); gsub("@RTL_NAMES@", names) } \
	     /^@RTL_FILES@$$/ { n = split(files, list, " "); \
	                        for (i = 1; i <= n; i++) print list[i]; next } { print }' \
	    $< > $@

# A proof passes only on the PASS status of its run. The time limit and the
# depth are those of the .sby file, and a failed, undecided or timed-out run,
# or an error in the set-up, fails the target with the last step it reached.
$(FORMAL_TARGETS): formal-%: $(FORMAL_BUILD)/%.sby
	@rm -rf $(FORMAL_BUILD)/$*
	@depth=$$(sed -n 's/^depth[[:space:]]*//p' $<); \
	  limit=$$(sed -n 's/^timeout[[:space:]]*//p' $<); \
	  cd $(FORMAL_BUILD) && \
	  if $(SBY) -d $(FORMAL_BUILD)/$* $< > $(FORMAL_BUILD)/$*.log 2>&1 && \
	     grep -q 'DONE (PASS' $(FORMAL_BUILD)/$*.log; then \
	    grep 'summary:' $(FORMAL_BUILD)/$*.log; \
	    echo "MEASURE formal_$*_depth $$depth"; \
	    echo "PASS formal-$*: bounded proof to depth $$depth"; \
	  else \
	    tail -n 20 $(FORMAL_BUILD)/$*.log; \
	    status=$$(sed -n 's/.*DONE (\([A-Z]*\).*/\1/p' $(FORMAL_BUILD)/$*.log); \
	    step=$$(sed -n -e 's/.*Checking assertions in step \([0-9]*\).*/\1/p' \
	      -e 's/.*engine_0: \([0-9]*\) + : Var.*/\1/p' $(FORMAL_BUILD)/$*.log | tail -n 1); \
	    echo "MEASURE formal_$*_step $${step:-none}"; \
	    echo "FAIL formal-$*: $${status:-no result} at step $${step:-none} of $$depth," \
	      "time limit $$limit s"; \
	    exit 1; \
	  fi
