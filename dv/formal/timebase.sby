[tasks]
p19
p25
p64
p256

[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
p19: read_slang -G Period=19 --top wv_formal_timebase wv_pkg.sv wv_timebase.sv wv_formal_timebase.sv
p25: read_slang -G Period=25 --top wv_formal_timebase wv_pkg.sv wv_timebase.sv wv_formal_timebase.sv
p64: read_slang -G Period=64 --top wv_formal_timebase wv_pkg.sv wv_timebase.sv wv_formal_timebase.sv
p256: read_slang -G Period=256 --top wv_formal_timebase wv_pkg.sv wv_timebase.sv wv_formal_timebase.sv
prep -top wv_formal_timebase

[files]
../../rtl/wv_pkg.sv
../../rtl/wv_timebase.sv
../checkers/wv_grid.svh
wv_formal_timebase.sv
