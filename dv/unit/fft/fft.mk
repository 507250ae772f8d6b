FFT_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)
FFT_BUILD ?= $(FFT_ROOT)/build/fft_tb
FFT_TIMEOUT := 1800
FFT_SEED := 1
FFT_TESTS := random impulse constant full_scale low_level textured products back_to_back \
  backpressure reset

FFT_RTL := $(addprefix $(FFT_ROOT)/rtl/,pkg/tsh_pkg.sv if/tsh_fft_if.sv common/tsh_ram_1r1w.sv \
  common/tsh_ram_1r1w_macro.sv common/tsh_fifo.sv common/tsh_skid.sv) \
  $(sort $(wildcard $(FFT_ROOT)/rtl/common/macros/*.sv)) \
  $(filter %_pkg.sv,$(sort $(wildcard $(FFT_ROOT)/rtl/fft/*.sv))) \
  $(filter-out %_pkg.sv,$(sort $(wildcard $(FFT_ROOT)/rtl/fft/*.sv)))
FFT_CHECKERS := $(addprefix $(FFT_ROOT)/dv/checkers/,tsh_fft_chk.sv tsh_fft_binds.sv \
  tsh_ref_queue.sv tsh_fifo_chk.sv tsh_skid_chk.sv tsh_common_binds.sv)
FFT_TB := $(FFT_ROOT)/dv/unit/fft/tsh_fft_tb.sv
FFT_DPI := $(FFT_ROOT)/dv/unit/fft/tsh_fft_tb_dpi.cpp
FFT_MODEL := $(addprefix $(FFT_ROOT)/dv/model/,tsh_model_fft.c tsh_model_corr.c)
FFT_MODEL_OBJS := $(patsubst %.c,$(FFT_BUILD)/model/%.o,$(notdir $(FFT_MODEL)))
FFT_VERILATOR_ROOT = $(shell verilator --getenv VERILATOR_ROOT)

FFT_VERILATOR_FLAGS := --binary --timing --assert -Wall -Wno-fatal --timescale 1ns/1ps \
  --x-assign unique --x-initial unique --build-jobs 2 -CFLAGS -O2 -CFLAGS -I$(FFT_ROOT)/dv/model

.PHONY: test-fft fft-build

fft-build: $(FFT_BUILD)/tsh_fft_tb

$(FFT_BUILD)/model/%.o: $(FFT_ROOT)/dv/model/%.c $(FFT_ROOT)/dv/model/tsh_model_corr.h
	mkdir -p $(dir $@)
	$(CC) -std=c99 -O2 -Wall -Wextra -I$(FFT_ROOT)/dv/model -c $< -o $@

# a missing source or a failed build stops here, so no test can pass without the design
$(FFT_BUILD)/tsh_fft_tb: $(FFT_RTL) $(FFT_CHECKERS) $(FFT_TB) $(FFT_DPI) $(FFT_MODEL_OBJS)
	@test -f $(FFT_ROOT)/rtl/fft/tsh_fft.sv || { echo "test-fft: rtl/fft/tsh_fft.sv is missing"; exit 1; }
	mkdir -p $(FFT_BUILD)
	verilator $(FFT_VERILATOR_FLAGS) -Mdir $(FFT_BUILD)/obj --top-module tsh_fft_tb -o tsh_fft_tb \
	  $(FFT_RTL) $(FFT_CHECKERS) $(FFT_TB) $(FFT_DPI) $(FFT_MODEL_OBJS) \
	  > $(FFT_BUILD)/build.log 2>&1 || { tail -40 $(FFT_BUILD)/build.log; exit 1; }
	cp $(FFT_BUILD)/obj/tsh_fft_tb $@

test-fft: $(FFT_BUILD)/tsh_fft_tb
	@passed=0; failed=0; \
	for test in $(FFT_TESTS); do \
	  log=$(FFT_BUILD)/$$test.log; \
	  timeout $(FFT_TIMEOUT) $(FFT_BUILD)/tsh_fft_tb +TEST=$$test +SEED=$(FFT_SEED) \
	    +verilator+seed+$(FFT_SEED) +verilator+rand+reset+2 > $$log 2>&1; \
	  rc=$$?; \
	  if [ $$rc -eq 0 ] && grep -q "^PASS $$test" $$log; then \
	    passed=$$((passed + 1)); grep "^PASS" $$log; \
	  else \
	    failed=$$((failed + 1)); \
	    grep "^FAIL" $$log || echo "FAIL $$test: exit $$rc without a result line, see $$log"; \
	    grep -A1 "^mismatch" $$log | head -4; \
	  fi; \
	done; \
	echo "test-fft: $$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]
