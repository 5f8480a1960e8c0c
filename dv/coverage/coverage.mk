# =============================================================================
# coverage.mk : line and branch coverage of the RTL
# =============================================================================

COVERAGE_DIR   := $(ROOT)/dv/coverage
COVERAGE_BUILD := $(BUILD)/coverage
COVERAGE_DATA  := $(COVERAGE_BUILD)/data

# The mutant run simulates planted faults and the model self-test simulates
# no RTL, so neither leaves data.
COVERAGE_SKIP  := mutants-ci test-model
COVERAGE_TESTS  = $(filter-out $(COVERAGE_SKIP),$(TEST_LIST))

# Simulator options of every build. The testbench sources are not counted.
# Every model writes its data when it is destroyed (coverage_dump.cpp).
COVERAGE_VFLAGS := --coverage-line --coverage-user $(COVERAGE_DIR)/coverage.vlt \
                   $(COVERAGE_DIR)/coverage_dump.cpp -LDFLAGS -Wl,--wrap=_ZN13VerilatedSymsD2Ev

.PHONY: coverage coverage-report

# The check of the data that the last make test left, under the
# known-failures rule
coverage:
	TEST_PARALLEL=1 $(ROOT)/dv/run_tests.sh coverage-report

coverage-report:
	python3 $(COVERAGE_DIR)/coverage_report.py --root $(ROOT) --build $(COVERAGE_BUILD) \
	  --results $(BUILD)/test-logs --exclusions $(COVERAGE_DIR)/exclusions.txt \
	  --test-plan $(ROOT)/doc/test_plan.rst --tests "$(COVERAGE_TESTS)" \
	  --top-logs $(BUILD)/top/logs --top-tests "$(TOP_REGRESSION)" \
	  --long "test-top-long:$(TOP_LONG) $(TOP_FAULT_LONG)" --long "test-top-extended:$(TOP_EXTENDED)"
