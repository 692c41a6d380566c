# added to the generated makefile of a coverage build

# the test sequences of the top-level testbench run once per case, so their
# module is compiled like the slow code, which takes a quarter of the time
sequences := $(filter $(VM_PREFIX)_lbn_top_tb__%,$(VK_OBJS_FAST))
$(sequences): private override OPT_FAST := $(OPT_SLOW)
$(sequences): private VK_PCH_I_FAST := $(VK_PCH_I_SLOW)
$(sequences): $(VK_PCH_H).slow.gch
