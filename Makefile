SHELL := /bin/bash
export TMPDIR := /tmp

BUILD     := build
RTL_F     := rtl/wv_top.f
VERILATOR := verilator
VJOBS     ?= 0
VFLAGS    := --binary --timing --assert -j $(VJOBS) -O2 -Wno-fatal \
             --x-assign unique --x-initial unique -CFLAGS -O2 -CFLAGS -I$(CURDIR)/dv/model
TESTS     :=
JOBS      ?= $(shell nproc)
MUTANT_UNITS := regs reset_ctrl timebase sense ref comp comb dist dpwm cal bal nlt phase telem

.PHONY: all ci lint lint-verilator lint-slang test elab mutants synth sta pnr clean
all: lint test elab

# What CI runs; every target runs, and the first failure fails the run
ci:
	@rc=0; for t in lint elab mutants test; do \
	  echo "=== make $$t"; $(MAKE) --no-print-directory $$t || rc=1; done; exit $$rc

# Each unit and the top level add their tests here
include $(sort $(wildcard dv/*/test.mk dv/unit/*/test.mk))

lint: lint-verilator lint-slang

lint-verilator:
	$(VERILATOR) --lint-only -Wall -f $(RTL_F) --top-module wv_top dv/lint/waivers.vlt

lint-slang:
	slang -q --top wv_top -f $(RTL_F) --error-limit 50

# Tests run in parallel; a failing test does not stop the others
test:
	@$(MAKE) --no-print-directory -k -j $(JOBS) $(TESTS) || true
	@dv/scripts/summarize.sh $(patsubst test-%,%,$(TESTS))

elab:
	@mkdir -p $(BUILD)/elab
	yosys -q -l $(BUILD)/elab/yosys.log -s syn/elab.ys

# Release flow on the IHP SG13G2 platform, outside per-landing CI
# FLOW_HOME names the OpenROAD flow scripts installation
ORFS = $(MAKE) -C $(BUILD)/pnr -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
       WV_ROOT=$(CURDIR) WORK_HOME=$(CURDIR)/$(BUILD)/pnr NUM_CORES=$(JOBS)

synth:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	@mkdir -p $(BUILD)/pnr
	$(ORFS) synth

# Slow-corner setup timing of the synthesis result, before placement
SYNTH_NETLIST = $(BUILD)/pnr/results/ihp-sg13g2/wehrlite_vr/base/1_2_yosys.v

$(SYNTH_NETLIST):
	$(MAKE) synth

sta: $(SYNTH_NETLIST)
	NETLIST=$(SYNTH_NETLIST) PLATFORM_DIR=$(FLOW_HOME)/platforms/ihp-sg13g2 \
	  sta -no_splash -exit syn/sta.tcl | tee $(BUILD)/pnr/sta_slow.log
	@grep -q '^worst slack max' $(BUILD)/pnr/sta_slow.log

pnr:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	@mkdir -p $(BUILD)/pnr
	$(ORFS)

mutants:
	python3 dv/mutants/run_mutants.py --units "$(MUTANT_UNITS)" --scratch $(BUILD)/mutants

clean:
	rm -rf $(BUILD)
