# gcc's RTL global CSE takes about half the compile time of the evaluation
# functions at -O2, and the runs gain nothing measurable from it
override OPT_FAST += -fno-gcse

TB_OBJECTS_MK := $(lastword $(MAKEFILE_LIST))

# The test module is one coroutine that holds every test. At -O2 it takes gcc
# about a third of the build and gains the runs nothing over -Og, while at -O0
# its calls of the inline Verilator helpers cost the runs about 5%. It is
# compiled at -Og, with a precompiled header of its own.
TB_OPT_TESTS ?= -Og
TB_TEST_CLASSES := $(filter $(VM_PREFIX)_tsh_tb_tests__%,$(VM_CLASSES_FAST))
TB_TEST_OBJS := $(addsuffix .o,$(TB_TEST_CLASSES))
$(TB_TEST_OBJS): private override OPT_FAST = $(TB_OPT_TESTS)
$(TB_TEST_OBJS): private VK_PCH_I_FAST = $(CFG_CXXFLAGS_PCH_I) $(VK_PCH_H).tests
$(TB_TEST_OBJS): $(VK_PCH_H).tests.gch

$(VK_PCH_H).tests.gch: $(VK_PCH_H)
	$(OBJCACHE) $(CXX) $(TB_OPT_TESTS) $(CXXFLAGS) $(CPPFLAGS) $(CFG_CXXFLAGS_PCH) $< -o $@

# Verilator's own groups of files would put the test module into one with
# evaluation code, so Verilator writes single files and the goal tb-grouped
# joins them here. The other fast files and the slow files each go into
# TB_GROUPS groups of about equal size, in their order. One translation unit
# for several files lets gcc inline across them, which makes the runs about 5%
# faster than with single files, and the slow code compiles in half the time.
TB_GROUPS ?= 3
TB_DESIGN_CLASSES := $(filter-out $(TB_TEST_CLASSES),$(VM_CLASSES_FAST))

# class list, group name stem
tb_group = for class in $1; do echo "$$(wc -c < $$class.cpp) $$class"; done | \
	awk -v count=$(TB_GROUPS) -v stem=$(VM_PREFIX)_$2_ '{ size[NR] = $$1; name[NR] = $$2; total += $$1 } \
	  END { group = 0; sum = 0; \
	    for (i = 1; i <= NR; i++) { \
	      if (sum >= total * (group + 1) / count && group < count - 1) group++; \
	      print "\#include \"" name[i] ".cpp\"" > (stem group ".cpp.new"); sum += size[i] } }'

.PHONY: tb-grouped
tb-grouped:
	@rm -f $(VM_PREFIX)_tb_fast_*.cpp.new $(VM_PREFIX)_tb_slow_*.cpp.new
	@$(call tb_group,$(TB_DESIGN_CLASSES),tb_fast)
	@$(call tb_group,$(VM_CLASSES_SLOW),tb_slow)
	@for file in $(VM_PREFIX)_tb_fast_*.cpp $(VM_PREFIX)_tb_slow_*.cpp; do \
	  [ -f "$$file.new" ] || rm -f "$$file"; \
	done
	@for new in $(VM_PREFIX)_tb_fast_*.cpp.new $(VM_PREFIX)_tb_slow_*.cpp.new; do \
	  cmp -s "$$new" "$${new%.new}" || cp "$$new" "$${new%.new}"; rm -f "$$new"; \
	done
	$(MAKE) -f $(VM_PREFIX).mk -f $(TB_OBJECTS_MK) \
	  VM_CLASSES_FAST="$$(ls $(VM_PREFIX)_tb_fast_*.cpp | sed 's/\.cpp$$//') $(TB_TEST_CLASSES)" \
	  VM_CLASSES_SLOW="$$(ls $(VM_PREFIX)_tb_slow_*.cpp | sed 's/\.cpp$$//')"
