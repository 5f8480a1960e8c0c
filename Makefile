# =============================================================================
# Makefile : lint, test and elaboration of Primrose-PKA
# =============================================================================

ROOT      := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
BUILD     := $(ROOT)/build
VERILATOR ?= verilator
SLANG     ?= slang
VERIBLE   ?= verible-verilog-format
JOBS      ?= 2

# One test target per core runs at a time. Each Verilator build compiles with
# two jobs, so builds overlap the single-threaded runs of the other targets.
TEST_PARALLEL ?= $(JOBS)

# Model files are compiled one by one rather than in groups, so that a mutant
# copy recompiles only the files that its fault changes
VFLAGS_PLAIN  := --assert --x-assign unique --x-initial unique --output-groups 0
VFLAGS_COMMON := $(VFLAGS_PLAIN)

# Every simulation build counts lines, branches and cover points, so that the
# runs of make test leave the data that make coverage checks. COVERAGE=0
# builds without the counters, as do the mutant copies of MUTANTS_PLAIN.
COVERAGE ?= 1
include $(ROOT)/dv/coverage/coverage.mk
ifeq ($(COVERAGE),1)
VFLAGS_COMMON += $(COVERAGE_VFLAGS)
endif

# Compiler cache in the build folder
# Every C++ compile of a Verilator build goes through it, so targets and
# mutant copies that compile the same model code share the object files. The
# base folder makes paths inside the repository relative, and the mutant
# copies repeat the repository's layout below it.
OBJCACHE := $(if $(shell command -v ccache 2>/dev/null),ccache)
export OBJCACHE
export CCACHE_DIR        := $(BUILD)/ccache
export CCACHE_BASEDIR    := $(ROOT)
export CCACHE_NOHASHDIR  := 1
export CCACHE_SLOPPINESS := pch_defines,time_macros,include_file_mtime,include_file_ctime

TOP       := primrose_pka
TOP_LIST  := $(ROOT)/rtl/primrose_pka.f
RTL_FILES := $(filter-out %pri_pkg.sv,$(wildcard $(ROOT)/rtl/*.sv)) $(ROOT)/rtl/pri_pkg.sv

UNIT_TESTS :=

.PHONY: all lint lint-verilator lint-slang lint-format format test test-units-extended test-long elab clean

all: lint test coverage formal elab

# =============================================================================
# Tests
# =============================================================================

include $(sort $(wildcard $(ROOT)/dv/unit/*/unit.mk))
-include $(ROOT)/dv/model/model.mk
-include $(ROOT)/dv/top/top.mk
include $(ROOT)/dv/mutants/mutants.mk
include $(ROOT)/dv/formal/formal.mk
include $(ROOT)/dv/equiv/equiv.mk

# Mutants of the units whose own tests pass join the test run
UNIT_TESTS += mutants-ci

# Unit runs outside CI
# These run in make test-units-extended, and so in make test-long, to keep
# the CI command within its time limit. The modules they measure keep 90% of
# lines and branches from the runs of make test. The point sequencer's job
# runs leave CI, while its schedule run, which shares their build, and the
# ECDSA_VERIFY bench, whose model comes from that build through the compiler
# cache, stay in.
UNIT_EXTENDED := test-pri_ecc test-pri_mont_half test-fv_mont

# Longest targets start first, so that the top-level run overlaps the rest.
# The mutant run builds the unmodified unit testbenches first, which fills the
# compiler cache for the unit tests (all but those of MUTANTS_PLAIN). The
# ECDSA_VERIFY bench starts after the schedule run has built the model that
# it shares.
TEST_ORDER := test-top mutants-ci test-pri_compute test-pri_ecc-schedule test-pri_mont \
  test-pri_ecc_verify test-pri_ring test-pri_key test-pri_csr
TEST_LIST  := $(filter $(UNIT_TESTS),$(TEST_ORDER)) \
  $(sort $(filter-out $(TEST_ORDER) $(UNIT_EXTENDED),$(UNIT_TESTS)))

# Every test target runs, expected failures are read from the known-failures
# list, and only an unexpected result fails the run. Each run but those of
# COVERAGE_SKIP writes its coverage data to a folder of its own.
test:
	TEST_PARALLEL=$(TEST_PARALLEL) COVERAGE_DATA=$(if $(filter 1,$(COVERAGE)),$(COVERAGE_DATA)) \
	  COVERAGE_SKIP="$(COVERAGE_SKIP)" $(ROOT)/dv/run_tests.sh $(TEST_LIST)

# Long sweeps, outside CI
# Every defined target named test-*-sweep, test-*-long or test-*-extended
# runs. Each entry of LONG_REQUIRED names the targets that may stand for one
# sweep, separated by '|', and the run fails when none of them is defined.
LONG_REQUIRED := test-top-extended|test-top-long test-pri_mont-sweep

test-units-extended:
	TEST_PARALLEL=$(TEST_PARALLEL) $(ROOT)/dv/run_tests.sh $(UNIT_EXTENDED)

test-long:
	@defined=$$($(MAKE) --no-print-directory -pRrq -f $(firstword $(MAKEFILE_LIST)) : \
	    2>/dev/null | sed -n 's/^\(test-[A-Za-z0-9_.-]*\):.*/\1/p' | sort -u); \
	missing=""; \
	for entry in $(patsubst %,'%',$(LONG_REQUIRED)); do \
	  echo "$$defined" | grep -qxE "$$entry" || missing="$$missing $$entry"; \
	done; \
	if [ -n "$$missing" ]; then echo "FAIL test-long: no target for$$missing"; exit 1; fi; \
	targets=$$(echo "$$defined" | grep -E -- '-(sweep|long|extended)$$' | grep -vx test-long); \
	TEST_PARALLEL=$(TEST_PARALLEL) $(ROOT)/dv/run_tests.sh $$targets

# =============================================================================
# Lint
# =============================================================================

lint: lint-verilator lint-slang lint-format

lint-verilator:
	$(VERILATOR) --lint-only -Wall $(ROOT)/rtl/lint.vlt -f $(TOP_LIST) --top-module $(TOP)

lint-slang:
	$(SLANG) -f $(TOP_LIST) --top $(TOP) -Werror

lint-format:
	@status=0; for file in $(RTL_FILES); do \
	  $(VERIBLE) --flagfile=$(ROOT)/.verible-format.flags --verify $$file >/dev/null 2>&1 \
	    || { echo "not formatted: $${file#$(ROOT)/}"; status=1; }; \
	done; exit $$status

format:
	$(VERIBLE) --flagfile=$(ROOT)/.verible-format.flags --inplace $(RTL_FILES)

# =============================================================================
# Tool-specific targets (elab, synth, pnr) live in the tools include
# =============================================================================

include $(ROOT)/tools/tools.mk

clean:
	rm -rf $(BUILD)
