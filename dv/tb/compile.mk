# TEST SEQUENCES
# Verilator inlines every test task of a testbench into one coroutine, which gcc had
# not finished after half an hour at -O1 on two cores. A fast-path file over LARGE_CPP
# holds such a coroutine and no per-cycle logic, so it is compiled at -O0 with the -O0
# header. This file is read after the makefile Verilator writes (-f PREFIX.mk -f compile.mk).
LARGE_CPP ?= 4M
LARGE_OBJS := $(patsubst ./%.cpp,%.o,$(shell find . -maxdepth 1 -name '$(VM_PREFIX)_*.cpp' -size +$(LARGE_CPP)))

$(LARGE_OBJS): private override OPT_FAST := $(OPT_SLOW)
$(LARGE_OBJS): private VK_PCH_I_FAST := $(VK_PCH_I_SLOW)
$(LARGE_OBJS): $(VK_PCH_H).slow.gch

# A large file inside an output group would be compiled at -O1 with the group
GROUPED := $(filter-out $(VK_OBJS_FAST) $(VK_OBJS_SLOW),$(LARGE_OBJS))
ifneq ($(GROUPED),)
  $(error $(GROUPED) would be compiled inside an output group, so Verilator must not group the files)
endif
