COV_DIR := $(CURDIR)/dv/coverage
COV_MINIMUM ?= 90
COV_REPORT = $(COV_DIR)/run_coverage.sh $(TB_LOG_DIR) $(TB_TEST_LIST) "$(TB_COVERAGE_BUILDS)" \
	$(COV_MINIMUM) $(CURDIR)/$(BUILD)/coverage

# the top-level runs of make test give the coverage, so the list runs once
TB_COVERAGE_BUILDS := default

.PHONY: coverage coverage-report

coverage: test-top
	$(COV_REPORT)

# the figures of the last test-top run, without running it
coverage-report:
	$(COV_REPORT)
