GATE_BUILD_ROOT ?= $(TSH_ROOT)/build/gate

# The default netlist of about 1.3 million cells is too large to simulate in
# reasonable time, so the gate-level runs take the min build's netlist.
GATE_DESIGN ?= min
GATE_SYN_BUILD.default := $(SYN_BUILD)
GATE_SYN_BUILD.min := $(SYN_MIN_BUILD)
GATE_NETLIST ?= $(GATE_SYN_BUILD.$(GATE_DESIGN))/tsh_top/results/asap7/tsh_top/base/1_2_yosys.v
GATE_PARAMS = $(TB_PARAMS_$(GATE_DESIGN))
GATE_DIR = $(GATE_BUILD_ROOT)/$(GATE_DESIGN)

# test name, seed and plusargs
GATE_TEST ?= pan 39 +WIDTH=640 +HEIGHT=128 +VX=7 +VY=-1 +FRAMES=4
GATE_SECONDS ?= 10800

# ASAP7 cell models of the platform. Verilator takes the flip-flops from
# dff.v and tsh_gate_flops.v, because it cannot run the sequential tables of
# the SEQ file.
GATE_CELLS = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_CELLS_ICARUS = $(wildcard $(GATE_CELLS)/*RVT*.v) $(GATE_CELLS)/empty.v
GATE_CELLS_VERILATOR = $(filter-out %SEQ_RVT_TT_220101.v,$(wildcard $(GATE_CELLS)/*RVT*.v)) \
  $(GATE_CELLS)/dff.v $(GATE_CELLS)/empty.v $(TSH_ROOT)/dv/gate/tsh_gate_flops.v
GATE_MACROS = $(wildcard $(TSH_ROOT)/rtl/common/macros/*.sv)

GATE_TB_SRCS = $(TSH_ROOT)/rtl/pkg/tsh_pkg.sv \
  $(TSH_ROOT)/dv/checkers/tsh_axi_chk.sv \
  $(TSH_ROOT)/dv/checkers/tsh_axis_chk.sv \
  $(TSH_ROOT)/dv/checkers/tsh_apb_chk.sv \
  $(GATE_DIR)/src/tsh_gate_binds.sv \
  $(filter-out %/tsh_tb_top.sv,$(TB_SRCS)) \
  $(GATE_DIR)/src/tsh_tb_top.sv

.PHONY: gate-x gate-test gate-check

gate-check:
	@[ -n "$(GATE_PARAMS)" ] || { echo "gate: no parameter set named $(GATE_DESIGN)"; exit 1; }
	@[ -f "$(GATE_NETLIST)" ] || { echo "gate: no netlist $(GATE_NETLIST)"; exit 1; }
	@[ -f "$(GATE_CELLS)/dff.v" ] && [ -f "$(GATE_CELLS)/empty.v" ] || \
	  { echo "gate: no ASAP7 cell models in $(GATE_CELLS)"; exit 1; }

gate-x: gate-check
	@mkdir -p $(GATE_DIR)
	iverilog -g2012 -o $(GATE_DIR)/gate_x.vvp -s tsh_gate_x_tb $(TSH_ROOT)/rtl/pkg/tsh_pkg.sv \
	  $(TSH_ROOT)/dv/gate/tsh_gate_x_tb.sv $(GATE_NETLIST) $(GATE_MACROS) $(GATE_CELLS_ICARUS) \
	  > $(GATE_DIR)/gate_x_build.log 2>&1 || { tail -20 $(GATE_DIR)/gate_x_build.log; exit 1; }
	timeout $(GATE_SECONDS) vvp -n $(GATE_DIR)/gate_x.vvp > $(GATE_DIR)/gate_x.log 2>&1; \
	  grep -v '^VCD\|^\$$finish' $(GATE_DIR)/gate_x.log | tail -25; \
	  grep -q '^PASS gate_x$$' $(GATE_DIR)/gate_x.log

$(GATE_DIR)/Vtsh_tb_top: $(GATE_NETLIST) $(TB_MODEL_OBJS) $(TB_SRCS) $(TB_DPI_SRCS) \
		$(TSH_ROOT)/dv/tests/tsh_tests.svh $(TSH_ROOT)/dv/checkers/tsh_top_binds.sv \
		$(TSH_ROOT)/dv/gate/variant.sh $(TSH_ROOT)/dv/gate/tsh_gate_flops.v | gate-check
	$(TSH_ROOT)/dv/gate/variant.sh $(TSH_ROOT) $(GATE_DIR)/src $(word 1,$(GATE_PARAMS)) \
	  $(word 3,$(GATE_PARAMS))
	cd $(TSH_ROOT) && $(VERILATOR) --binary --timing --assert --x-assign unique --x-initial unique \
	  --timescale 1ns/1ps -Wno-fatal -Wno-lint -Wno-style -Wno-SPECIFYIGN \
	  --top-module tsh_tb_top --build-jobs $(TB_JOBS) -I$(GATE_DIR)/src -I$(TSH_ROOT)/dv/tests \
	  -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0" -Mdir $(GATE_DIR)/obj \
	  +define+TSH_MAX_LINE_WIDTH=$(word 1,$(GATE_PARAMS)) \
	  +define+TSH_CACHE_KB=$(word 2,$(GATE_PARAMS)) \
	  +define+TSH_MAX_OUTSTANDING_READS=$(word 3,$(GATE_PARAMS)) \
	  $(GATE_TB_SRCS) $(GATE_NETLIST) $(GATE_MACROS) $(GATE_CELLS_VERILATOR) \
	  $(TB_DPI_SRCS) $(TB_MODEL_OBJS) -o Vtsh_tb_top > $(GATE_DIR)/build.log 2>&1 || \
	  { tail -40 $(GATE_DIR)/build.log; exit 1; }
	cp $(GATE_DIR)/obj/Vtsh_tb_top $@

# one top-level test against the model, through the run script of test-top
gate-test: gate-check $(GATE_DIR)/Vtsh_tb_top
	@echo "$(word 1,$(GATE_TEST)) $(GATE_DESIGN) $(wordlist 2,99,$(GATE_TEST))" > $(GATE_DIR)/gate.list
	TB_TEST_TIMEOUT=$(GATE_SECONDS) \
	  $(TSH_ROOT)/dv/tb/run_tests.sh $(GATE_BUILD_ROOT) $(GATE_DIR)/gate.list /dev/null \
	  $(GATE_DIR)/logs 1
