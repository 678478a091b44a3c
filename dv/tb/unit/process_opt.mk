# TESTBENCH PROCESSES
# Read after the makefile that Verilator writes. The fast C++ files that hold a coroutine (the
# initial blocks of the testbench) take the flags of cold code, with the precompiled header built
# for those flags. The level is forced because make is given OPT_FAST on its command line.
PROCESS_OBJS := $(filter $(VK_OBJS_FAST),$(patsubst %.cpp,%.o,$(shell grep -l '^VlCoroutine' $(VM_PREFIX)*.cpp)))

$(PROCESS_OBJS): private override OPT_FAST := $(OPT_SLOW)
$(PROCESS_OBJS): private VK_PCH_I_FAST := $(VK_PCH_I_SLOW)
$(PROCESS_OBJS): $(VK_PCH_H).slow.gch
