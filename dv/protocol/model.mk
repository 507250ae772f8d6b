# protocol models and replacement trace of tsh_cache, run outside CI

MODEL_BUILD ?= build/model
MODEL_TIMEOUT ?= 300
RUMUR ?= rumur
MODEL_CC ?= cc
MODEL_NAMES := tsh_cache_msg tsh_cache_pipe

.PRECIOUS: $(MODEL_BUILD)/%.c

.PHONY: model model-tools $(addprefix model-,$(MODEL_NAMES)) model-trace

model: $(addprefix model-,$(MODEL_NAMES)) model-trace

model-tools:
	@for tool in $(RUMUR) $(MODEL_CC) timeout; do \
	  command -v $$tool > /dev/null || { echo "model: $$tool not found (rumur is the Debian package rumur)"; exit 1; }; \
	done

$(MODEL_BUILD):
	mkdir -p $@

# the verifier exits non-zero on an error trace; a run past the time-out fails too
$(MODEL_BUILD)/%.c: dv/protocol/%.m | model-tools $(MODEL_BUILD)
	$(RUMUR) --pack-state off --output $@ $<

$(MODEL_BUILD)/%.verifier: $(MODEL_BUILD)/%.c
	$(MODEL_CC) -O2 -mcx16 -o $@ $< -lpthread

$(addprefix model-,$(MODEL_NAMES)): model-%: $(MODEL_BUILD)/%.verifier
	@echo "model: $* (time-out $(MODEL_TIMEOUT) s)"
	@timeout $(MODEL_TIMEOUT) $< > $(MODEL_BUILD)/$*.log 2>&1; status=$$?; \
	if [ $$status -ne 0 ] || ! grep -q "No error found" $(MODEL_BUILD)/$*.log; then \
	  grep -v "states explored in" $(MODEL_BUILD)/$*.log | tail -n 60; \
	  echo "model: $* FAILED (exit $$status, log $(MODEL_BUILD)/$*.log)"; exit 1; \
	fi; \
	grep "rules fired in" $(MODEL_BUILD)/$*.log | sed 's/^[[:space:]]*/model: $* /'

$(MODEL_BUILD)/tsh_cache_trace: dv/trace/tsh_cache_trace.c | model-tools $(MODEL_BUILD)
	$(MODEL_CC) -std=c99 -O2 -Wall -Wextra -o $@ $<

model-trace: $(MODEL_BUILD)/tsh_cache_trace
	@timeout $(MODEL_TIMEOUT) $< --sweep > $(MODEL_BUILD)/tsh_cache_trace.txt 2>&1; status=$$?; \
	cat $(MODEL_BUILD)/tsh_cache_trace.txt; \
	if [ $$status -ne 0 ]; then echo "model: trace FAILED (exit $$status)"; exit 1; fi
