TSH_ROOT ?= $(CURDIR)
TB_BUILD_ROOT ?= $(TSH_ROOT)/build/tb
override TB_BUILD_ROOT := $(abspath $(TB_BUILD_ROOT))
TB_LOG_DIR ?= $(TB_BUILD_ROOT)/logs
TB_RTL_F ?= $(TSH_ROOT)/rtl/tsh.f
TB_MODEL_SRCS ?= $(wildcard $(TSH_ROOT)/dv/model/*.c)
TB_TEST_LIST ?= $(TSH_ROOT)/dv/tests/tests.list
TB_KNOWN_FAILURES ?= $(TSH_ROOT)/dv/tests/known_failures.list
TB_JOBS ?= $(shell nproc)
VERILATOR ?= verilator
# Verilator places CFLAGS after OPT_FAST and OPT_SLOW on the compile line, so an
# optimization level in TB_CFLAGS would override both.
TB_CFLAGS ?=
TB_OPT_FAST ?= -O2
TB_OPT_SLOW ?= -O1
TB_OPT_SLOW_raster ?= -O0
# the min and max builds run few and short tests, so their build time counts more
TB_OPT_FAST_min ?= -O1
TB_OPT_SLOW_min ?= -O0
TB_OPT_FAST_max ?= -O1
TB_OPT_SLOW_max ?= -O0
# The runtime library is compiled at -O3, because every assertion asks it
# whether assertions are enabled, and at its own -Os those calls take about
# 5% of a run.
TB_OPT_GLOBAL ?= -O3
# the first run of test-top, alone, whose wall time scales the wall-clock stop of the others
TB_REFERENCE ?= pan default 32

# Builds named here are instrumented, and every run of them writes its coverage data
# next to its log. The slow code is compiled at -O0 and without TB_CFLAGS, because
# the coverage tables take far longer to compile with optimization.
TB_COVERAGE_BUILDS ?=
TB_COVERAGE_VFLAGS := --coverage-line --coverage-user -MAKEFLAGS OPT_SLOW=-O0 \
	$(TSH_ROOT)/dv/coverage/tsh_coverage.vlt

# parameter sets: MAX_LINE_WIDTH CACHE_KB MAX_OUTSTANDING_READS
# The raster build has the default parameters without the coverage
# instrumentation, which makes a run about 1.5 times slower. Only the lines
# that the coverage merge needs run on the instrumented default build, and the
# other lines of the default parameters run on the raster build.
TB_BUILDS ?= default raster min max
TB_PARAMS_default := 1920 64 24
TB_PARAMS_raster := 1920 64 24
TB_PARAMS_min := 640 16 8
TB_PARAMS_max := 4096 128 32

TB_SRCS := \
	$(TSH_ROOT)/dv/tb/tsh_tb_pkg.sv \
	$(TSH_ROOT)/dv/tb/tsh_tb_axis_src.sv \
	$(TSH_ROOT)/dv/tb/tsh_tb_axis_sink.sv \
	$(TSH_ROOT)/dv/tb/tsh_tb_ddr.sv \
	$(TSH_ROOT)/dv/tb/tsh_tb_apb.sv \
	$(TSH_ROOT)/dv/tb/tsh_tb_scoreboard.sv \
	$(TSH_ROOT)/dv/tb/tsh_tb_peak_monitor.sv \
	$(TSH_ROOT)/dv/tb/tsh_tb_stats_probe.sv \
	$(TSH_ROOT)/dv/tb/tsh_tb_watchdog.sv \
	$(TSH_ROOT)/dv/tb/tsh_tb_fft_monitor.sv \
	$(TSH_ROOT)/dv/tests/tsh_tb_tests.sv \
	$(TSH_ROOT)/dv/tb/tsh_tb_top.sv
TB_CHECKERS := $(wildcard $(TSH_ROOT)/dv/checkers/*.sv)
TB_DPI_SRCS := $(TSH_ROOT)/dv/tb/tsh_tb_dpi.cpp
TB_RTL_SRCS = $(filter %.sv %.v,$(shell cat $(TB_RTL_F) 2>/dev/null))
TB_CC ?= cc
TB_VERILATOR_ROOT = $(shell $(VERILATOR) --getenv VERILATOR_ROOT)
TB_MODEL_OBJS = $(patsubst %.c,$(TB_BUILD_ROOT)/model/%.o,$(notdir $(TB_MODEL_SRCS)))

# The generated make of each build also reads tb_objects.mk, after its own
# rules, and builds its goal tb-grouped, which groups the single C++ files.
TB_VFLAGS := --binary --timing --assert --x-assign unique --x-initial unique \
	--timescale 1ns/1ps -O3 -Wno-fatal -Wno-lint -Wno-style \
	--top-module tsh_tb_top --build-jobs $(TB_JOBS) --output-groups 0 \
	-MAKEFLAGS "-f $(TSH_ROOT)/dv/tb/tb_objects.mk tb-grouped" -I$(TSH_ROOT)/dv/tests \
	$(TB_EXTRA_VFLAGS)

tb_opt = -MAKEFLAGS "OPT_FAST=$(or $(TB_OPT_FAST_$1),$(TB_OPT_FAST)) OPT_SLOW=$(or $(TB_OPT_SLOW_$1),$(TB_OPT_SLOW)) \
	OPT_GLOBAL=$(TB_OPT_GLOBAL)"
tb_build_vflags = $(call tb_opt,$1) $(if $(filter $1,$(TB_COVERAGE_BUILDS)),$(TB_COVERAGE_VFLAGS),$(TB_CFLAGS))

# the model is C, so it is compiled as C and linked in
vpath %.c $(sort $(dir $(TB_MODEL_SRCS)))

$(TB_BUILD_ROOT)/model/%.o: %.c $(wildcard $(TSH_ROOT)/dv/model/*.h)
	mkdir -p $(dir $@)
	$(TB_CC) -O2 -std=c11 -I$(TSH_ROOT)/dv/model -I$(TB_VERILATOR_ROOT)/include/vltstd -c $< -o $@

.PHONY: tb-build test-top test-long tb-flags-force $(addprefix tb-build-,$(TB_BUILDS))

tb-build: $(addprefix tb-build-,$(TB_BUILDS))

$(addprefix tb-build-,$(TB_BUILDS)): tb-build-%: $(TB_BUILD_ROOT)/%/Vtsh_tb_top

# a build whose flags changed is built again
.PRECIOUS: $(TB_BUILD_ROOT)/%/flags
$(TB_BUILD_ROOT)/%/flags: tb-flags-force
	@mkdir -p $(dir $@)
	@echo '$(call tb_build_vflags,$*) $(TB_EXTRA_VFLAGS)' | cmp -s - $@ || \
		echo '$(call tb_build_vflags,$*) $(TB_EXTRA_VFLAGS)' > $@

# the file list must exist, so a missing one fails the build
$(TB_BUILD_ROOT)/%/Vtsh_tb_top: $(TB_RTL_F) $(TB_SRCS) $(TSH_ROOT)/dv/tests/tsh_tests.svh \
		$(TSH_ROOT)/dv/tests/tsh_tests_frames.svh \
		$(TB_CHECKERS) $(TB_DPI_SRCS) $(TB_MODEL_OBJS) $(TB_RTL_SRCS) $(TB_BUILD_ROOT)/%/flags \
		$(TSH_ROOT)/dv/coverage/tsh_coverage.vlt $(TSH_ROOT)/dv/tb/tb_objects.mk
	@test -n "$(TB_MODEL_SRCS)" || { echo "tb: no model sources in dv/model"; exit 1; }
	@test -n "$(TB_PARAMS_$*)" || { echo "tb: no parameter set named $*"; exit 1; }
	mkdir -p $(TB_BUILD_ROOT)/$*
	cd $(TSH_ROOT) && $(VERILATOR) $(TB_VFLAGS) $(call tb_build_vflags,$*) -Mdir $(TB_BUILD_ROOT)/$*/obj \
		+define+TSH_MAX_LINE_WIDTH=$(word 1,$(TB_PARAMS_$*)) \
		+define+TSH_CACHE_KB=$(word 2,$(TB_PARAMS_$*)) \
		+define+TSH_MAX_OUTSTANDING_READS=$(word 3,$(TB_PARAMS_$*)) \
		-f $(TB_RTL_F) $(TB_CHECKERS) $(TB_SRCS) $(TB_DPI_SRCS) $(TB_MODEL_OBJS) \
		-o Vtsh_tb_top > $(TB_BUILD_ROOT)/$*/build.log 2>&1 || \
		{ tail -40 $(TB_BUILD_ROOT)/$*/build.log; exit 1; }
	cp $(TB_BUILD_ROOT)/$*/obj/Vtsh_tb_top $@

test-top: tb-build
	TB_REFERENCE="$(TB_REFERENCE)" $(TSH_ROOT)/dv/tb/run_tests.sh $(TB_BUILD_ROOT) $(TB_TEST_LIST) $(TB_KNOWN_FAILURES) \
		$(TB_LOG_DIR) $(TB_JOBS)

# the long list runs outside make ci
test-long: tb-build
	$(TSH_ROOT)/dv/tb/run_tests.sh $(TB_BUILD_ROOT) $(TSH_ROOT)/dv/tests/long.list \
		$(TB_KNOWN_FAILURES) $(TB_LOG_DIR)/long $(TB_JOBS)
