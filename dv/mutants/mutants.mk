# =============================================================================
# mutants.mk : RTL mutant campaign targets
# =============================================================================

MUTANTS_DIR    := $(ROOT)/dv/mutants
MUTANTS_BUILD  := $(BUILD)/mutants
MUTANTS_JOBS   ?= $(JOBS)
MUTANTS_CFLAGS ?=
MUTANTS_ARGS   ?=

# Each copy builds with its unit fragment's own options, so that the
# unmodified copy of a target shares every object file with the unit test's
# build through the compiler cache of the top Makefile, and a mutant copy
# recompiles only the model code that its fault changes. MUTANTS_CFLAGS adds
# C++ options to every copy, and MUTANTS_UNOPTIMISED names targets whose
# copies are built at -O0 instead.
MUTANTS_UNOPTIMISED ?=

# Copies of the MUTANTS_PLAIN targets build without coverage counters. A
# fault that removes a branch renumbers the counters of every later file, and
# the array rows then recompile most of the model, which costs more than the
# unit test's build loses from the cache.
MUTANTS_PLAIN ?= test-pri_mont-mutant

MUTANTS_RUN := python3 $(MUTANTS_DIR)/run.py --root $(ROOT) --table $(MUTANTS_DIR)/mutants.tsv \
  --build $(MUTANTS_BUILD) --jobs $(MUTANTS_JOBS) --verilator $(VERILATOR) \
  --vflags "$(VFLAGS_COMMON)" --cflags="$(MUTANTS_CFLAGS)" \
  $(foreach target,$(MUTANTS_UNOPTIMISED),--cflags-target=$(target)=-O0) \
  $(foreach target,$(MUTANTS_PLAIN),"--vflags-target=$(target)=$(VFLAGS_PLAIN)") \
  --equivalent $(MUTANTS_DIR)/equivalent.txt --waived $(MUTANTS_DIR)/waived.txt $(MUTANTS_ARGS)

.PHONY: mutants mutants-ci mutants-prove mutants-redraw

include $(MUTANTS_DIR)/targets.mk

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

# Rows whose line is gone, or that did not build in the last run, leave the
# table, and a new draw brings each class back to 15 rows
mutants-redraw:
	python3 $(MUTANTS_DIR)/draw.py --root $(ROOT) --refill \
	  --results $(MUTANTS_BUILD)/results.tsv
