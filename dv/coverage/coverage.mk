# =============================================================================
# coverage.mk : line and branch coverage of the RTL
# =============================================================================

COVERAGE_DIR      := $(ROOT)/dv/coverage
COVERAGE_BUILD    := $(BUILD)/coverage
COVERAGE_DATA     := $(COVERAGE_BUILD)/data
COVERAGE_LOGS     := $(COVERAGE_BUILD)/logs
COVERAGE_PARALLEL ?= 2

# Every test target of the regression runs again on coverage builds, except
# the mutant run, which simulates planted faults, and the model self-test,
# which simulates no RTL
COVERAGE_SKIP  := mutants-ci test-model
COVERAGE_TESTS  = $(filter-out $(COVERAGE_SKIP),$(filter $(UNIT_TESTS),$(TEST_ORDER)) \
                  $(sort $(filter-out $(TEST_ORDER),$(UNIT_TESTS))))

# The unit and top-level builds take these options in place of their usual
# ones and put their objects under the coverage folder. Every model writes
# its data when it is destroyed (coverage_dump.cpp).
COVERAGE_VFLAGS := $(VFLAGS_COMMON) --coverage-line --coverage-user \
                   $(COVERAGE_DIR)/coverage_dump.cpp -LDFLAGS -Wl,--wrap=_ZN13VerilatedSymsD2Ev

.PHONY: coverage coverage-report

coverage:
	rm -rf $(COVERAGE_DATA) $(COVERAGE_LOGS)
	mkdir -p $(COVERAGE_DATA) $(COVERAGE_LOGS)
	@echo "coverage runs: $(COVERAGE_TESTS)"
	start=$$(date +%s); \
	  $(MAKE) --no-print-directory -j $(COVERAGE_PARALLEL) $(addprefix coverage-run-,$(COVERAGE_TESTS)); \
	  echo "MEASURE coverage_run_seconds $$(($$(date +%s) - start))"
	$(MAKE) --no-print-directory coverage-report

# Each run keeps its log and exit status, so one failure does not stop the rest
coverage-run-%:
	mkdir -p $(COVERAGE_DATA)/$* $(COVERAGE_LOGS)
	PRI_COVERAGE_DIR=$(COVERAGE_DATA)/$* $(MAKE) --no-print-directory -j 1 BUILD=$(COVERAGE_BUILD) \
	  JOBS=2 VFLAGS_COMMON="$(COVERAGE_VFLAGS)" $* > $(COVERAGE_LOGS)/$*.log 2>&1; \
	  echo $$? > $(COVERAGE_LOGS)/$*.status

coverage-report:
	python3 $(COVERAGE_DIR)/coverage_report.py --root $(ROOT) --build $(COVERAGE_BUILD) \
	  --exclusions $(COVERAGE_DIR)/exclusions.txt --test-plan $(ROOT)/doc/test_plan.rst \
	  --tests "$(COVERAGE_TESTS)" --top-tests "$(TOP_REGRESSION)"
