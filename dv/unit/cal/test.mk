CAL_SOURCES := rtl/wv_pkg.sv rtl/wv_sync_2ff.sv rtl/wv_cal_div.sv rtl/wv_cal.sv \
               rtl/wv_regs_cal.sv dv/checkers/wv_cal_chk.sv dv/top/wv_tb_regs_pkg.sv \
               dv/unit/cal/tb_cal.sv

# Ring transitions are placed to the femtosecond, so none lands on a clock edge
$(BUILD)/cal/tb: $(CAL_SOURCES) $(COVERAGE_FLAG)
	@mkdir -p $(BUILD)/cal
	$(VERILATOR) $(VFLAGS) --timescale 1ps/1fs --top-module tb_cal -Mdir $(BUILD)/cal -o tb \
	  $(CAL_SOURCES)

TESTS += test-cal_random test-cal_faults test-cal_drift test-cal_cases

test-cal_random: $(BUILD)/cal/tb
	dv/scripts/run_test.sh cal_random 300 $(BUILD)/cal/tb +verilator+rand+reset+2 \
	  +verilator+seed+5 +seed=5 +test=cal_random

test-cal_faults: $(BUILD)/cal/tb
	dv/scripts/run_test.sh cal_faults 300 $(BUILD)/cal/tb +verilator+rand+reset+2 \
	  +verilator+seed+6 +seed=6 +test=cal_faults

test-cal_drift: $(BUILD)/cal/tb
	dv/scripts/run_test.sh cal_drift 300 $(BUILD)/cal/tb +verilator+rand+reset+2 \
	  +verilator+seed+7 +seed=7 +test=cal_drift

test-cal_cases: $(BUILD)/cal/tb
	dv/scripts/run_test.sh cal_cases 300 $(BUILD)/cal/tb +verilator+rand+reset+2 \
	  +verilator+seed+8 +seed=8 +test=cal_cases
