# Testbench C++ build overrides

# Compile every generated source over 4 MB at -O0, with the PCH of the slow-path files. The
# only such file holds the test program of kao_tb_top, one coroutine of about 155,000 lines,
# which takes GCC over 12 minutes at -O1 and under a minute at -O0. The tests run as fast
# as before, because their time is spent in the RTL and the model.
TB_LARGE_OBJS := $(patsubst %.cpp,%.o,$(notdir $(shell find . -maxdepth 1 -name '$(VM_PREFIX)*.cpp' -size +4M)))
TB_LARGE_FAST_OBJS := $(filter $(VK_OBJS_FAST),$(TB_LARGE_OBJS))

$(TB_LARGE_FAST_OBJS): override OPT_FAST := $(OPT_SLOW)
$(TB_LARGE_FAST_OBJS): override VK_PCH_I_FAST := $(VK_PCH_I_SLOW)
$(TB_LARGE_FAST_OBJS): $(VK_PCH_H).slow.gch
