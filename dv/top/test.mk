TOP_SV      := dv/top/wv_tb_power.sv dv/top/wv_tb_adc.sv dv/top/wv_tb_apb.sv \
               dv/top/wv_tb_scoreboard.sv dv/top/tb_top.sv
TOP_C       := dv/plant/wv_plant.c $(MODEL_SOURCES)
TOP_DEPS    := $(TOP_SV) $(TOP_C) $(wildcard dv/checkers/*.sv) $(shell cat $(RTL_F))

# The tests are split over three binaries so that each stays small enough to
# compile in reasonable time.
TOP_BUILD    = @mkdir -p $(BUILD)/top_$(1) && \
               $(VERILATOR) $(VFLAGS) --timescale 1ps/1ps --top-module tb_top \
               -Mdir $(BUILD)/top_$(1) -o tb -CFLAGS -I$(CURDIR)/dv/plant +define+$(2) \
               -f $(RTL_F) $(wildcard dv/checkers/*.sv) $(TOP_SV) $(TOP_C)
TOP_RUN      = dv/scripts/run_test.sh $(1) $(2) $(BUILD)/top_$(4)/tb +verilator+rand+reset+2 \
               +verilator+seed+$(3) +seed=$(3) +test=$(1)

$(BUILD)/top_loop/tb: $(TOP_DEPS)
	$(call TOP_BUILD,loop,TOP_GROUP_LOOP)

$(BUILD)/top_plant/tb: $(TOP_DEPS)
	$(call TOP_BUILD,plant,TOP_GROUP_PLANT)

$(BUILD)/top_control/tb: $(TOP_DEPS)
	$(call TOP_BUILD,control,TOP_GROUP_CONTROL)

TESTS += test-plant_selftest
test-plant_selftest:
	@mkdir -p $(BUILD)/plant_selftest
	gcc -std=c11 -O2 -Wall -Wextra -Idv/plant -o $(BUILD)/plant_selftest/selftest \
	  dv/plant/wv_plant_selftest.c dv/plant/wv_plant.c -lm
	dv/scripts/run_test.sh plant_selftest 60 $(BUILD)/plant_selftest/selftest

TESTS += test-top_regulation_p64
test-top_regulation_p64: $(BUILD)/top_loop/tb
	$(call TOP_RUN,top_regulation_p64,900,21,loop)

TESTS += test-top_regulation_p100
test-top_regulation_p100: $(BUILD)/top_loop/tb
	$(call TOP_RUN,top_regulation_p100,900,22,loop)

TESTS += test-top_regulation_p256
test-top_regulation_p256: $(BUILD)/top_loop/tb
	$(call TOP_RUN,top_regulation_p256,900,23,loop)

TESTS += test-top_regulation_vin
test-top_regulation_vin: $(BUILD)/top_loop/tb
	$(call TOP_RUN,top_regulation_vin,900,24,loop)

TESTS += test-top_latency
test-top_latency: $(BUILD)/top_loop/tb
	$(call TOP_RUN,top_latency,900,31,loop)

TESTS += test-top_extremes
test-top_extremes: $(BUILD)/top_plant/tb
	$(call TOP_RUN,top_extremes,900,32,plant)

TESTS += test-top_dvid
test-top_dvid: $(BUILD)/top_plant/tb
	$(call TOP_RUN,top_dvid,900,33,plant)

TESTS += test-top_softstart
test-top_softstart: $(BUILD)/top_plant/tb
	$(call TOP_RUN,top_softstart,900,34,plant)

TESTS += test-top_reset
test-top_reset: $(BUILD)/top_control/tb
	$(call TOP_RUN,top_reset,900,35,control)

TESTS += test-top_apb
test-top_apb: $(BUILD)/top_control/tb
	$(call TOP_RUN,top_apb,900,36,control)

TESTS += test-top_strobe_latency
test-top_strobe_latency: $(BUILD)/top_control/tb
	$(call TOP_RUN,top_strobe_latency,900,37,control)

TESTS += test-top_strobe_stale
test-top_strobe_stale: $(BUILD)/top_control/tb
	$(call TOP_RUN,top_strobe_stale,900,38,control)

TOP_REVIEWS_LOOP := 1 2 3
TOP_REVIEWS_PLANT := 4 6 11
TOP_REVIEWS_CONTROL := 5 7 8 9
TESTS += $(foreach n,$(TOP_REVIEWS_LOOP) $(TOP_REVIEWS_PLANT) $(TOP_REVIEWS_CONTROL),test-top_review_$(n))
$(foreach n,$(TOP_REVIEWS_LOOP),test-top_review_$(n)): test-top_review_%: $(BUILD)/top_loop/tb
	$(call TOP_RUN,top_review_$*,900,$(shell expr 40 + $*),loop)
$(foreach n,$(TOP_REVIEWS_PLANT),test-top_review_$(n)): test-top_review_%: $(BUILD)/top_plant/tb
	$(call TOP_RUN,top_review_$*,900,$(shell expr 40 + $*),plant)
$(foreach n,$(TOP_REVIEWS_CONTROL),test-top_review_$(n)): test-top_review_%: $(BUILD)/top_control/tb
	$(call TOP_RUN,top_review_$*,900,$(shell expr 40 + $*),control)
