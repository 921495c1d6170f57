# Compile of a Verilator model for coverage, run in its build folder
include $(VM_PREFIX).mk

# The testbench's main process is one coroutine of several MB, which the
# compiler takes far longer to optimise than the whole design, so files over
# 4 MB are compiled like the cold code, with its flags and its header.
LARGE_OBJS := $(patsubst %.cpp,%.o,$(shell find . -maxdepth 1 -name '*.cpp' -size +4M))
$(LARGE_OBJS): override OPT_FAST = $(OPT_SLOW)
$(LARGE_OBJS): override VK_PCH_I_FAST = $(VK_PCH_I_SLOW)
$(LARGE_OBJS): $(VK_PCH_H).slow.gch

# The large files set the length of the build, so they are compiled ahead of
# the rest. Goals listed first are started first.
.DEFAULT_GOAL := large-first
.PHONY: large-first
large-first: $(LARGE_OBJS) default
