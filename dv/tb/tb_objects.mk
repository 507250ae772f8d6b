# gcc's RTL global CSE takes about half the compile time of the evaluation
# functions at -O2, and the runs gain nothing measurable from it
override OPT_FAST += -fno-gcse

# The test module is one coroutine that holds every test. It takes gcc about a
# third of the build at -O2 and runs little of the simulation, so it is
# compiled like the slow code, with the slow precompiled header.
TB_TEST_OBJS := $(addsuffix .o,$(filter $(VM_PREFIX)_tsh_tb_tests__%,$(VM_CLASSES_FAST)))
$(TB_TEST_OBJS): private override OPT_FAST = $(OPT_SLOW)
$(TB_TEST_OBJS): private VK_PCH_I_FAST = $(VK_PCH_I_SLOW)
$(TB_TEST_OBJS): $(VK_PCH_H).slow.gch
