[gold]
read_slang -Igold gold/icu_dec_visit.v gold/icu_dec_summary.v gold/icu_dec_summary_kind.v gold/icu_ram_1r1w.v --top icu_dec_visit -G WORDS=1024 -G WORD_BITS=10
hierarchy -top icu_dec_visit
proc
memory_map
opt_clean
sim -clock clk -resetn rst_n -n 1 -w

[gate]
read_slang -Igate gate/icu_dec_visit.v gate/icu_dec_summary.v gate/icu_dec_summary_kind.v gate/icu_ram_1r1w.v --top icu_dec_visit -G WORDS=1024 -G WORD_BITS=10
hierarchy -top icu_dec_visit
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
