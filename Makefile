# =============================================================================
# Makefile : lint, test and elaboration of Primrose-PKA
# =============================================================================

ROOT      := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
BUILD     := $(ROOT)/build
VERILATOR ?= verilator
SLANG     ?= slang
VERIBLE   ?= verible-verilog-format
JOBS      ?= 2

# Test targets run side by side, each building with two threads
TEST_PARALLEL ?= $(shell n=$$(( $(JOBS) / 2 )); [ $$n -ge 1 ] && echo $$n || echo 1)

VFLAGS_COMMON := --assert --x-assign unique --x-initial unique

TOP       := primrose_pka
TOP_LIST  := $(ROOT)/rtl/primrose_pka.f
RTL_FILES := $(filter-out %pri_pkg.sv,$(wildcard $(ROOT)/rtl/*.sv)) $(ROOT)/rtl/pri_pkg.sv

UNIT_TESTS :=

.PHONY: all lint lint-verilator lint-slang lint-format format test elab clean

all: lint test elab

# =============================================================================
# Tests
# =============================================================================

include $(sort $(wildcard $(ROOT)/dv/unit/*/unit.mk))
-include $(ROOT)/dv/model/model.mk
-include $(ROOT)/dv/top/top.mk
include $(ROOT)/dv/mutants/mutants.mk
include $(ROOT)/dv/formal/formal.mk

# Mutants of the units whose own tests pass join the test run
UNIT_TESTS += mutants-ci

# Every test target runs, expected failures are read from the known-failures
# list, and only an unexpected result fails the run.
test:
	TEST_PARALLEL=$(TEST_PARALLEL) $(ROOT)/dv/run_tests.sh $(sort $(UNIT_TESTS))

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
