PINS_SOURCES := rtl/wv_pkg.sv rtl/wv_timebase.sv rtl/wv_dist_div.sv rtl/wv_dist_fine.sv \
                rtl/wv_dist_phase.sv rtl/wv_dist.sv rtl/wv_pwm_edge_cell.sv rtl/wv_dpwm_stage.sv \
                rtl/wv_dpwm.sv dv/checkers/wv_pins_chk.sv dv/formal/wv_formal_tokens.sv \
                dv/formal/wv_formal_pins.sv dv/formal/tb_pins_random.sv

# The pin harness with the proof form of its assertions, on random inputs
$(BUILD)/pins_random/tb: $(PINS_SOURCES) dv/checkers/wv_grid.svh $(COVERAGE_FLAG)
	@mkdir -p $(BUILD)/pins_random
	$(VERILATOR) $(VFLAGS) -DFORMAL -DWV_PINS_RANDOM +incdir+dv/checkers --top-module tb_pins_random \
	  -Mdir $(BUILD)/pins_random -o tb $(PINS_SOURCES)

TESTS += test-pins_random

test-pins_random: $(BUILD)/pins_random/tb
	dv/scripts/run_test.sh pins_random 600 $(BUILD)/pins_random/tb +verilator+rand+reset+2 \
	  +verilator+seed+5 +seed=5
