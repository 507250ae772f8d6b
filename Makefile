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
params.min := 640 16 8
params.max := 4096 128 32

# Lint reads every build. Elaboration reads the default, min and max sets,
# which between them give each parameter every value of the other builds.
ELAB_BUILDS := default min max

gparams = -GMAX_LINE_WIDTH=$(word 1,$(params.$1)) -GCACHE_KB=$(word 2,$(params.$1)) -GMAX_OUTSTANDING_READS=$(word 3,$(params.$1))
sparams = -G MAX_LINE_WIDTH=$(word 1,$(params.$1)) -G CACHE_KB=$(word 2,$(params.$1)) -G MAX_OUTSTANDING_READS=$(word 3,$(params.$1))

.PHONY: all ci ci-targets lint elab test formal mutants
all: ci

# Each part of make ci runs in a make of its own, which records its processor
# time. The builds are parts of their own, and the longest parts come first.
CI_PARTS := tb-build test-top mutants formal cache-build test-cache elab lint fft-build test-fft \
	test-ram test-numpy test-model
ci-targets: $(addprefix ci-part-,$(CI_PARTS) coverage)
ci-part-test-top: ci-part-tb-build
ci-part-test-cache: ci-part-cache-build
ci-part-test-fft: ci-part-fft-build

ci-part-%:
	@mkdir -p $(BUILD)/ci
	@$(MAKE) $*; status=$$?; times > $(BUILD)/ci/$*.times; exit $$status

# coverage merges the runs of test-top, which runs once
ci-part-coverage: ci-part-test-top
	@mkdir -p $(BUILD)/ci
	@$(MAKE) coverage-report; status=$$?; times > $(BUILD)/ci/coverage.times; exit $$status

# Every sub-target runs below one shell, so its children's processor time covers
# them all. It is compared with the run time of the reference test of test-top.
# The ratio is above its target of 100 and stands in the known issues, so a
# ratio above it is reported and does not fail the run.
CI_REFERENCE = $(TB_REFERENCE)
CI_CPU_RATIO := 100

ci:
	@start=$$(date +%s); rm -rf $(BUILD)/ci; $(MAKE) -k ci-targets; status=$$?; \
	mkdir -p $(BUILD)/ci; times > $(BUILD)/ci/all.times; \
	for part in $(CI_PARTS) coverage; do \
	  awk -v p="$$part" 'NR == 2 { for (i = 1; i <= 2; i++) { split($$i, t, "m"); sum += t[1] * 60 + t[2] }; \
	    printf "ci: %s %.1f s of processor time\n", p, sum }' $(BUILD)/ci/$$part.times 2> /dev/null || \
	    echo "ci: $$part did not finish"; \
	done; \
	cpu=$$(awk 'NR == 2 { for (i = 1; i <= 2; i++) { split($$i, t, "m"); sum += t[1] * 60 + t[2] }; \
	  printf "%.1f", sum }' $(BUILD)/ci/all.times); \
	result=$$(grep -l -x -E '(PASS $(word 1,$(CI_REFERENCE))|FAIL $(word 1,$(CI_REFERENCE)):.*) \[$(word 2,$(CI_REFERENCE)) seed $(word 3,$(CI_REFERENCE))\]' \
	  $(TB_LOG_DIR)/*.result 2> /dev/null | head -n 1); \
	reference=$$(sed -n 's/^  time \([0-9.]*\) s wall, \([0-9.]*\) s processor.*/\2 \1/p' "$${result:-/dev/null}"); \
	if [ -z "$$reference" ]; then \
	  echo "ci: $$cpu s of processor time, and no run time of $(CI_REFERENCE)"; exit 1; \
	fi; \
	read -r reference_cpu reference_wall <<< "$$reference"; \
	ratio=$$(awk -v c="$$cpu" -v r="$$reference_cpu" 'BEGIN { printf "%.1f", c / r }'); \
	echo "ci: $$(( $$(date +%s) - start )) s, $$cpu s of processor time, $(CI_REFERENCE) took $$reference_cpu s of processor time ($$reference_wall s wall), ratio $$ratio against at most $(CI_CPU_RATIO)"; \
	awk -v r="$$ratio" 'BEGIN { exit !(r <= $(CI_CPU_RATIO)) }' || \
	  echo "ci: MISSED processor time above $(CI_CPU_RATIO) times $(CI_REFERENCE), a listed known issue"; \
	exit $$status

lint: $(addprefix lint-,$(BUILDS))

lint-%:
	verilator --lint-only -Wall --top-module tsh_top $(WAIVERS) -f $(RTL_F) $(call gparams,$*)
	slang --quiet --error-limit=20 --top tsh_top -f $(RTL_F) $(call sparams,$*)
	@echo "lint $*: clean"

elab: $(addprefix elab-,$(ELAB_BUILDS))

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

# run name, sby file and task
FORMAL_TASKS := prove:tsh_axi_arb:prove cover:tsh_axi_arb:cover bmc:tsh_axi_arb:bmc \
	stats_prove:tsh_stats:prove stats_cover:tsh_stats:cover lane_prove:tsh_filter_lane:prove \
	wr_prove:tsh_axi_wr_arb:prove wr_cover:tsh_axi_wr_arb:cover \
	raster_prove:tsh_raster_out:prove raster_cover:tsh_raster_out:cover \
	linebuf_prove:tsh_linebuf:prove linebuf_cover:tsh_linebuf:cover \
	tags_chroma_prove:tsh_cache_tags:prove_chroma tags_luma_prove:tsh_cache_tags:prove_luma \
	tags_cover:tsh_cache_tags:cover tags_cache_prove:tsh_cache_tags:prove_cache \
	tags_cache_cover:tsh_cache_tags:cover_cache mshr_prove:tsh_cache_mshr:prove \
	mshr_cover:tsh_cache_mshr:cover
formal_field = $(word $2,$(subst :, ,$(filter $1:%,$(FORMAL_TASKS))))

formal: $(addprefix formal-,$(foreach t,$(FORMAL_TASKS),$(firstword $(subst :, ,$t))))

formal-%:
	@test -n "$(call formal_field,$*,2)" || { echo "formal: no task named $*"; exit 1; }
	mkdir -p $(BUILD)/formal
	cd dv/formal && sby -f -d $(CURDIR)/$(BUILD)/formal/$* $(call formal_field,$*,2).sby $(call formal_field,$*,3)

# every row of the mutant table against its own test
mutants:
	dv/mutants/run_mutants.sh
