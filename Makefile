SHELL := /bin/bash
export TMPDIR := /tmp

BUILD := build
RTL_F := rtl/tsh.f
WAIVERS := rtl/lint/waivers.vlt

# build name: MAX_LINE_WIDTH CACHE_KB MAX_OUTSTANDING_READS
BUILDS := default w640 w4096 c16 c128 r8 r32
params.default := 1920 64 24
params.w640 := 640 64 24
params.w4096 := 4096 64 24
params.c16 := 1920 16 24
params.c128 := 1920 128 24
params.r8 := 1920 64 8
params.r32 := 1920 64 32

gparams = -GMAX_LINE_WIDTH=$(word 1,$(params.$1)) -GCACHE_KB=$(word 2,$(params.$1)) -GMAX_OUTSTANDING_READS=$(word 3,$(params.$1))
sparams = -G MAX_LINE_WIDTH=$(word 1,$(params.$1)) -G CACHE_KB=$(word 2,$(params.$1)) -G MAX_OUTSTANDING_READS=$(word 3,$(params.$1))

.PHONY: all ci lint elab test formal mutants
all: ci
ci: lint elab test coverage formal mutants

lint: $(addprefix lint-,$(BUILDS))

lint-%:
	verilator --lint-only -Wall --top-module tsh_top $(WAIVERS) -f $(RTL_F) $(call gparams,$*)
	slang --quiet --error-limit=20 --top tsh_top -f $(RTL_F) $(call sparams,$*)
	@echo "lint $*: clean"

elab: $(addprefix elab-,$(BUILDS))

elab-%:
	syn/elab.sh -f $(RTL_F) $(call gparams,$*)

include dv/model/model.mk
include dv/unit/ram/ram.mk
include dv/unit/fft/fft.mk
include dv/unit/cache/cache.mk
include dv/numpy/numpy.mk
include dv/tb/tb.mk
include dv/coverage/coverage.mk
include dv/protocol/model.mk
include syn/synth.mk
include syn/pnr.mk
include dv/gate/gate.mk

test: test-model test-ram test-cache test-fft test-numpy test-top

formal:
	mkdir -p $(BUILD)/formal
	cd dv/formal && sby -f -d $(CURDIR)/$(BUILD)/formal/prove tsh_axi_arb.sby prove
	cd dv/formal && sby -f -d $(CURDIR)/$(BUILD)/formal/cover tsh_axi_arb.sby cover
	cd dv/formal && sby -f -d $(CURDIR)/$(BUILD)/formal/bmc tsh_axi_arb.sby bmc
	cd dv/formal && sby -f -d $(CURDIR)/$(BUILD)/formal/stats_prove tsh_stats.sby prove
	cd dv/formal && sby -f -d $(CURDIR)/$(BUILD)/formal/stats_cover tsh_stats.sby cover
	cd dv/formal && sby -f -d $(CURDIR)/$(BUILD)/formal/lane_prove tsh_filter_lane.sby prove
	cd dv/formal && sby -f -d $(CURDIR)/$(BUILD)/formal/wr_prove tsh_axi_wr_arb.sby prove
	cd dv/formal && sby -f -d $(CURDIR)/$(BUILD)/formal/wr_cover tsh_axi_wr_arb.sby cover
	cd dv/formal && sby -f -d $(CURDIR)/$(BUILD)/formal/raster_prove tsh_raster_out.sby prove
	cd dv/formal && sby -f -d $(CURDIR)/$(BUILD)/formal/raster_cover tsh_raster_out.sby cover
	cd dv/formal && sby -f -d $(CURDIR)/$(BUILD)/formal/linebuf_prove tsh_linebuf.sby prove
	cd dv/formal && sby -f -d $(CURDIR)/$(BUILD)/formal/linebuf_cover tsh_linebuf.sby cover
	cd dv/formal && sby -f -d $(CURDIR)/$(BUILD)/formal/tags_chroma_prove tsh_cache_tags.sby prove_chroma
	cd dv/formal && sby -f -d $(CURDIR)/$(BUILD)/formal/tags_luma_prove tsh_cache_tags.sby prove_luma
	cd dv/formal && sby -f -d $(CURDIR)/$(BUILD)/formal/tags_cover tsh_cache_tags.sby cover
	cd dv/formal && sby -f -d $(CURDIR)/$(BUILD)/formal/tags_cache_prove tsh_cache_tags.sby prove_cache
	cd dv/formal && sby -f -d $(CURDIR)/$(BUILD)/formal/tags_cache_cover tsh_cache_tags.sby cover_cache
	cd dv/formal && sby -f -d $(CURDIR)/$(BUILD)/formal/mshr_prove tsh_cache_mshr.sby prove
	cd dv/formal && sby -f -d $(CURDIR)/$(BUILD)/formal/mshr_cover tsh_cache_mshr.sby cover

# every row of the mutant table against its own test
mutants:
	dv/mutants/run_mutants.sh
