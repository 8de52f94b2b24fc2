# Compile settings of the Verilator benches' largest files

# Compile the test bodies' coroutine (about 24 MB in the default build, 25 MB at N_ELEM 32) and
# any other generated file over 4 MB without optimization. They only step the tests or hold
# one long function, and optimized they alone outlast the rest of the build. The benches are
# verilated without output groups, so each of these files is compiled on its own. The
# precompiled header carries the other files' flags, so these files read the plain header.
LARGE_OBJS := $(patsubst %.cpp,%.o,$(shell find . -maxdepth 1 -name 'V*.cpp' -size +4M -printf '%f '))

$(LARGE_OBJS): override OPT_FAST := -O0
$(LARGE_OBJS): override OPT_SLOW := -O0
$(LARGE_OBJS): override VK_PCH_I_FAST :=
$(LARGE_OBJS): override VK_PCH_I_SLOW :=
