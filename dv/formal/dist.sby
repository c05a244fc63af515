[tasks]
p19
p64

[options]
mode prove
depth 12

[engines]
smtbmc yices

[script]
p19: read_slang -DFORMAL -DFORMAL_PERIOD -G Period=19 --top wv_formal_dist wv_pkg.sv wv_dist_div.sv wv_dist_fine.sv wv_dist_phase.sv wv_dist.sv wv_dist_edge_chk.sv wv_formal_dist.sv
p64: read_slang -DFORMAL -G Period=64 --top wv_formal_dist wv_pkg.sv wv_dist_div.sv wv_dist_fine.sv wv_dist_phase.sv wv_dist.sv wv_dist_edge_chk.sv wv_formal_dist.sv
prep -top wv_formal_dist
opt_clean

[files]
../../rtl/wv_pkg.sv
../../rtl/wv_dist_div.sv
../../rtl/wv_dist_fine.sv
../../rtl/wv_dist_phase.sv
../../rtl/wv_dist.sv
../checkers/wv_dist_edge_chk.sv
../checkers/wv_grid.svh
wv_formal_dist.sv
