# =============================================================================
# mutants.mk : RTL mutant campaign targets
# =============================================================================

MUTANTS_DIR   := $(ROOT)/dv/mutants
MUTANTS_BUILD := $(BUILD)/mutants
MUTANTS_JOBS  ?= 2
MUTANTS_ARGS  ?=

MUTANTS_RUN := python3 $(MUTANTS_DIR)/run.py --root $(ROOT) --table $(MUTANTS_DIR)/mutants.tsv \
  --build $(MUTANTS_BUILD) --jobs $(MUTANTS_JOBS) --verilator $(VERILATOR) \
  --vflags "$(VFLAGS_COMMON)" --equivalent $(MUTANTS_DIR)/equivalent.txt $(MUTANTS_ARGS)

.PHONY: mutants mutants-ci mutants-prove

# Every row of the table
mutants:
	$(MUTANTS_RUN)

# Only the rows of units that have joined CI
mutants-ci:
	$(MUTANTS_RUN) --units-file $(MUTANTS_DIR)/ci_units.txt

# Equivalence proofs of the surviving rows listed as equivalent
mutants-prove:
	python3 $(MUTANTS_DIR)/prove.py --root $(ROOT) --table $(MUTANTS_DIR)/mutants.tsv \
	  --list $(MUTANTS_DIR)/equivalent.txt --build $(MUTANTS_BUILD)
