SYN_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
SYN_BUILD ?= $(SYN_ROOT)/build/syn
SYN_MIN_BUILD ?= $(SYN_ROOT)/build/syn_min
SYN_MIN_PARAMS := MAX_LINE_WIDTH 640 CACHE_KB 16 MAX_OUTSTANDING_READS 8
SYN_CONFIG ?= $(SYN_ROOT)/syn/config.mk
SYNTH_CORES ?= 2
SYNTH_TIMEOUT ?= 3h
SYNTH_FLOW_ARGS ?=

# units in the order they are synthesized, the cache last because it is the slowest
SYNTH_ALL_UNITS := tsh_ctrl tsh_ingress tsh_linebuf tsh_writer tsh_axi_arb tsh_stats \
  tsh_search tsh_matcher tsh_mcfetch tsh_filter tsh_fft tsh_corr tsh_cache
SYNTH_UNITS ?= $(SYNTH_ALL_UNITS)

# The speed script of ABC ran for over an hour on the cache's
# flip-flop tag array, so the cache is mapped with the area script.
SYNTH_AREA_UNITS ?= tsh_cache

syn_flow = TMPDIR=/tmp timeout $(SYNTH_TIMEOUT) $(MAKE) --no-print-directory -C $(SYN_BUILD)/$1 \
  -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(SYN_CONFIG) WORK_HOME=$(SYN_BUILD)/$1 \
  NUM_CORES=$(SYNTH_CORES) DESIGN_NAME=$1 ABC_AREA=$(if $(filter $1,$(SYNTH_AREA_UNITS)),1,0) \
  $(SYNTH_FLOW_ARGS)
syn_reports = $(SYN_BUILD)/$1/reports/asap7/$1/base

.PHONY: synth synth-top synth-top-min synth-summary synth-check-flow
synth-check-flow:
	@[ -n "$(FLOW_HOME)" ] && [ -f "$(FLOW_HOME)/Makefile" ] || \
	  { echo "synth: FLOW_HOME does not hold OpenROAD-flow-scripts"; exit 1; }

# One unit's run never stops the others, so the summary can name every
# unit that failed. The summary fails for a failed or missing unit.
synth-run-%: synth-check-flow
	@mkdir -p $(SYN_BUILD)/$*
	@rm -f $(call syn_reports,$*)/synth_unit.txt
	@echo "synth: $* started, log $(SYN_BUILD)/$*/synth.log"
	@echo started > $(SYN_BUILD)/$*/status
	@if { $(call syn_flow,$*) synth && \
	  $(call syn_flow,$*) RUN_SCRIPT=$(SYN_ROOT)/syn/report.tcl RUN_LOG_NAME_STEM=synth_report run; \
	} > $(SYN_BUILD)/$*/synth.log 2>&1; then \
	  echo finished > $(SYN_BUILD)/$*/status; \
	else \
	  echo failed > $(SYN_BUILD)/$*/status; \
	  echo "synth: $* failed, see $(SYN_BUILD)/$*/synth.log"; \
	fi

synth: $(addprefix synth-run-,$(SYNTH_UNITS))
	@python3 $(SYN_ROOT)/syn/summary.py $(SYN_BUILD) $(SYNTH_ALL_UNITS)

synth-unit-%: synth-run-%
	@python3 $(SYN_ROOT)/syn/summary.py --instances $(SYN_BUILD) $*

synth-summary:
	@python3 $(SYN_ROOT)/syn/summary.py $(SYN_BUILD) $(SYNTH_ALL_UNITS)

synth-top: synth-run-tsh_top
	@python3 $(SYN_ROOT)/syn/summary.py --instances $(SYN_BUILD) tsh_top

# the min build, whose netlist the gate-level runs take
synth-top-min:
	@$(MAKE) --no-print-directory synth-top SYN_BUILD=$(SYN_MIN_BUILD) \
	  "VERILOG_TOP_PARAMS=$(SYN_MIN_PARAMS)"
