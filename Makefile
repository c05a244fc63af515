SHELL := /bin/bash
export TMPDIR := /tmp

BUILD     := build
# The test scripts write their results and coverage files under BUILD
export BUILD
RTL_F     := rtl/wv_top.f
VERILATOR := verilator
VJOBS     ?= 0
# The model and the Verilator runtime are compiled at -O2, the runtime for
# its assertion-control checks, which every assertion calls in every clock.
# Files are not grouped, so that dv/scripts/verilated_opt.mk can compile the
# testbench coroutines on their own.
VFLAGS    := --binary --timing --assert -j $(VJOBS) -O2 -Wno-fatal \
             --x-assign unique --x-initial unique --output-groups 0 \
             -MAKEFLAGS OPT_FAST=-O2 -MAKEFLAGS OPT_GLOBAL=-O2 \
             -MAKEFLAGS -f -MAKEFLAGS $(CURDIR)/dv/scripts/verilated_opt.mk \
             -CFLAGS -I$(CURDIR)/dv/model
TESTS     :=
JOBS      ?= $(shell nproc)
MUTANT_JOBS ?= $(JOBS)
MUTANT_UNITS := regs reset_ctrl timebase sense ref comp comb dist dpwm cal bal nlt phase prot telem

.PHONY: all ci lint lint-verilator lint-slang lint-regs lint-format format test elab unit-ports formal mutants synth sta \
        pnr pnr-retime clean pnr-report gl gl-reset gl-regulation coverage
all: lint test elab

# What CI runs. Every step runs, and the first failure fails the run. The
# test run is the longest path: the top-level binary is built first on
# CI_TOP_VJOBS jobs, and the top-level tests start the moment it exists, the
# slowest first. The mutants run beside them on CI_MUTANT_JOBS, and the
# proofs, lint and elab at a lower priority, so they take the cores that the
# rest leaves free. The mutants keep the normal priority, because each of
# their runs has a wall-clock time-out. The output of the side steps follows
# the tests'.
# The job counts follow the machine, down to two cores: one mutant at a
# time and two test jobs there, three mutants and the rest for tests above
# four cores.
CI_CORES       := $(shell nproc)
CI_MUTANT_JOBS ?= $(if $(filter 1 2 3 4,$(CI_CORES)),1,3)
CI_TEST_JOBS   ?= $(shell jobs=$$(( $(CI_CORES) - $(CI_MUTANT_JOBS) )); echo $$(( jobs > 2 ? jobs : 2 )))
CI_FORMAL_JOBS ?= $(if $(filter 1 2 3 4,$(CI_CORES)),1,3)
CI_TOP_VJOBS   ?= $(CI_CORES)
CI_NICE        ?= nice -n 10

ci:
	@mkdir -p $(BUILD)/ci; rc=0; \
	$(CI_NICE) $(MAKE) --no-print-directory formal FORMAL_JOBS=$(CI_FORMAL_JOBS) >$(BUILD)/ci/formal.out 2>&1 & formal_pid=$$!; \
	( step_rc=0; $(CI_NICE) $(MAKE) --no-print-directory lint || step_rc=1; \
	  $(CI_NICE) $(MAKE) --no-print-directory elab || step_rc=1; exit $$step_rc ) \
	  >$(BUILD)/ci/lint_elab.out 2>&1 & lint_pid=$$!; \
	$(MAKE) --no-print-directory mutants MUTANT_JOBS=$(CI_MUTANT_JOBS) VJOBS=2 \
	  >$(BUILD)/ci/mutants.out 2>&1 & mutants_pid=$$!; \
	echo "=== make test"; \
	$(MAKE) --no-print-directory test JOBS=$(CI_TEST_JOBS) TOP_VJOBS=$(CI_TOP_VJOBS) COVERAGE=1 || rc=1; \
	echo "=== make coverage"; $(MAKE) --no-print-directory coverage || rc=1; \
	wait $$lint_pid || rc=1; echo "=== make lint elab"; cat $(BUILD)/ci/lint_elab.out; \
	wait $$mutants_pid || rc=1; echo "=== make mutants"; cat $(BUILD)/ci/mutants.out; \
	wait $$formal_pid || rc=1; echo "=== make formal"; cat $(BUILD)/ci/formal.out; exit $$rc

# COVERAGE
# COVERAGE=1 builds every Verilated test with line and cover-property counts,
# and each test writes $(BUILD)/coverage/<test>.dat. The flag file is rewritten
# only when the setting changes, so the binaries rebuild exactly then. It is
# brought up to date when the Makefile is read, for goals that build tests,
# and not by a forced rule, because make -j holds every target behind a
# forced prerequisite until it has started the jobs of all later goals, so
# the top-level build would wait for the unit tests.
COVERAGE      ?= 0
COVERAGE_FLAG := $(BUILD)/coverage.flag
ifeq ($(COVERAGE),1)
VFLAGS        += --coverage-line --coverage-user dv/coverage/testbench.vlt
endif
ifneq ($(filter all test test-% $(BUILD)/%,$(or $(MAKECMDGOALS),all)),)
$(shell mkdir -p $(BUILD); echo $(COVERAGE) | cmp -s - $(COVERAGE_FLAG) || echo $(COVERAGE) >$(COVERAGE_FLAG))
endif

# Every test that runs RTL must leave a coverage file. These run C or Python
# models only.
COVERAGE_NO_RTL := plant_selftest model_prot_selftest model_selftest model_telem freq_response
COVERAGE_TESTS  ?= $(filter-out $(COVERAGE_NO_RTL),$(patsubst test-%,%,$(TESTS)))

coverage:
	@python3 dv/scripts/coverage.py --out $(BUILD)/coverage --exclusions dv/coverage/exclusions \
	  --known dv/known_issues.txt $(COVERAGE_TESTS)

# Each unit and the top level add their tests here
include $(sort $(wildcard dv/*/test.mk dv/unit/*/test.mk))
TESTS := $(filter $(TESTS),$(TESTS_FIRST)) $(filter-out $(TESTS_FIRST),$(TESTS))

lint: lint-verilator lint-slang lint-regs lint-format

# Every RTL file is kept in the form that verible-verilog-format gives with
# its default flags: make format rewrites them, and lint fails on a file that
# it would change.
RTL_SV      = $(wildcard rtl/*.sv)
VERIBLE_FMT = verible-verilog-format

format:
	$(VERIBLE_FMT) --inplace $(RTL_SV)

lint-format:
	@rc=0; for f in $(RTL_SV); do $(VERIBLE_FMT) --verify $$f >/dev/null 2>&1 || \
	  { echo "$$f is not formatted, run make format"; rc=1; }; done; exit $$rc

lint-verilator:
	$(VERILATOR) --lint-only -Wall -f $(RTL_F) --top-module wv_top dv/lint/waivers.vlt

lint-slang:
	slang -q --top wv_top -f $(RTL_F) --error-limit 50

# The testbench register package is generated from the register header and
# committed, so a package that no longer matches the header fails lint.
lint-regs:
	@mkdir -p $(BUILD)/lint
	python3 dv/scripts/gen_reg_pkg.py sw/wv_regs.h $(BUILD)/lint/wv_tb_regs_pkg.sv
	@diff -u dv/top/wv_tb_regs_pkg.sv $(BUILD)/lint/wv_tb_regs_pkg.sv || \
	  { echo "dv/top/wv_tb_regs_pkg.sv is out of date, run dv/scripts/gen_reg_pkg.py"; exit 1; }

# Tests run in parallel; a failing test does not stop the others
test:
	@$(MAKE) --no-print-directory -k -j $(JOBS) $(TESTS) || true
	@dv/scripts/summarize.sh $(patsubst test-%,%,$(TESTS))

# Elaboration, then the feedthroughs of every unit against the unit port
# budget. A feedthrough over the budget (exit code 2) passes as known only
# while unit_ports is listed as a known issue, and any other failure of the
# check fails elab.
UNIT_PORTS = yosys -q -l $(BUILD)/elab/unit_ports_yosys.log -c syn/unit_ports.tcl

elab:
	@mkdir -p $(BUILD)/elab
	yosys -q -l $(BUILD)/elab/yosys.log -s syn/elab.ys
	@known=$$(grep "^unit_ports " dv/known_issues.txt); log=$(BUILD)/elab/unit_ports.log; \
	  $(UNIT_PORTS) >$$log 2>&1; rc=$$?; \
	  if [ $$rc -eq 0 ]; then echo "PASS unit_ports"; \
	    [ -z "$$known" ] || echo "NOTE unit_ports passes but is listed as a known issue"; \
	  elif [ $$rc -eq 2 ] && [ -n "$$known" ]; then \
	    echo "KNOWN $$(tail -n 1 $$log), log $$log"; \
	  else cat $$log; echo "FAIL unit_ports"; exit 1; fi

# Every feedthrough of every unit with the worst sum of its two port delays
# from syn/unit_budget.tcl, which is kept by hand
unit-ports:
	@mkdir -p $(BUILD)/elab
	$(UNIT_PORTS)

# SymbiYosys proofs, one run per file and task, the longest first; a failed
# or undecided proof or an unreached cover fails, unless the run is a known
# issue (formal_FILE_TASK)
FORMAL_RUNS := pins:p19 pins:p24 dist:p19 dpwm:edges19 dpwm:edges24 pins:reach dpwm:reach dist:p64 \
               dpwm:p19 dpwm:p24 timebase:p19 timebase:p25 timebase:p64 timebase:p256
FORMAL_JOBS ?= 3

formal:
	@$(MAKE) --no-print-directory -k -j $(FORMAL_JOBS) $(addprefix formal-,$(subst :,-,$(FORMAL_RUNS)))

formal-%:
	@mkdir -p $(BUILD)/formal
	@run=$*; file=$${run%%-*}; task=$${run##*-}; \
	  known=$$(grep "^formal_$${file}_$$task " dv/known_issues.txt | cut -d' ' -f2-); \
	  if (cd dv/formal && sby -f -d $(abspath $(BUILD))/formal/$${file}_$$task $$file.sby $$task) \
	      > $(BUILD)/formal/$${file}_$$task.log 2>&1; then echo "PASS formal $$file $$task"; \
	    [ -z "$$known" ] || echo "NOTE formal $$file $$task passes but is listed as a known issue"; \
	  elif [ -n "$$known" ]; then echo "KNOWN formal $$file $$task: $$known, log $(BUILD)/formal/$${file}_$$task.log"; \
	  else echo "FAIL formal $$file $$task, log $(BUILD)/formal/$${file}_$$task.log"; exit 1; fi

# Release flow on the IHP SG13G2 platform, outside per-landing CI
# FLOW_HOME names the OpenROAD flow scripts installation
ORFS = $(MAKE) -C $(BUILD)/pnr -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
       WV_ROOT=$(CURDIR) WORK_HOME=$(abspath $(BUILD))/pnr NUM_CORES=$(JOBS)


# Slow-corner setup timing of the synthesis result, before placement, of the
# whole design or of the unit named by PNR_TOP
PNR_TOP  ?= wv_top
PNR_NAME  = $(if $(filter wv_top,$(PNR_TOP)),wehrlite_vr,wehrlite_vr_$(PNR_TOP))
SYNTH_NETLIST = $(BUILD)/pnr/results/ihp-sg13g2/$(PNR_NAME)/base/1_2_yosys.v
STA_LOG  = $(BUILD)/pnr/sta_slow$(if $(filter wv_top,$(PNR_TOP)),,_$(PNR_TOP)).log

# The netlist is rebuilt when an RTL file, the file list or the flow
# settings change. The flow's own dependencies miss a changed file list, so
# its first synthesis step is removed to force the run.
RTL_SOURCES = $(RTL_F) $(shell grep -v '^\s*$$' $(RTL_F)) syn/config.mk syn/constraint.sdc syn/unit_budget.tcl \
              syn/glue.tcl

$(SYNTH_NETLIST): $(RTL_SOURCES)
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	@mkdir -p $(BUILD)/pnr
	rm -f $(dir $@)1_1_yosys_canonicalize.rtlil
	$(ORFS) synth

synth: $(SYNTH_NETLIST)

sta: $(SYNTH_NETLIST)
	NETLIST=$(SYNTH_NETLIST) PLATFORM_DIR=$(FLOW_HOME)/platforms/ihp-sg13g2 \
	  STA_TOP=$(if $(filter wv_top_glue,$(PNR_TOP)),wv_top,$(PNR_TOP)) \
	  WV_ROOT=$(CURDIR) openroad -no_splash -exit syn/sta.tcl | tee $(STA_LOG)
	@test "$$(grep -c '^worst slack max' $(STA_LOG))" -eq 2

pnr:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	@mkdir -p $(BUILD)/pnr
	$(ORFS)

# Final timing of a finished make pnr run again under the present SDC: the
# routed layout is kept, and only the flow's final report step runs, which
# also rewrites the corner slacks that make pnr-report reads
PNR_RESULTS = $(BUILD)/pnr/results/ihp-sg13g2/$(PNR_NAME)/base

pnr-retime:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	@test -f $(PNR_RESULTS)/6_1_fill.odb || { echo "no finished make pnr run in $(PNR_RESULTS)"; exit 1; }
	cp syn/constraint.sdc $(PNR_RESULTS)/6_1_fill.sdc
	$(ORFS) do-6_report

# Table of the make pnr runs under build/pnr. A missing report or an unparsed
# line fails it.
pnr-report:
	python3 syn/pnr_report.py $(BUILD)/pnr

# Gate-level checks of the whole-design synthesis netlist, outside CI: reset
# from X in Icarus with the IHP cell models (PDK_ROOT names the PDK), and one
# regulation point in Verilator with the plant.
GL_NETLIST   = $(BUILD)/pnr/results/ihp-sg13g2/wehrlite_vr/base/1_2_yosys.v
CELL_VERILOG = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell/verilog
GL_LIBERTY   = $(FLOW_HOME)/platforms/ihp-sg13g2/lib/sg13g2_stdcell_typ_1p20V_25C.lib
GL_TB        = rtl/wv_pkg.sv dv/top/wv_tb_regs_pkg.sv dv/top/wv_tb_power.sv dv/top/wv_tb_adc.sv \
               dv/top/wv_tb_apb.sv dv/top/wv_tb_invariants.sv dv/gl/tb_gl_regulation.sv
GL_CELLS     = $(BUILD)/gl/wv_top_cells.v
GL_MODEL     = $(BUILD)/gl/regulation/tb
GL_TIMEOUT  ?= 7200

# The netlist model is built lean, whatever COVERAGE says: no coverage or
# trace, at most GL_JOBS compile jobs, and wv_top kept as a class of its own
# (dv/gl/netlist.vlt), so that its files are compiled at GL_NETLIST_OPT
# while the testbench, the plant and the runtime keep -O2.
GL_JOBS        ?= 3
GL_NETLIST_OPT ?= -O0
GL_VFLAGS      := --cc --exe --main --timing --assert -j $(GL_JOBS) -O2 -Wno-fatal \
                  --x-assign unique --x-initial unique --output-groups 0 \
                  -CFLAGS -I$(CURDIR)/dv/model -CFLAGS -I$(CURDIR)/dv/plant

gl: gl-reset gl-regulation

gl-reset:
	@test -n "$(PDK_ROOT)" || { echo "PDK_ROOT is not set"; exit 1; }
	@test -f $(GL_NETLIST) || { echo "no netlist $(GL_NETLIST), run make synth"; exit 1; }
	@mkdir -p $(BUILD)/gl
	iverilog -g2012 -gno-specify -s tb_gl_reset -o $(BUILD)/gl/reset dv/gl/tb_gl_reset.sv \
	  $(GL_NETLIST) $(CELL_VERILOG)/sg13g2_stdcell.v $(CELL_VERILOG)/sg13g2_udp.v \
	  >$(BUILD)/gl/reset_build.log 2>&1 || { grep -v 'sorry: ifnone' $(BUILD)/gl/reset_build.log; exit 1; }
	set -o pipefail; timeout $(GL_TIMEOUT) vvp -n $(BUILD)/gl/reset | tee $(BUILD)/gl/reset.log
	@grep -q '^PASS gl_reset' $(BUILD)/gl/reset.log

# The netlist is checked before the model is made, because a missing netlist
# would otherwise start make synth.
gl-regulation:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	@test -f $(GL_NETLIST) || { echo "no netlist $(GL_NETLIST), run make synth"; exit 1; }
	@$(MAKE) --no-print-directory $(GL_MODEL)
	set -o pipefail; ulimit -s unlimited; timeout $(GL_TIMEOUT) $(GL_MODEL) \
	  +verilator+rand+reset+2 +verilator+seed+5 | tee $(BUILD)/gl/regulation.log
	@grep -q '^RESULT PASS$$' $(BUILD)/gl/regulation.log

# Verilator does not build the cell models, so the cells are read from
# Liberty and flattened into the netlist once per netlist.
$(GL_CELLS): $(GL_NETLIST)
	@mkdir -p $(@D)
	yosys -q -l $(BUILD)/gl/flatten.log -p "read_liberty -ignore_miss_func $(GL_LIBERTY); \
	  read_verilog $(GL_NETLIST); hierarchy -top wv_top; flatten; write_verilog -noattr $@"

# The model is compiled in a make of its own, so that the Verilator front
# end, which grows to about 8 GB on this netlist, has exited before the
# compile starts.
$(GL_MODEL): $(GL_CELLS) $(GL_TB) dv/gl/netlist.vlt dv/gl/netlist_opt.mk dv/scripts/verilated_opt.mk \
             dv/plant/wv_plant.c dv/plant/wv_plant.h
	$(VERILATOR) $(GL_VFLAGS) --timescale 1ps/1ps --top-module tb_gl_regulation -Mdir $(@D) -o tb \
	  dv/gl/netlist.vlt $(GL_TB) $(GL_CELLS) dv/plant/wv_plant.c
	$(MAKE) -C $(@D) -f Vtb_gl_regulation.mk -f $(CURDIR)/dv/scripts/verilated_opt.mk \
	  -f $(CURDIR)/dv/gl/netlist_opt.mk -j $(GL_JOBS) OPT_FAST=-O2 OPT_GLOBAL=-O2 \
	  GL_NETLIST_OPT=$(GL_NETLIST_OPT) tb

mutants:
	python3 dv/mutants/run_mutants.py --units "$(MUTANT_UNITS)" --scratch $(BUILD)/mutants \
	  --jobs $(MUTANT_JOBS)

clean:
	rm -rf $(BUILD)
