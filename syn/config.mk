export DESIGN_NAME     = wv_top
export DESIGN_NICKNAME = wehrlite_vr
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
export USE_FILL = 1
