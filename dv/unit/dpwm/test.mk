DPWM_SOURCES := rtl/wv_pkg.sv rtl/wv_pwm_edge_cell.sv rtl/wv_dpwm_stage.sv rtl/wv_dpwm.sv \
                dv/checkers/wv_dpwm_chk.sv dv/unit/dpwm/tb_dpwm.sv dv/model/wv_model_dither.c dv/model/wv_model_dist.c

$(BUILD)/dpwm/tb: $(DPWM_SOURCES) $(COVERAGE_FLAG)
	@mkdir -p $(BUILD)/dpwm
	$(VERILATOR) $(VFLAGS) --top-module tb_dpwm -Mdir $(BUILD)/dpwm -o tb $(DPWM_SOURCES)

TESTS += test-dpwm_random test-dpwm_random_b

test-dpwm_random: $(BUILD)/dpwm/tb
	dv/scripts/run_test.sh dpwm_random 60 $(BUILD)/dpwm/tb +verilator+rand+reset+2 \
	  +verilator+seed+3 +seed=3

test-dpwm_random_b: $(BUILD)/dpwm/tb
	dv/scripts/run_test.sh dpwm_random_b 60 $(BUILD)/dpwm/tb +verilator+rand+reset+2 \
	  +verilator+seed+41 +seed=41
