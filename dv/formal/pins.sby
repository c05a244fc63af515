[tasks]
p19
p24
reach

[options]
p19: mode bmc
p24: mode bmc
reach: mode cover
depth 22

[engines]
smtbmc yices

[script]
p19: read_slang -DFORMAL -G Period=19 --top wv_formal_pins wv_pkg.sv wv_timebase.sv wv_dist_div.sv wv_dist_fine.sv wv_dist_phase.sv wv_dist.sv wv_pwm_edge_cell.sv wv_dpwm_stage.sv wv_dpwm.sv wv_pins_chk.sv wv_formal_tokens.sv wv_formal_pins.sv
p24: read_slang -DFORMAL -G Period=24 --top wv_formal_pins wv_pkg.sv wv_timebase.sv wv_dist_div.sv wv_dist_fine.sv wv_dist_phase.sv wv_dist.sv wv_pwm_edge_cell.sv wv_dpwm_stage.sv wv_dpwm.sv wv_pins_chk.sv wv_formal_tokens.sv wv_formal_pins.sv
reach: read_slang -DFORMAL -DPINS_COVER -G Period=19 --top wv_formal_pins wv_pkg.sv wv_timebase.sv wv_dist_div.sv wv_dist_fine.sv wv_dist_phase.sv wv_dist.sv wv_pwm_edge_cell.sv wv_dpwm_stage.sv wv_dpwm.sv wv_pins_chk.sv wv_formal_tokens.sv wv_formal_pins.sv
prep -top wv_formal_pins
opt_clean

[files]
../../rtl/wv_pkg.sv
../../rtl/wv_timebase.sv
../../rtl/wv_dist_div.sv
../../rtl/wv_dist_fine.sv
../../rtl/wv_dist_phase.sv
../../rtl/wv_dist.sv
../../rtl/wv_pwm_edge_cell.sv
../../rtl/wv_dpwm_stage.sv
../../rtl/wv_dpwm.sv
../checkers/wv_pins_chk.sv
../checkers/wv_grid.svh
wv_formal_tokens.sv
wv_formal_pins.sv
