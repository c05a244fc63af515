SENSE_SOURCES := rtl/wv_pkg.sv rtl/wv_sense_edges.sv rtl/wv_sense_vsched.sv rtl/wv_sense_vpair.sv \
                 rtl/wv_sense_vtrim.sv rtl/wv_sense_isample.sv rtl/wv_sense_light.sv rtl/wv_sense_slope.sv rtl/wv_sense_slow.sv \
                 rtl/wv_sense.sv \
                 rtl/wv_timebase.sv dv/checkers/wv_sense_chk.sv dv/unit/sense/tb_sense.sv \
                 dv/model/wv_model_trim.c dv/model/wv_model_phase.c

$(BUILD)/sense/tb: $(SENSE_SOURCES) dv/checkers/wv_grid.svh $(COVERAGE_FLAG)
	@mkdir -p $(BUILD)/sense
	$(VERILATOR) $(VFLAGS) +incdir+dv/checkers --top-module tb_sense -Mdir $(BUILD)/sense -o tb $(SENSE_SOURCES)

SENSE_RUN = $(BUILD)/sense/tb +verilator+rand+reset+2

TESTS += test-sense_sched test-sense_blank test-sense_faults test-sense_ripple \
         test-sense_current test-sense_current_edges test-sense_slow test-sense_apply test-sense_reset \
         test-sense_timebase test-sense_latency test-sense_light test-sense_apply_steps \
         test-sense_lead_raise test-sense_current_forced test-sense_lead_raise_latency

test-sense_sched: $(BUILD)/sense/tb
	dv/scripts/run_test.sh sense_sched 60 $(SENSE_RUN) +verilator+seed+11 +seed=11 +test=sched

test-sense_blank: $(BUILD)/sense/tb
	dv/scripts/run_test.sh sense_blank 60 $(SENSE_RUN) +verilator+seed+12 +seed=12 +test=blank

test-sense_faults: $(BUILD)/sense/tb
	dv/scripts/run_test.sh sense_faults 60 $(SENSE_RUN) +verilator+seed+13 +seed=13 +test=faults

test-sense_ripple: $(BUILD)/sense/tb
	dv/scripts/run_test.sh sense_ripple 60 $(SENSE_RUN) +verilator+seed+14 +seed=14 +test=ripple

test-sense_current: $(BUILD)/sense/tb
	dv/scripts/run_test.sh sense_current 60 $(SENSE_RUN) +verilator+seed+15 +seed=15 +test=current

test-sense_current_edges: $(BUILD)/sense/tb
	dv/scripts/run_test.sh sense_current_edges 60 $(SENSE_RUN) +verilator+seed+23 +seed=23 \
	  +test=current_edges

test-sense_slow: $(BUILD)/sense/tb
	dv/scripts/run_test.sh sense_slow 60 $(SENSE_RUN) +verilator+seed+16 +seed=16 +test=slow

test-sense_apply: $(BUILD)/sense/tb
	dv/scripts/run_test.sh sense_apply 60 $(SENSE_RUN) +verilator+seed+17 +seed=17 +test=apply

test-sense_reset: $(BUILD)/sense/tb
	dv/scripts/run_test.sh sense_reset 60 $(SENSE_RUN) +verilator+seed+18 +seed=18 +test=reset

test-sense_timebase: $(BUILD)/sense/tb
	dv/scripts/run_test.sh sense_timebase 60 $(SENSE_RUN) +verilator+seed+19 +seed=19 +test=apply \
	  +real_timebase

test-sense_latency: $(BUILD)/sense/tb
	dv/scripts/run_test.sh sense_latency 60 $(SENSE_RUN) +verilator+seed+20 +seed=20 +test=latency

test-sense_light: $(BUILD)/sense/tb
	dv/scripts/run_test.sh sense_light 60 $(SENSE_RUN) +verilator+seed+21 +seed=21 +test=light

test-sense_apply_steps: $(BUILD)/sense/tb
	dv/scripts/run_test.sh sense_apply_steps 60 $(SENSE_RUN) +verilator+seed+22 +seed=22 \
	  +test=apply_steps

test-sense_lead_raise: $(BUILD)/sense/tb
	dv/scripts/run_test.sh sense_lead_raise 60 $(SENSE_RUN) +verilator+seed+24 +seed=24 \
	  +test=lead_raise

test-sense_current_forced: $(BUILD)/sense/tb
	dv/scripts/run_test.sh sense_current_forced 60 $(SENSE_RUN) +verilator+seed+25 +seed=25 \
	  +test=current_forced

test-sense_lead_raise_latency: $(BUILD)/sense/tb
	dv/scripts/run_test.sh sense_lead_raise_latency 60 $(SENSE_RUN) +verilator+seed+25 +seed=25 \
	  +test=lead_raise_latency
