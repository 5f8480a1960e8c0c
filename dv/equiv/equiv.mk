# =============================================================================
# equiv.mk : RTL equivalence against the release RTL
# =============================================================================

EQUIV_DIR    := $(ROOT)/dv/equiv
EQUIV_BUILD  := $(BUILD)/equiv
# Commit whose RTL the long runs of record were made on
EQUIV_BASE   ?= 5a0f748
EQUIV_PROOFS := $(sort $(basename $(notdir $(wildcard $(EQUIV_DIR)/*.ys $(EQUIV_DIR)/*.sby))))
EQUIV_TARGETS := $(addprefix equiv-,$(EQUIV_PROOFS))

.PHONY: equiv $(EQUIV_TARGETS)

# Outside CI: every proof runs and any one that does not pass fails the target
equiv:
	TEST_PARALLEL=$(TEST_PARALLEL) $(ROOT)/dv/run_tests.sh $(EQUIV_TARGETS)

# A proof of a module that changed after the release names its own reference
EQUIV_BASE_ring_sched := 5e158ef

$(EQUIV_TARGETS): equiv-%:
	EQUIV_BASE=$(or $(EQUIV_BASE_$*),$(EQUIV_BASE)) $(EQUIV_DIR)/run_equiv.sh $* $(EQUIV_BUILD)/$*
