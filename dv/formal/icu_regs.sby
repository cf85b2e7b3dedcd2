[tasks]
large prove
small prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 2

[engines]
smtbmc yices

[script]
large: read_slang -I. --top icu_regs -G LANES=4 -G SAMPLES_PER_CLOCK=2 -G MAX_COLUMNS=2048 -G SAMPLE_BITS=16 icu_regs.v icu_regs_prop.v bind.sv
small: read_slang -I. --top icu_regs -G LANES=1 -G SAMPLES_PER_CLOCK=1 -G MAX_COLUMNS=1024 -G SAMPLE_BITS=12 icu_regs.v icu_regs_prop.v bind.sv
cover: read_slang -I. --top icu_regs icu_regs.v icu_regs_prop.v bind.sv
prep -top icu_regs

[file bind.sv]
bind icu_regs icu_regs_prop u_prop (
    .counters({counter_reg[6], counter_reg[5], counter_reg[4], counter_reg[3], counter_reg[2], counter_reg[1], counter_reg[0]}),
    .*
);

[files]
../../rtl/icu_defs.vh
../../rtl/icu_regs.v
icu_regs_prop.v
