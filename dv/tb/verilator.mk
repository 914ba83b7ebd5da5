# Compile options of the Verilator models, added to the makefile that Verilator writes

# Testbench processes become coroutines of up to 100,000 lines after task
# inlining. They take little of the simulation time but minutes each to compile
# with optimization, so a file that holds one over 20,000 lines is compiled
# like the run-once code, with the options and precompiled header of OPT_SLOW.
find_long_coroutines := '/^VlCoroutine .*\) \{$$/ {open = 1; lines = 0} open {lines++} \
  /^}$$/ {if (open && lines > 20000) {print FILENAME; nextfile} open = 0}'
LONG_COROUTINE_OBJS := $(patsubst %.cpp,%.o,$(shell awk $(find_long_coroutines) \
  $(addsuffix .cpp,$(VM_CLASSES_FAST)) /dev/null))

$(LONG_COROUTINE_OBJS): $(VK_PCH_H).slow.gch
$(LONG_COROUTINE_OBJS): private override OPT_FAST := $(OPT_SLOW)
$(LONG_COROUTINE_OBJS): private VK_PCH_I_FAST := $(VK_PCH_I_SLOW)
