# ============================================================================
# sal_test_program.mk: compile flags of the test program's processes
# ============================================================================
# Verilator makes each test program's initial process one coroutine, about
# 175,000 lines for the top-level testbench, which gcc takes over twenty
# minutes to optimize at -O2 and under two at -O0. The process runs the test
# sequence and waits on the design, so it is compiled without optimization.
# The design and the model classes keep OPT_FAST. The precompiled header is
# built with OPT_FAST, which gcc refuses at another level, so these files
# include the header itself.
SAL_TEST_PROGRAM := $(patsubst %.cpp,%.o,$(shell grep -l '^VlCoroutine .*_eval_initial__TOP__Vtiming' *.cpp 2> /dev/null))

$(SAL_TEST_PROGRAM): override OPT_FAST = -O0
$(SAL_TEST_PROGRAM): override VK_PCH_I_FAST = -include $(VM_PREFIX)__pch.h
