# The whole design is past what one layout run takes, so make pnr takes one
# unit at a time (PNR_TOP=wv_sense and so on) from this file and the same SDC.
# PNR_TOP=wv_top_glue takes the logic of wv_top itself with the register
# windows, and every other unit left out (syn/glue.tcl).
PNR_TOP ?= wv_top
# The SDC reads the unit port budget from the repository
export WV_ROOT
export DESIGN_NAME     = $(if $(filter wv_top_glue,$(PNR_TOP)),wv_top,$(PNR_TOP))
export DESIGN_NICKNAME = $(if $(filter wv_top,$(PNR_TOP)),wehrlite_vr,wehrlite_vr_$(PNR_TOP))
export PLATFORM        = ihp-sg13g2

export SYNTH_HDL_FRONTEND = slang
export VERILOG_FILES = $(addprefix $(WV_ROOT)/,$(shell grep -v '^\s*$$' $(WV_ROOT)/rtl/wv_top.f))
export SDC_FILE      = $(WV_ROOT)/syn/constraint.sdc

# Without -noabc the adders of the loop become ripple chains
export SYNTH_ARGS = -noabc
export CORNERS    = slow fast

export CORE_UTILIZATION = 35
export PLACE_DENSITY    = 0.60
export HOLD_SLACK_MARGIN = 0.2
export TNS_END_PERCENT  = 100

# The sense unit's edge map and sample trims are dense in wiring: at the
# common density detailed routing stalls on a few tiles, so its cells are
# spread over a larger core
ifeq ($(PNR_TOP),wv_sense)
export CORE_UTILIZATION = 28
export PLACE_DENSITY    = 0.45
endif

# The timebase drives its start table, several hundred port bits, straight
# from flops. Hold repair to the common margin at those ports needs more
# buffers than the flow allows (20% of the cells), so the margin is smaller
# here. Signoff still requires no negative hold slack at either corner.
ifeq ($(PNR_TOP),wv_timebase)
export HOLD_SLACK_MARGIN = 0.05
endif

# The glue has close to 3,000 port bits on a core sized for 3,400 cells, so
# its pins take two layers in each direction. With one layer and the pins one
# track apart, detailed routing was left with shorts at the pins.
ifeq ($(PNR_TOP),wv_top_glue)
export SYNTH_CANONICALIZE_TCL = $(WV_ROOT)/syn/glue.tcl
export IO_PLACER_H = Metal3 Metal5
export IO_PLACER_V = Metal2 Metal4
endif
export USE_FILL = 1

# Routing layer use, see the script
export FASTROUTE_TCL = $(WV_ROOT)/syn/fastroute.tcl

# Two constant tables of the balance unit (the 1/N shift table and the
# remainder shares) are indexed by N, and Yosys maps them to read-only
# memories of up to 10,240 bits. They become logic, as no RAM macro is used,
# so the limit on inferred memory is raised above them.
export SYNTH_MEMORY_MAX_BITS = 16384

# Slack of each corner, for make pnr-report
export POST_FINAL_REPORT_TCL = $(WV_ROOT)/syn/corner_slack.tcl
