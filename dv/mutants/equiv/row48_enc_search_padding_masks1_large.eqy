[gold]
read_slang -Igold gold/icu_enc_search.v --top icu_enc_search -G SLOTS=1 -G SLOT_BITS=1 -G POSITION_BITS=10 -G MASKS=1
hierarchy -top icu_enc_search
proc
memory_map
opt_clean
sim -clock clk -resetn rst_n -n 1 -w

[gate]
read_slang -Igate gate/icu_enc_search.v --top icu_enc_search -G SLOTS=1 -G SLOT_BITS=1 -G POSITION_BITS=10 -G MASKS=1
hierarchy -top icu_enc_search
proc
memory_map
opt_clean
sim -clock clk -resetn rst_n -n 1 -w

[strategy sat]
use sat
depth 5

[strategy pdr]
use sby
depth 20
engine abc pdr
