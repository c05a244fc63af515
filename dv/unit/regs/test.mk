REGS_SRC := rtl/wv_pkg.sv rtl/wv_sync_2ff.sv rtl/wv_reset_sync.sv rtl/wv_reset_ctrl.sv \
            rtl/wv_regs.sv dv/checkers/wv_regs_chk.sv dv/top/wv_tb_regs_pkg.sv \
            dv/unit/regs/tb_regs.sv dv/unit/regs/wv_regs_map.c
# The skew build takes the synchronizer model with a late output
REGS_SKEW_SRC := $(subst rtl/wv_sync_2ff.sv,dv/unit/regs/wv_sync_2ff_late.sv,$(REGS_SRC))

TESTS += test-regs_map test-regs_directed test-regs_random test-regs_pulse1 test-regs_pulse3 \
         test-regs_skew

.PHONY: regs_tb regs_skew_tb test-regs_map test-regs_directed test-regs_random test-regs_pulse1 \
        test-regs_pulse3 test-regs_skew

regs_tb:
	@mkdir -p $(BUILD)/regs
	$(VERILATOR) $(VFLAGS) -CFLAGS -I$(CURDIR)/sw --top-module tb_regs -Mdir $(BUILD)/regs -o tb \
	  $(REGS_SRC)

regs_skew_tb:
	@mkdir -p $(BUILD)/regs_skew
	$(VERILATOR) $(VFLAGS) -CFLAGS -I$(CURDIR)/sw --top-module tb_regs -Mdir $(BUILD)/regs_skew \
	  -o tb $(REGS_SKEW_SRC)

test-regs_map: regs_tb
	dv/scripts/run_test.sh regs_map 60 $(BUILD)/regs/tb +test=map +seed=3 \
	  +verilator+rand+reset+2 +verilator+seed+3

test-regs_directed: regs_tb
	dv/scripts/run_test.sh regs_directed 60 $(BUILD)/regs/tb +test=directed +seed=5 \
	  +verilator+rand+reset+2 +verilator+seed+5

test-regs_random: regs_tb
	dv/scripts/run_test.sh regs_random 60 $(BUILD)/regs/tb +test=random +seed=11 \
	  +verilator+rand+reset+2 +verilator+seed+11

test-regs_pulse1: regs_tb
	dv/scripts/run_test.sh regs_pulse1 60 $(BUILD)/regs/tb +test=pulse +pulse=1 +seed=13 \
	  +verilator+rand+reset+2 +verilator+seed+13

test-regs_pulse3: regs_tb
	dv/scripts/run_test.sh regs_pulse3 60 $(BUILD)/regs/tb +test=pulse +pulse=3 +seed=17 \
	  +verilator+rand+reset+2 +verilator+seed+17

test-regs_skew: regs_skew_tb
	dv/scripts/run_test.sh regs_skew 60 $(BUILD)/regs_skew/tb +test=resets +seed=19 \
	  +verilator+rand+reset+2 +verilator+seed+19
