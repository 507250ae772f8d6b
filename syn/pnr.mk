PNR_BUILD ?= $(SYN_ROOT)/build/pnr
PNR_CORES ?= 2
PNR_TIMEOUT ?= 4h

# units below 50,000 cells, routed to the end as their own tops at the default parameters
PNR_UNITS ?= tsh_ingress tsh_writer tsh_ctrl tsh_stats tsh_axi_arb
PNR_UNIT_STAGE ?= finish

# The whole design is about 1.3 million cells, which this flow cannot route in
# the memory of one machine, so it stops after the global route.
PNR_TOP_STAGE ?= grt

# A unit as its own top has every interface signal as a pin, and the pins of
# the arbiter, the writer and control need a wider die perimeter than their
# cells do. The 2,385 pins of control at four tracks apart need 458 um of
# perimeter, which 40% gives as 390 um and 25% as 491 um.
pnr_utilization.tsh_axi_arb := 14
pnr_utilization.tsh_writer := 15
pnr_utilization.tsh_stats := 35
pnr_utilization.tsh_ctrl := 25

# At its minimum of two tracks the pin placer put 995 of the ingress's 1,322
# pins on one die edge beside three of its macros. Four tracks spread the
# pins over all four edges. The writer has no macro and keeps two tracks,
# because its 5,582 pins at four tracks would need a die of 5% utilization.
pnr_pins.tsh_ingress := -min_distance 4 -min_distance_in_tracks
pnr_pins.tsh_ctrl := -min_distance 4 -min_distance_in_tracks

# The ingress's first detailed route iteration left 7,955 violations, nearly
# all on M1 to M3 between standard cells (end-of-line keep-out, end of line and
# spacing on M2), after a global route without overflow. Global placement had
# packed its cells at the 0.60 target into the middle of a core that is 42%
# full, so its cells are spread over more of the core.
pnr_density.tsh_ingress := 0.45

pnr_flow = TMPDIR=/tmp timeout $(PNR_TIMEOUT) $(MAKE) --no-print-directory -C $(PNR_BUILD)/$1 \
  -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(SYN_CONFIG) WORK_HOME=$(PNR_BUILD)/$1 \
  NUM_CORES=$(PNR_CORES) DESIGN_NAME=$1 $(if $(pnr_utilization.$1),CORE_UTILIZATION=$(pnr_utilization.$1)) \
  $(if $(pnr_pins.$1),"PLACE_PINS_ARGS=$(pnr_pins.$1)") \
  $(if $(pnr_density.$1),PLACE_DENSITY=$(pnr_density.$1)) ABC_AREA=$(if $(filter $1,$(SYNTH_AREA_UNITS) tsh_top),1,0)

.PHONY: pnr pnr-min pnr-sub pnr-top pnr-summary

# A stage that fails leaves the earlier stages' results, which the report
# then reads, so one unit's failure never stops the others.
pnr-run-%: synth-check-flow
	@mkdir -p $(PNR_BUILD)/$*
	@echo "pnr: $* started, log $(PNR_BUILD)/$*/pnr.log"
	@$(call pnr_flow,$*) $(if $(filter tsh_top,$*),$(PNR_TOP_STAGE),$(PNR_UNIT_STAGE)) > $(PNR_BUILD)/$*/pnr.log 2>&1 || \
	  echo "pnr: $* stopped before its last stage, see $(PNR_BUILD)/$*/pnr.log"
	@$(call pnr_flow,$*) RUN_SCRIPT=$(SYN_ROOT)/syn/pnr_report.tcl RUN_LOG_NAME_STEM=pnr_report run \
	  > $(PNR_BUILD)/$*/pnr_report.log 2>&1 || echo "pnr: $* report failed, see $(PNR_BUILD)/$*/pnr_report.log"

pnr: $(addprefix pnr-run-,$(PNR_UNITS))
	@python3 $(SYN_ROOT)/syn/pnr_summary.py $(PNR_BUILD) $(PNR_UNITS)

# larger units at the min build, each with the parameters it has
PNR_MIN_BUILD ?= $(SYN_ROOT)/build/pnr_min
PNR_MIN_UNITS ?= tsh_linebuf tsh_matcher tsh_corr tsh_filter tsh_cache
pnr_min_params.tsh_linebuf := MAX_LINE_WIDTH 640
pnr_min_params.tsh_matcher := MAX_LINE_WIDTH 640
pnr_min_params.tsh_corr := MAX_LINE_WIDTH 640
pnr_min_params.tsh_filter := MAX_LINE_WIDTH 640
pnr_min_params.tsh_cache := CACHE_KB 16 MAX_OUTSTANDING_READS 8

pnr-min-run-%:
	@[ -n "$(pnr_min_params.$*)" ] || { echo "pnr: no min build parameters for $*"; exit 1; }
	@$(MAKE) --no-print-directory pnr-run-$* PNR_BUILD=$(PNR_MIN_BUILD) \
	  "VERILOG_TOP_PARAMS=$(pnr_min_params.$*)"

pnr-min: $(addprefix pnr-min-run-,$(PNR_MIN_UNITS))
	@python3 $(SYN_ROOT)/syn/pnr_summary.py $(PNR_MIN_BUILD) $(PNR_MIN_UNITS)

# The search engine, the FFT engine and the MC fetch stay past 50,000 cells at
# every size, so their sub-modules are laid out as their own tops. The parent's
# own logic between them is not laid out.
PNR_SUB_UNITS ?= tsh_search_sad tsh_fft_core tsh_fft_window tsh_fft_load \
  tsh_mcfetch_interp tsh_mcfetch_emit

pnr-sub: $(addprefix pnr-run-,$(PNR_SUB_UNITS))
	@python3 $(SYN_ROOT)/syn/pnr_summary.py $(PNR_BUILD) $(PNR_SUB_UNITS)

pnr-top: pnr-run-tsh_top
	@python3 $(SYN_ROOT)/syn/pnr_summary.py $(PNR_BUILD) tsh_top

pnr-summary:
	@python3 $(SYN_ROOT)/syn/pnr_summary.py $(PNR_BUILD) $(PNR_UNITS) $(PNR_SUB_UNITS) \
	  $(wildcard $(PNR_BUILD)/tsh_top)
