# Compiler options of the unit testbenches, read after the makefile that Verilator writes

OPT_FAST := -O1
OPT_SLOW := -O0
OPT_GLOBAL := -O1

# The match core's testbench puts its initial block, with every test task
# inlined, into the first root file as one coroutine of about 52,000 lines.
# We compile that file at -O0, where gcc needs under a minute of CPU instead
# of five or more, and its runs take about twice the CPU time. The
# precompiled header is built at -O1, so this file reads the plain header.
ifeq ($(VM_PREFIX),Vmel_match_buffer_tb)
$(VM_PREFIX)___024root__0.o: OPT_FAST := -O0
$(VM_PREFIX)___024root__0.o: VK_PCH_I_FAST := -include $(VM_PREFIX)__pch.h
endif
