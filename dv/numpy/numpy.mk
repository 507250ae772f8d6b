NUMPY_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
NUMPY_BUILD ?= $(NUMPY_ROOT)/build/numpy
NUMPY_PYTHON ?= /usr/bin/python3
NUMPY_DIR := $(NUMPY_ROOT)/dv/numpy
NUMPY_LIBRARY := $(NUMPY_BUILD)/libtsh_corr.so
NUMPY_MODEL := $(addprefix $(NUMPY_ROOT)/dv/model/,tsh_model_fft.c tsh_model_corr.c)

.PHONY: test-numpy

# a missing numpy stops the target, so the check never counts as passed
test-numpy: $(NUMPY_LIBRARY)
	$(NUMPY_PYTHON) -c "import numpy"
	@status=0; \
	for check in check_fft check_peaks; do \
	  cd $(NUMPY_DIR) && $(NUMPY_PYTHON) $$check.py --library $(NUMPY_LIBRARY) \
	    > $(NUMPY_BUILD)/$$check.log 2>&1; \
	  rc=$$?; cat $(NUMPY_BUILD)/$$check.log; \
	  if [ $$rc -ne 0 ]; then status=1; echo "FAIL $$check: exit $$rc"; fi; \
	done; \
	exit $$status

$(NUMPY_LIBRARY): $(NUMPY_MODEL) $(NUMPY_ROOT)/dv/model/tsh_model_corr.h
	mkdir -p $(NUMPY_BUILD)
	$(CC) -std=c99 -O2 -Wall -Wextra -shared -fPIC -o $@ $(NUMPY_MODEL)
