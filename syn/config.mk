export PLATFORM = asap7
export DESIGN_NAME ?= tsh_top
export DESIGN_NICKNAME ?= $(DESIGN_NAME)

TSH_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
TSH_FILE_LIST ?= $(TSH_ROOT)/rtl/tsh.f
TSH_FILE_ENTRIES := $(shell sed -e 's|//.*||' $(TSH_FILE_LIST))

# sources
# A unit reads the packages, interfaces and common blocks and its own folder,
# so a change elsewhere leaves its netlist current.
TSH_SOURCES := $(filter-out +%,$(TSH_FILE_ENTRIES))
TSH_UNIT_FOLDER := $(dir $(filter %/$(DESIGN_NAME).sv,$(TSH_SOURCES)))
TSH_SHARED := $(filter rtl/pkg/% rtl/if/% rtl/common/% %_pkg.sv,$(TSH_SOURCES))
TSH_UNIT_SOURCES := $(if $(filter tsh_top,$(DESIGN_NAME)),$(TSH_SOURCES),\
  $(filter $(TSH_SHARED) $(TSH_UNIT_FOLDER)%,$(TSH_SOURCES)))
export VERILOG_FILES = $(addprefix $(TSH_ROOT)/,$(TSH_UNIT_SOURCES))
export VERILOG_INCLUDE_DIRS = $(addprefix $(TSH_ROOT)/,$(subst +, ,$(patsubst +incdir+%,%,\
  $(filter +incdir+%,$(TSH_FILE_ENTRIES)))))
export VERILOG_TOP_PARAMS ?=
export SDC_FILE = $(TSH_ROOT)/syn/constraint.sdc

# Every macro that tsh_ram_sp and tsh_ram_1r1w can select. The flow takes the
# Liberty view of each, so the simulation models in the file list are ignored.
TSH_MACROS = fakeram7_128x64 fakeram7_256x32 fakeram7_256x34 fakeram7_256x256 \
  fakeram7_64x256 fakeram7_2048x39 fakeram7_64x21 fakeram7_64x25 fakeram7_64x28 \
  fakeram_256x64 fakeram_256x128 fakeram_512x8 fakeram_32x46 fakeram_64x20 fakeram_64x22 \
  fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
export ADDITIONAL_LEFS = $(foreach macro,$(TSH_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(TSH_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# synthesis
export SYNTH_HDL_FRONTEND = slang
# A unit synthesized as its own top keeps its interface ports.
export SYNTH_SLANG_ARGS = --allow-toplevel-iface-ports
# Without -noabc the coarse pass maps adders to slow ripple chains.
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE :=
# Units stay separate modules, so their area can be reported one by one.
export SYNTH_HIERARCHICAL = 1

# corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# floorplan and placement
export CORE_UTILIZATION ?= 40
export PLACE_DENSITY ?= 0.60
export MACRO_PLACE_HALO = 2 2
# The macro placer found no placement for the line buffer's 120 macros in the
# whole design, so there the macros are placed by a script.
export MACRO_PLACEMENT_TCL = $(if $(filter tsh_top,$(DESIGN_NAME)),$(TSH_ROOT)/syn/macro_place.tcl)

# hold repair after the clock tree and the global route
export PRE_CTS_TCL = $(TSH_ROOT)/syn/hold_repair.tcl
export PRE_GLOBAL_ROUTE_TCL = $(TSH_ROOT)/syn/hold_repair.tcl
