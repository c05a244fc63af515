BAL_SOURCES := rtl/wv_pkg.sv rtl/wv_bal_mean.sv rtl/wv_bal_limit.sv rtl/wv_regs_bal.sv rtl/wv_bal.sv \
               dv/checkers/wv_bal_chk.sv dv/top/wv_tb_regs_pkg.sv dv/unit/bal/tb_bal.sv

$(BUILD)/bal_tb/tb: $(BAL_SOURCES) $(COVERAGE_FLAG)
	@mkdir -p $(BUILD)/bal_tb
	$(VERILATOR) $(VFLAGS) --top-module tb_bal -Mdir $(BUILD)/bal_tb -o tb $(BAL_SOURCES)

TESTS += test-bal_random
test-bal_random: $(BUILD)/bal_tb/tb
	dv/scripts/run_test.sh bal_random 120 $(BUILD)/bal_tb/tb \
	  +verilator+rand+reset+2 +verilator+seed+7 +seed=7 +periods=4000

BAL_CUT_SOURCES := rtl/wv_pkg.sv rtl/wv_pwm_edge_cell.sv rtl/wv_dpwm_stage.sv rtl/wv_dpwm.sv \
                   dv/checkers/wv_dpwm_chk.sv dv/unit/bal/tb_bal_cut.sv dv/model/wv_model_dist.c

$(BUILD)/bal_cut/tb: $(BAL_CUT_SOURCES) $(COVERAGE_FLAG)
	@mkdir -p $(BUILD)/bal_cut
	$(VERILATOR) $(VFLAGS) --top-module tb_bal_cut -Mdir $(BUILD)/bal_cut -o tb $(BAL_CUT_SOURCES)

TESTS += test-bal_cut
test-bal_cut: $(BUILD)/bal_cut/tb
	dv/scripts/run_test.sh bal_cut 60 $(BUILD)/bal_cut/tb +verilator+rand+reset+2 \
	  +verilator+seed+9 +seed=9
