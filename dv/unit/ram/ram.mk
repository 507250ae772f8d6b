RAM_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)
RAM_BUILD := $(RAM_ROOT)/build/ram
RAM_TIMEOUT := 300

# The random stimulus draws 64-bit words and uses only part of each. The runs
# take a few seconds at most, so everything is compiled at -O0.
RAM_VERILATOR_FLAGS := --binary --timing --assert -Wall -Wno-UNUSEDSIGNAL -j 0 \
  --timescale 1ns/1ps -MAKEFLAGS "OPT_FAST=-O0 OPT_GLOBAL=-O0" $(RAM_EXTRA_FLAGS)

RAM_WRAPPERS := $(addprefix $(RAM_ROOT)/rtl/common/,tsh_ram_sp.sv tsh_ram_sp_macro.sv \
  tsh_ram_1r1w.sv tsh_ram_1r1w_macro.sv) $(sort $(wildcard $(RAM_ROOT)/rtl/common/macros/*.sv))
RAM_TB_SOURCES := $(RAM_WRAPPERS) $(addprefix $(RAM_ROOT)/dv/unit/ram/,tsh_unit_rand_pkg.sv \
  tsh_ram_sp_test.sv tsh_ram_1r1w_test.sv tsh_ram_tb.sv)
TILING_TB_SOURCES := $(RAM_WRAPPERS) $(addprefix $(RAM_ROOT)/dv/unit/ram/,tsh_macro_census_pkg.sv \
  tsh_macro_census.sv tsh_ram_tiling_test.sv tsh_ram_tiling_tb.sv)
FIFO_TB_SOURCES := $(addprefix $(RAM_ROOT)/,rtl/common/tsh_fifo.sv rtl/common/tsh_skid.sv \
  dv/checkers/tsh_ref_queue.sv dv/checkers/tsh_fifo_chk.sv dv/checkers/tsh_skid_chk.sv dv/checkers/tsh_common_binds.sv \
  dv/unit/ram/tsh_unit_rand_pkg.sv dv/unit/ram/tsh_fifo_test.sv dv/unit/ram/tsh_skid_test.sv \
  dv/unit/ram/tsh_fifo_tb.sv)

# run name, top module, extra flags, sources
define ram_run
	@mkdir -p $(RAM_BUILD)
	@echo "test-ram: $(1)"
	@if verilator $(RAM_VERILATOR_FLAGS) $(3) -Mdir $(RAM_BUILD)/$(1) --top-module $(2) \
	    -o $(2) $(4) > $(RAM_BUILD)/$(1).build.log 2>&1; then \
	  timeout $(RAM_TIMEOUT) $(RAM_BUILD)/$(1)/$(2) > $(RAM_BUILD)/$(1).log 2>&1; \
	  echo $$? > $(RAM_BUILD)/$(1).rc; \
	else \
	  cp $(RAM_BUILD)/$(1).build.log $(RAM_BUILD)/$(1).log; echo build > $(RAM_BUILD)/$(1).rc; \
	fi
endef

# a mutant copy of the tree builds only the runs it needs
RAM_RUNS ?= array macros tiling fifo

.PHONY: test-ram
test-ram:
	$(if $(filter array,$(RAM_RUNS)),$(call ram_run,array,tsh_ram_tb,,$(RAM_TB_SOURCES)))
	$(if $(filter macros,$(RAM_RUNS)),$(call ram_run,macros,tsh_ram_tb,-DTSH_USE_MACROS,$(RAM_TB_SOURCES)))
	$(if $(filter tiling,$(RAM_RUNS)),$(call ram_run,tiling,tsh_ram_tiling_tb,-DTSH_USE_MACROS,$(TILING_TB_SOURCES)))
	$(if $(filter fifo,$(RAM_RUNS)),$(call ram_run,fifo,tsh_fifo_tb,,$(FIFO_TB_SOURCES)))
	@passed=0; failed=0; \
	for run in $(RAM_RUNS); do \
	  log=$(RAM_BUILD)/$$run.log; rc=$$(cat $(RAM_BUILD)/$$run.rc); \
	  passed=$$((passed + $$(grep -c '^PASS' $$log))); \
	  failed=$$((failed + $$(grep -c '^FAIL' $$log))); \
	  grep '^FAIL' $$log | sed "s/^/$$run: /"; \
	  if [ "$$rc" != 0 ]; then \
	    failed=$$((failed + 1)); \
	    echo "FAIL $$run: exit $$rc, see $$log"; tail -n 5 $$log; \
	  fi; \
	done; \
	echo "$$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]
