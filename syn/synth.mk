SYN_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
SYN_BUILD ?= $(SYN_ROOT)/build/syn
SYN_CONFIG ?= $(SYN_ROOT)/syn/config.mk
SYN_FLOW = TMPDIR=/tmp $(MAKE) -C $(SYN_BUILD) -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(SYN_CONFIG) WORK_HOME=$(SYN_BUILD) NUM_CORES=$(shell nproc)

.PHONY: synth
synth:
	@[ -n "$(FLOW_HOME)" ] && [ -f "$(FLOW_HOME)/Makefile" ] || \
	  { echo "synth: FLOW_HOME does not hold OpenROAD-flow-scripts"; exit 1; }
	@mkdir -p $(SYN_BUILD)
	$(SYN_FLOW) synth
	$(SYN_FLOW) RUN_SCRIPT=$(SYN_ROOT)/syn/report.tcl RUN_LOG_NAME_STEM=synth_report run
