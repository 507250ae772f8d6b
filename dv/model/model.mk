CMODEL_DIR := dv/model
CMODEL_BUILD := build/model-c
CMODEL_VLTSTD := $(shell verilator -getenv VERILATOR_ROOT)/include/vltstd
CMODEL_CFLAGS := -std=c99 -O2 -Wall -Wextra -I$(CMODEL_VLTSTD) -I$(CMODEL_DIR)
CMODEL_SOURCES := $(wildcard $(CMODEL_DIR)/*.c)
CMODEL_HEADERS := $(wildcard $(CMODEL_DIR)/*.h)
CMODEL_SELFTEST_SOURCES := $(wildcard $(CMODEL_DIR)/selftest/*.c)
CMODEL_SELFTEST_HEADERS := $(wildcard $(CMODEL_DIR)/selftest/*.h)

.PHONY: test-model

test-model: $(CMODEL_BUILD)/selftest
	$(CMODEL_BUILD)/selftest

$(CMODEL_BUILD)/selftest: $(CMODEL_SOURCES) $(CMODEL_HEADERS) \
		$(CMODEL_SELFTEST_SOURCES) $(CMODEL_SELFTEST_HEADERS)
	test -f $(CMODEL_VLTSTD)/svdpi.h
	mkdir -p $(CMODEL_BUILD)
	$(CC) $(CMODEL_CFLAGS) -I$(CMODEL_DIR)/selftest -o $@ $(CMODEL_SOURCES) $(CMODEL_SELFTEST_SOURCES)
