TOP_SV      := dv/top/wv_tb_regs_pkg.sv dv/top/wv_tb_power.sv dv/top/wv_tb_adc.sv \
               dv/top/wv_tb_apb.sv dv/top/wv_tb_scoreboard.sv dv/top/wv_tb_invariants.sv \
               dv/top/tb_top.sv
TOP_C       := dv/plant/wv_plant.c $(MODEL_SOURCES) dv/model/wv_model_prot.c
TOP_DEPS    := $(TOP_SV) $(wildcard dv/top/*.svh) $(TOP_C) $(wildcard dv/checkers/*.sv) \
               $(wildcard dv/checkers/*.svh) $(shell cat $(RTL_F)) $(COVERAGE_FLAG)

# Every top-level test is in one binary and is chosen at run time with
# +test. TOP_VJOBS sets the compile jobs of that build alone (a second -j
# would not override the first, --build-jobs does). The build leaves the
# job server of the make that runs the tests, because Verilator's own make
# would otherwise share that make's few slots and compile almost serially.
# Its jobs come on top of the test jobs, as it is the longest path of the
# run.
TOP_TB      := $(BUILD)/top/tb
TOP_VJOBS   ?= $(VJOBS)

TOP_VFLAGS  ?=
TOP_RUN      = dv/scripts/run_test.sh $(1) $(2) $(TOP_TB) +verilator+rand+reset+2 \
               +verilator+seed+$(3) +seed=$(3) +test=$(1)

$(TOP_TB): $(TOP_DEPS)
	@mkdir -p $(@D)
	env -u MAKEFLAGS -u MFLAGS $(VERILATOR) $(VFLAGS) \
	  --build-jobs $(TOP_VJOBS) $(TOP_VFLAGS) \
	  --timescale 1ps/1ps --top-module tb_top \
	  -Mdir $(@D) -o tb -CFLAGS -I$(CURDIR)/dv/plant +incdir+dv/top +incdir+dv/checkers \
	  -f $(RTL_F) $(wildcard dv/checkers/*.sv) $(TOP_SV) $(TOP_C)

TESTS += test-plant_selftest
test-plant_selftest:
	@mkdir -p $(BUILD)/plant_selftest
	gcc -std=c11 -O2 -Wall -Wextra -Idv/plant -o $(BUILD)/plant_selftest/selftest \
	  dv/plant/wv_plant_selftest.c dv/plant/wv_plant.c -lm
	dv/scripts/run_test.sh plant_selftest 60 $(BUILD)/plant_selftest/selftest

TESTS += test-top_regulation_p64
test-top_regulation_p64: $(TOP_TB)
	$(call TOP_RUN,top_regulation_p64,900,21)

TESTS += test-top_regulation_p100
test-top_regulation_p100: $(TOP_TB)
	$(call TOP_RUN,top_regulation_p100,900,22)

TESTS += test-top_regulation_p256
test-top_regulation_p256: $(TOP_TB)
	$(call TOP_RUN,top_regulation_p256,900,23)

TESTS += test-top_regulation_vin
test-top_regulation_vin: $(TOP_TB)
	$(call TOP_RUN,top_regulation_vin,900,24)

TESTS += test-top_latency
test-top_latency: $(TOP_TB)
	$(call TOP_RUN,top_latency,900,31)

TESTS += test-top_extremes
test-top_extremes: $(TOP_TB)
	$(call TOP_RUN,top_extremes,900,32)

TESTS += test-top_dvid
test-top_dvid: $(TOP_TB)
	$(call TOP_RUN,top_dvid,900,33)

TESTS += test-top_softstart
test-top_softstart: $(TOP_TB)
	$(call TOP_RUN,top_softstart,900,34)

TESTS += test-top_reset
test-top_reset: $(TOP_TB)
	$(call TOP_RUN,top_reset,900,35)

TESTS += test-top_apb
test-top_apb: $(TOP_TB)
	$(call TOP_RUN,top_apb,900,36)

TESTS += test-top_strobe_latency
test-top_strobe_latency: $(TOP_TB)
	$(call TOP_RUN,top_strobe_latency,900,37)

TESTS += test-top_strobe_stale
test-top_strobe_stale: $(TOP_TB)
	$(call TOP_RUN,top_strobe_stale,900,38)

TESTS += test-top_strobe_clamp
test-top_strobe_clamp: $(TOP_TB)
	$(call TOP_RUN,top_strobe_clamp,900,39)

TESTS += test-top_strobe_corner
test-top_strobe_corner: $(TOP_TB)
	$(call TOP_RUN,top_strobe_corner,900,92)

TOP_REVIEWS_LOOP := 1 2 3
TOP_REVIEWS_PLANT := 4 6 11
TOP_REVIEWS_CONTROL := 5 7 8 9
TESTS += $(foreach n,$(TOP_REVIEWS_LOOP) $(TOP_REVIEWS_PLANT) $(TOP_REVIEWS_CONTROL),test-top_review_$(n))
$(foreach n,$(TOP_REVIEWS_LOOP),test-top_review_$(n)): test-top_review_%: $(TOP_TB)
	$(call TOP_RUN,top_review_$*,900,$(shell expr 40 + $*))
$(foreach n,$(TOP_REVIEWS_PLANT),test-top_review_$(n)): test-top_review_%: $(TOP_TB)
	$(call TOP_RUN,top_review_$*,900,$(shell expr 40 + $*))
$(foreach n,$(TOP_REVIEWS_CONTROL),test-top_review_$(n)): test-top_review_%: $(TOP_TB)
	$(call TOP_RUN,top_review_$*,900,$(shell expr 40 + $*))

TESTS += test-top_loadline
test-top_loadline: $(TOP_TB)
	$(call TOP_RUN,top_loadline,900,51)

TESTS += test-top_midpoint
test-top_midpoint: $(TOP_TB)
	$(call TOP_RUN,top_midpoint,900,55)

TESTS += test-top_strobe_timeout
test-top_strobe_timeout: $(TOP_TB)
	$(call TOP_RUN,top_strobe_timeout,900,52)

TESTS += test-top_short_reset
test-top_short_reset: $(TOP_TB)
	$(call TOP_RUN,top_short_reset,900,53)

# The power-up reset is one rst_n pulse across a single clock edge
TESTS += test-top_short_reset_powerup
test-top_short_reset_powerup: $(TOP_TB)
	$(call TOP_RUN,top_short_reset_powerup,900,54) +powerup_low_edges=1

# Calibrated-loop tests, each on its own seed
TOP_CAL_SEEDS := top_cal_linearity_p64:61 top_cal_linearity_p256:62 top_cal_drift:63 \
                 top_cal_start:64 top_cal_faults:65 top_cal_linearity_exact_p64:66 \
                 top_cal_linearity_exact_p256:67 top_cal_linearity_issue:68 \
                 top_cal_linearity_chain:69
TESTS += $(foreach t,$(TOP_CAL_SEEDS),test-$(word 1,$(subst :, ,$(t))))
$(foreach t,$(TOP_CAL_SEEDS),test-$(word 1,$(subst :, ,$(t)))): test-%: $(TOP_TB)
	$(call TOP_RUN,$*,900,$(word 2,$(subst :, ,$(filter $*:%,$(TOP_CAL_SEEDS)))))

TESTS += test-top_transient
test-top_transient: $(TOP_TB)
	$(call TOP_RUN,top_transient,900,51)

TESTS += test-top_phase
test-top_phase: $(TOP_TB)
	$(call TOP_RUN,top_phase,900,51)

TESTS += test-top_phase_restart
test-top_phase_restart: $(TOP_TB)
	$(call TOP_RUN,top_phase_restart,900,52)

TESTS += test-top_phase_walk
test-top_phase_walk: $(TOP_TB)
	$(call TOP_RUN,top_phase_walk,900,61)

TESTS += test-top_grid_start test-top_grid_count
test-top_grid_start: $(TOP_TB)
	$(call TOP_RUN,top_grid_start,900,121)

test-top_grid_count: $(TOP_TB)
	$(call TOP_RUN,top_grid_count,900,122)

# BALANCE, TRANSIENT PATH AND PHASE MANAGER
TOP_BAL_TESTS := top_bal_share_p64 top_bal_share_p100 top_bal_share_p256 top_bal_converge top_bal_change top_bal_limit_positions top_bal_limit_step top_bal_chain_bias
TOP_NLT_TESTS := top_nlt_steps top_nlt_steps_p256 top_nlt_undershoot_n1 top_nlt_overshoot top_nlt_release_n1
TOP_PHASE_TESTS := top_phase_step_p64 top_phase_step_p256 top_phase_every_count top_phase_dvid top_phase_restart_sweep top_phase_undershoot_n1 top_phase_diode top_phase_skip top_phase_light_current top_phase_prebias top_phase_light_loop top_phase_light_softstart top_phase_light_reset
TESTS += $(addprefix test-,$(TOP_BAL_TESTS) $(TOP_NLT_TESTS) $(TOP_PHASE_TESTS))

test-top_bal_share_p64: $(TOP_TB)
	$(call TOP_RUN,top_bal_share_p64,900,70)

test-top_bal_share_p100: $(TOP_TB)
	$(call TOP_RUN,top_bal_share_p100,900,71)

test-top_bal_share_p256: $(TOP_TB)
	$(call TOP_RUN,top_bal_share_p256,900,72)

test-top_bal_converge: $(TOP_TB)
	$(call TOP_RUN,top_bal_converge,900,73)

test-top_bal_change: $(TOP_TB)
	$(call TOP_RUN,top_bal_change,900,74)

test-top_bal_limit_positions: $(TOP_TB)
	$(call TOP_RUN,top_bal_limit_positions,900,75)

test-top_bal_limit_step: $(TOP_TB)
	$(call TOP_RUN,top_bal_limit_step,900,76)

test-top_bal_chain_bias: $(TOP_TB)
	$(call TOP_RUN,top_bal_chain_bias,900,77)

test-top_nlt_steps: $(TOP_TB)
	$(call TOP_RUN,top_nlt_steps,900,78)

test-top_nlt_steps_p256: $(TOP_TB)
	$(call TOP_RUN,top_nlt_steps_p256,900,91)

test-top_nlt_undershoot_n1: $(TOP_TB)
	$(call TOP_RUN,top_nlt_undershoot_n1,900,79)

test-top_nlt_overshoot: $(TOP_TB)
	$(call TOP_RUN,top_nlt_overshoot,900,80)

test-top_nlt_release_n1: $(TOP_TB)
	$(call TOP_RUN,top_nlt_release_n1,900,94)

test-top_phase_step_p64: $(TOP_TB)
	$(call TOP_RUN,top_phase_step_p64,900,81)

test-top_phase_step_p256: $(TOP_TB)
	$(call TOP_RUN,top_phase_step_p256,900,82)

test-top_phase_every_count: $(TOP_TB)
	$(call TOP_RUN,top_phase_every_count,900,83)

test-top_phase_dvid: $(TOP_TB)
	$(call TOP_RUN,top_phase_dvid,900,84)

test-top_phase_restart_sweep: $(TOP_TB)
	$(call TOP_RUN,top_phase_restart_sweep,900,85)

test-top_phase_undershoot_n1: $(TOP_TB)
	$(call TOP_RUN,top_phase_undershoot_n1,900,86)

test-top_phase_diode: $(TOP_TB)
	$(call TOP_RUN,top_phase_diode,900,87)

test-top_phase_skip: $(TOP_TB)
	$(call TOP_RUN,top_phase_skip,900,88)

test-top_phase_light_current: $(TOP_TB)
	$(call TOP_RUN,top_phase_light_current,900,89)

test-top_phase_prebias: $(TOP_TB)
	$(call TOP_RUN,top_phase_prebias,900,90)

test-top_phase_light_loop: $(TOP_TB)
	$(call TOP_RUN,top_phase_light_loop,900,91)

test-top_phase_light_softstart: $(TOP_TB)
	$(call TOP_RUN,top_phase_light_softstart,900,93)

test-top_phase_light_reset: $(TOP_TB)
	$(call TOP_RUN,top_phase_light_reset,900,95)

# TELEMETRY, INTERRUPTS AND POWER GOOD
TOP_TELEM_SEEDS := top_telem_registers:101 top_telem_accuracy:102 top_telem_extremes:103 \
                   top_telem_energy:104 top_telem_irq:105 top_telem_irq_clear:106 \
                   top_telem_power_good:107 top_telem_fault:108 top_telem_irq_sweep:109
TESTS += $(foreach t,$(TOP_TELEM_SEEDS),test-$(word 1,$(subst :, ,$(t))))
$(foreach t,$(TOP_TELEM_SEEDS),test-$(word 1,$(subst :, ,$(t)))): test-%: $(TOP_TB)
	$(call TOP_RUN,$*,900,$(word 2,$(subst :, ,$(filter $*:%,$(TOP_TELEM_SEEDS)))))

# PROTECTION

TESTS += test-model_prot_selftest
test-model_prot_selftest:
	@mkdir -p $(BUILD)/model_prot_selftest
	gcc -std=c11 -O2 -Wall -Wextra -Idv/model -o $(BUILD)/model_prot_selftest/test_model_prot \
	  dv/model/test_model_prot.c dv/model/wv_model_prot.c
	dv/scripts/run_test.sh model_prot_selftest 60 $(BUILD)/model_prot_selftest/test_model_prot

TOP_PROT_SEEDS := top_prot_regs:101 top_prot_actions:102 top_prot_oc_positions:103 \
                  top_prot_change:104 top_prot_hiccup:105 top_prot_ovp_priority:106 \
                  top_prot_uvlo_cut:107 top_prot_reset:108 top_prot_log:109 top_prot_warning:110 \
                  top_prot_residue:111 top_prot_cal:112 top_prot_limit:113 \
                  top_prot_none:114 top_prot_positions:115
TOP_PROT_TESTS := $(foreach t,$(TOP_PROT_SEEDS),$(word 1,$(subst :, ,$(t))))
TESTS += $(addprefix test-,$(TOP_PROT_TESTS))
$(addprefix test-,$(TOP_PROT_TESTS)): test-%: $(TOP_TB)
	$(call TOP_RUN,$*,900,$(word 2,$(subst :, ,$(filter $*:%,$(TOP_PROT_SEEDS)))))

# START ORDER
# The longest tests start first, so that none of them is left to run alone at
# the end: the balance, load-step and phase groups take one to three
# minutes each, the rest less. The wall time of every test is in its result
# line, and the summary lists the ten slowest.
TESTS_FIRST := $(addprefix test-,$(TOP_BAL_TESTS) $(TOP_NLT_TESTS) $(TOP_PHASE_TESTS)) \
               $(foreach t,$(TOP_CAL_SEEDS),test-$(word 1,$(subst :, ,$(t)))) \
               test-top_loadline test-top_midpoint test-top_phase \
               $(addprefix test-,$(TOP_PROT_TESTS)) \
               $(foreach t,$(TOP_TELEM_SEEDS),test-$(word 1,$(subst :, ,$(t))))

TESTS += test-top_current_requests
test-top_current_requests: $(TOP_TB)
	$(call TOP_RUN,top_current_requests,900,41)

TESTS += test-top_diode_release
test-top_diode_release: $(TOP_TB)
	$(call TOP_RUN,top_diode_release,900,42)

TESTS += test-top_balance_restart
test-top_balance_restart: $(TOP_TB)
	$(call TOP_RUN,top_balance_restart,900,43)

TESTS += test-top_lead_raise
test-top_lead_raise: $(TOP_TB)
	$(call TOP_RUN,top_lead_raise,900,44)

TESTS += test-top_reset_access
test-top_reset_access: $(TOP_TB)
	$(call TOP_RUN,top_reset_access,900,45)

TESTS += test-top_isample_forced
test-top_isample_forced: $(TOP_TB)
	$(call TOP_RUN,top_isample_forced,900,46)

TESTS += test-top_isample_shaped
test-top_isample_shaped: $(TOP_TB)
	$(call TOP_RUN,top_isample_shaped,900,48)

TESTS += test-top_vlead_raise
test-top_vlead_raise: $(TOP_TB)
	$(call TOP_RUN,top_vlead_raise,900,47)
