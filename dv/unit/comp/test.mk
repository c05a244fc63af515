COMP_SOURCES := rtl/wv_pkg.sv rtl/wv_comp.sv dv/checkers/wv_comp_chk.sv dv/unit/comp/tb_comp.sv \
                dv/model/wv_model_comp.c dv/model/wv_model_phase.c

$(BUILD)/comp/tb: $(COMP_SOURCES) $(COVERAGE_FLAG)
	@mkdir -p $(BUILD)/comp
	$(VERILATOR) $(VFLAGS) --top-module tb_comp -Mdir $(BUILD)/comp -o tb $(COMP_SOURCES)

TESTS += test-comp_random test-comp_random_b test-comp_random_c

test-comp_random: $(BUILD)/comp/tb
	dv/scripts/run_test.sh comp_random 60 $(BUILD)/comp/tb +verilator+rand+reset+2 \
	  +verilator+seed+11 +seed=11

test-comp_random_b: $(BUILD)/comp/tb
	dv/scripts/run_test.sh comp_random_b 60 $(BUILD)/comp/tb +verilator+rand+reset+2 \
	  +verilator+seed+23 +seed=23

test-comp_random_c: $(BUILD)/comp/tb
	dv/scripts/run_test.sh comp_random_c 60 $(BUILD)/comp/tb +verilator+rand+reset+2 \
	  +verilator+seed+37 +seed=37
