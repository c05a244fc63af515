# Verilator's generated make reads this file after its own.
#
# A file that holds almost nothing but the testbench's initial-block
# coroutines is compiled without optimization. Every task those blocks call
# is inlined into them, so such files take most of the compile time at -O2,
# while their code runs for a few percent of the simulation. They cannot use
# the precompiled header, which is built at -O2.
TB_COROUTINE_OBJS := $(patsubst %.cpp,%.o,$(shell for file in $(VM_PREFIX)___024root__[0-9]*.cpp; do \
  awk '/^[A-Za-z].*[{]$$/ {co = ($$0 ~ /Vtiming/)} {n++; c += co} END {exit !(c > 0.9 * n)}' \
  $$file && echo $$file; done))

$(TB_COROUTINE_OBJS): override OPT_FAST := -O0
$(TB_COROUTINE_OBJS): override VK_PCH_I_FAST :=
