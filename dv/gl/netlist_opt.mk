# Verilator's generated make reads this file after its own, in the
# gate-level build only.
#
# The netlist's own files, the wv_top class, hold nearly all of the model's
# code and so nearly all of its compile time. They are compiled at
# GL_NETLIST_OPT, without optimization by default, because the regulation
# run takes seconds either way. They cannot use the precompiled header,
# which is built at -O2.
GL_NETLIST_OPT ?= -O0
NETLIST_OBJS := $(patsubst %.cpp,%.o,$(wildcard $(VM_PREFIX)_wv_top__*.cpp))

$(NETLIST_OBJS): override OPT_FAST := $(GL_NETLIST_OPT)
$(NETLIST_OBJS): override VK_PCH_I_FAST :=
