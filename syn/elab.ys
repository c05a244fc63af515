# Read and elaborate the whole design
read_slang -f rtl/wv_top.f --top wv_top
hierarchy -check -top wv_top
proc
flatten
opt_clean

# No latch and no register initial value
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr
select -assert-none a:init

# No combinational loop, undriven or multiply driven net
check -assert
