[tasks]
p19 guards
p24 guards
edges19 edges
edges24 edges
reach

[options]
guards: mode prove
guards: depth 4
edges: mode bmc
edges: depth 30
reach: mode cover
reach: depth 26

[engines]
smtbmc yices

[script]
p19: read_slang -DFORMAL -DPINS_EDGE_RULES -DPINS_GUARDS -G Period=19 --top wv_formal_dpwm wv_pkg.sv wv_timebase.sv wv_pwm_edge_cell.sv wv_dpwm_stage.sv wv_dpwm.sv wv_pins_chk.sv wv_formal_tokens.sv wv_formal_dpwm.sv
p24: read_slang -DFORMAL -DPINS_EDGE_RULES -DPINS_GUARDS -G Period=24 --top wv_formal_dpwm wv_pkg.sv wv_timebase.sv wv_pwm_edge_cell.sv wv_dpwm_stage.sv wv_dpwm.sv wv_pins_chk.sv wv_formal_tokens.sv wv_formal_dpwm.sv
edges19: read_slang -DFORMAL -DPINS_EDGE_RULES -G Period=19 --top wv_formal_dpwm wv_pkg.sv wv_timebase.sv wv_pwm_edge_cell.sv wv_dpwm_stage.sv wv_dpwm.sv wv_pins_chk.sv wv_formal_tokens.sv wv_formal_dpwm.sv
edges24: read_slang -DFORMAL -DPINS_EDGE_RULES -G Period=24 --top wv_formal_dpwm wv_pkg.sv wv_timebase.sv wv_pwm_edge_cell.sv wv_dpwm_stage.sv wv_dpwm.sv wv_pins_chk.sv wv_formal_tokens.sv wv_formal_dpwm.sv
reach: read_slang -DFORMAL -DPINS_EDGE_RULES -DDPWM_COVER -G Period=19 --top wv_formal_dpwm wv_pkg.sv wv_timebase.sv wv_pwm_edge_cell.sv wv_dpwm_stage.sv wv_dpwm.sv wv_pins_chk.sv wv_formal_tokens.sv wv_formal_dpwm.sv
prep -top wv_formal_dpwm

[files]
../../rtl/wv_pkg.sv
../../rtl/wv_timebase.sv
../../rtl/wv_pwm_edge_cell.sv
../../rtl/wv_dpwm_stage.sv
../../rtl/wv_dpwm.sv
../checkers/wv_pins_chk.sv
../checkers/wv_grid.svh
wv_formal_tokens.sv
wv_formal_dpwm.sv
