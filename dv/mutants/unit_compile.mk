# Compile options of the match-core unit testbenches in the mutant table copy

# Its test program becomes a single coroutine of about 50,000 lines, which
# gcc spends five minutes on at -O1 and half a minute at -O0. We compile only
# that file at -O0, without the precompiled header that was built at -O1.
Vmel_match_buffer_tb___024root__0.o: private CPPFLAGS += -O0
Vmel_match_buffer_tb___024root__0.o: private VK_PCH_I_FAST = -include $(VM_PREFIX)__pch.h
