# =============================================================================
# mutants.mk : RTL mutant campaign targets
# =============================================================================

MUTANTS_DIR    := $(ROOT)/dv/mutants
MUTANTS_BUILD  := $(BUILD)/mutants
MUTANTS_JOBS   ?= $(JOBS)
MUTANTS_CFLAGS ?= -O1
MUTANTS_ARGS   ?=

# Copies of these targets build without optimisation, because their runs
# take seconds and their builds minutes
MUTANTS_UNOPTIMISED ?= test-pri_key test-pri_opmem test-pri_guard test-pri_ring-mutant

# Copies of one target differ in one file, so they share the object files of
# the others through the compiler cache. The cache sits in the build folder.
MUTANTS_CCACHE := $(if $(shell command -v ccache 2>/dev/null),ccache)
MUTANTS_ENV    := OBJCACHE=$(MUTANTS_CCACHE) CCACHE_DIR=$(MUTANTS_BUILD)/ccache \
  CCACHE_SLOPPINESS=pch_defines,time_macros,include_file_mtime,include_file_ctime

MUTANTS_RUN := $(MUTANTS_ENV) python3 $(MUTANTS_DIR)/run.py --root $(ROOT) --table $(MUTANTS_DIR)/mutants.tsv \
  --build $(MUTANTS_BUILD) --jobs $(MUTANTS_JOBS) --verilator $(VERILATOR) \
  --vflags "$(VFLAGS_COMMON)" --cflags="$(MUTANTS_CFLAGS)" \
  $(foreach target,$(MUTANTS_UNOPTIMISED),--cflags-target=$(target)=-O0) \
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
