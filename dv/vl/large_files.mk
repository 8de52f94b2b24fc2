# Compile settings of the Verilator benches' largest files

# The test bodies become one coroutine of about 24 MB in the default build. Compile it, and any
# other generated file that size, without optimization: it only steps the tests, and optimized it
# alone outlasts the rest of the build. The precompiled header carries the other files' flags, so
# these files read the plain header instead.
LARGE_OBJS := $(patsubst %.cpp,%.o,$(shell find . -maxdepth 1 -name 'V*.cpp' -size +4M -printf '%f '))

$(LARGE_OBJS): override OPT_FAST := -O0
$(LARGE_OBJS): override OPT_SLOW := -O0
$(LARGE_OBJS): override VK_PCH_I_FAST :=
$(LARGE_OBJS): override VK_PCH_I_SLOW :=
