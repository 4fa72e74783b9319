# Compile options by file for the top-level Verilator build
#
# Testbench tasks that wait become C++20 coroutines, which gcc optimizes slowly
# and which take little of the simulation time. Their files compile like the
# model's constructors, at the slow-path level and with the slow-path
# precompiled header. The model's evaluation code, where the simulation time
# goes, compiles at -O1.

OPT_FAST = -O1

coroutine_sources := $(shell grep -l co_await $(addsuffix .cpp,$(VM_CLASSES_FAST)) 2> /dev/null)
coroutine_objects := $(coroutine_sources:.cpp=.o)

$(coroutine_objects): $(VK_PCH_H).slow.gch
$(coroutine_objects): private override OPT_FAST = $(OPT_SLOW)
$(coroutine_objects): private override VK_PCH_I_FAST = $(VK_PCH_I_SLOW)
