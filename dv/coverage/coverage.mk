COV_ROOT := $(CURDIR)/$(BUILD)/coverage
COV_DIR := $(CURDIR)/dv/coverage
COV_JOBS ?= 2
COV_MINIMUM ?= 90

.PHONY: coverage coverage-build

coverage-build:
	$(MAKE) -f dv/tb/tb.mk TB_BUILD_ROOT=$(COV_ROOT)/tb TB_JOBS=$(COV_JOBS) TB_CFLAGS= \
		TB_EXTRA_VFLAGS="--coverage-line --coverage-user -MAKEFLAGS OPT_SLOW=-O0 $(COV_DIR)/tsh_coverage.vlt" \
		tb-build-default

coverage: coverage-build
	$(COV_DIR)/run_coverage.sh $(COV_ROOT) $(COV_JOBS) $(COV_MINIMUM)
