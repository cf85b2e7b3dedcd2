[gold]
read_slang -Igold gold/icu_scheduler.v --top icu_scheduler -G LANES=4 -G SAMPLES_PER_CLOCK=2 -G SAMPLE_BITS=16
hierarchy -top icu_scheduler
proc
memory_map
opt_clean
sim -clock clk -resetn rst_n -n 1 -w

[gate]
read_slang -Igate gate/icu_scheduler.v --top icu_scheduler -G LANES=4 -G SAMPLES_PER_CLOCK=2 -G SAMPLE_BITS=16
hierarchy -top icu_scheduler
proc
memory_map
opt_clean
sim -clock clk -resetn rst_n -n 1 -w

[match icu_scheduler]
gold-nomatch s2_corr_reg
gold-nomatch s2_busy_reg
gold-nomatch s2_finish
gate-nomatch s2_corr_reg
gate-nomatch s2_busy_reg
gate-nomatch s2_finish

[strategy sat]
use sat
depth 2

[strategy pdr]
use sby
depth 20
engine abc pdr
