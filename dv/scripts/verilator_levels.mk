# Optimization levels of a Verilator build, read after the generated makefile

OPT_FAST = -O1
OPT_SLOW = -O0
OPT_GLOBAL = -O1

# TEST BODIES
# The initial blocks of a bench, where Verilator inlines every task a test
# calls, are most of the code of the top-level bench. They are compiled at -Og
# with a precompiled header of their own, because GCC refuses a header built
# at another level. At -O0 a unit test ran 15% more instructions.
OPT_TESTS = -Og
TEST_OBJS := $(patsubst %.cpp,%.o,$(filter-out %__Slow.cpp,$(shell grep -l -e '_eval_initial__TOP__Vtiming' $(VM_PREFIX)___024root__[0-9]*.cpp 2>/dev/null)))

ifneq ($(TEST_OBJS),)
$(VK_PCH_H).tests.gch: $(VK_PCH_H)
	$(OBJCACHE) $(CXX) $(OPT_TESTS) $(CXXFLAGS) $(CPPFLAGS) $(CFG_CXXFLAGS_PCH) $< -o $@

$(TEST_OBJS): OPT_FAST = $(OPT_TESTS)
$(TEST_OBJS): VK_PCH_I_FAST = $(CFG_CXXFLAGS_PCH_I) $(VK_PCH_H).tests$(CFG_GCH_IF_CLANG)
$(TEST_OBJS): $(VK_PCH_H).tests.gch
endif
