[gold]
read_slang -Igold gold/icu_dec_update.v --top icu_dec_update
hierarchy -top icu_dec_update
proc
memory_map
opt_clean
sim -clock clk -resetn rst_n -n 1 -w

[gate]
read_slang -Igate gate/icu_dec_update.v --top icu_dec_update
hierarchy -top icu_dec_update
proc
memory_map
opt_clean
sim -clock clk -resetn rst_n -n 1 -w

[strategy pdr]
use sby
depth 20
engine abc pdr
