CACHE_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)
CACHE_BUILD := $(CACHE_ROOT)/build/cache_tb
CACHE_TESTS := $(CACHE_ROOT)/dv/unit/cache/tests.list
CACHE_KNOWN_FAILURES := $(CACHE_ROOT)/dv/unit/cache/known_failures.list
CACHE_TEST_TIMEOUT ?= 1800
CACHE_TEST_JOBS ?= 2

# build name: CACHE_KB MAX_OUTSTANDING_READS
CACHE_BUILDS := default small large
cache_params.default := 64 24
cache_params.small := 16 8
cache_params.large := 128 32

# The generated C++ is compiled at -O1. At -O0 each build is about two minutes shorter, but the
# tests run about 13 times slower.
CACHE_VERILATOR_FLAGS := --binary --timing --assert --x-assign unique --x-initial unique \
  --timescale 1ns/1ps -Wno-fatal -Wno-lint -Wno-style --build-jobs 2 \
  --top-module tsh_cache_tb -I$(CACHE_ROOT)/dv/unit/cache \
  -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1"

CACHE_RTL := $(CACHE_ROOT)/rtl/pkg/tsh_pkg.sv \
  $(addprefix $(CACHE_ROOT)/rtl/if/,tsh_ctx_if.sv tsh_rotate_if.sv tsh_cache_pin_if.sv \
  tsh_cache_read_if.sv tsh_axi_rd_if.sv) \
  $(sort $(wildcard $(CACHE_ROOT)/rtl/common/macros/*.sv)) \
  $(addprefix $(CACHE_ROOT)/rtl/common/,tsh_ram_sp.sv tsh_ram_sp_macro.sv tsh_ram_1r1w.sv \
  tsh_ram_1r1w_macro.sv tsh_fifo.sv tsh_skid.sv) \
  $(CACHE_ROOT)/rtl/cache/tsh_cache_pkg.sv \
  $(filter-out %_pkg.sv,$(sort $(wildcard $(CACHE_ROOT)/rtl/cache/*.sv)))
CACHE_CHECKERS := $(addprefix $(CACHE_ROOT)/dv/checkers/,tsh_cache_chk.sv tsh_cache_tags_chk.sv \
  tsh_cache_binds.sv tsh_ref_queue.sv tsh_fifo_chk.sv tsh_skid_chk.sv tsh_common_binds.sv)
CACHE_CHECKERS += $(addprefix $(CACHE_ROOT)/dv/checkers/,tsh_cache_mshr_chk.sv \
  tsh_cache_mshr_ghost.sv)
CACHE_TB := $(CACHE_ROOT)/dv/unit/ram/tsh_unit_rand_pkg.sv \
  $(addprefix $(CACHE_ROOT)/dv/unit/cache/,tsh_cache_tb_pkg.sv tsh_cache_fill_responder.sv \
  tsh_cache_tb.sv)
CACHE_TB_DEPS := $(CACHE_TB) $(wildcard $(CACHE_ROOT)/dv/unit/cache/*.svh)

cache_gparams = -GCACHE_KB=$(word 1,$(cache_params.$1)) \
  -GMAX_OUTSTANDING_READS=$(word 2,$(cache_params.$1))

.PHONY: test-cache cache-build $(addprefix cache-build-,$(CACHE_BUILDS))

cache-build: $(addprefix cache-build-,$(CACHE_BUILDS))

$(addprefix cache-build-,$(CACHE_BUILDS)): cache-build-%: $(CACHE_BUILD)/%/Vtsh_cache_tb

# every listed source must exist, so a missing checker or RTL file fails the build
$(CACHE_BUILD)/%/Vtsh_cache_tb: $(CACHE_RTL) $(CACHE_CHECKERS) $(CACHE_TB_DEPS)
	@mkdir -p $(CACHE_BUILD)/$*
	@echo "cache-build: $* (CACHE_KB $(word 1,$(cache_params.$*)), MAX_OUTSTANDING_READS $(word 2,$(cache_params.$*)))"
	@verilator $(CACHE_VERILATOR_FLAGS) $(call cache_gparams,$*) -Mdir $(CACHE_BUILD)/$*/obj \
	    -o Vtsh_cache_tb $(CACHE_RTL) $(CACHE_CHECKERS) $(CACHE_TB) \
	    > $(CACHE_BUILD)/$*/build.log 2>&1 || { tail -n 30 $(CACHE_BUILD)/$*/build.log; exit 1; }
	@cp $(CACHE_BUILD)/$*/obj/Vtsh_cache_tb $@

# The cache testbench does not count simulator errors, so the first one must
# stop it (error limit 1). It reports a run in one line, with the number of its
# errors and the first of them, and exits non-zero on every other fault, so it
# needs no closing line. A listed failure is known only with its listed message.
test-cache: cache-build
	TB_BINARY=Vtsh_cache_tb TB_RESULT_LABEL=cache TB_ERROR_LIMIT=1 TB_CLOSING_LINE= \
	  TB_WALL_UNIT=$(CACHE_TEST_TIMEOUT) TB_WALL_FACTOR=1 $(CACHE_ROOT)/dv/tb/run_tests.sh \
	  $(CACHE_BUILD) $(CACHE_TESTS) $(CACHE_KNOWN_FAILURES) $(CACHE_BUILD)/logs $(CACHE_TEST_JOBS)

# Generic gate counts of the default build, one line per module instance. The
# macros are black boxes, as in the flow.
CACHE_SYNTH := $(CACHE_ROOT)/build/cache_synth
CACHE_MACROS := $(basename $(notdir $(wildcard $(CACHE_ROOT)/rtl/common/macros/*.sv)))

.PHONY: synth-cache

synth-cache: $(CACHE_RTL)
	@mkdir -p $(CACHE_SYNTH)
	TMPDIR=/tmp yosys -q -l $(CACHE_SYNTH)/yosys.log -p "read_slang -D SYNTHESIS \
	  --ignore-assertions --keep-hierarchy --allow-toplevel-iface-ports --top tsh_cache \
	  $(addprefix --blackboxed-module ,$(CACHE_MACROS)) $(CACHE_RTL); \
	  hierarchy -check -top tsh_cache; synth -top tsh_cache; \
	  tee -q -o $(CACHE_SYNTH)/cells.txt stat -top tsh_cache"
	@awk '/^=== design hierarchy/ { tree = 1 } \
	  !tree && /^=== / { module = $$2 } \
	  !tree && /^ +[0-9]+ cells$$/ && module !~ /_macro|^fake/ { print $$1, module } \
	  tree && $$2 == "tsh_cache" { print $$1, "total"; found = 1; exit } \
	  END { exit !found }' $(CACHE_SYNTH)/cells.txt > $(CACHE_SYNTH)/summary.txt
	@sort -n -r $(CACHE_SYNTH)/summary.txt
