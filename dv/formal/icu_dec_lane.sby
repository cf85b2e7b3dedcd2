[tasks]
rules
reach

[options]
rules: mode prove
rules: depth 4
reach: mode cover
reach: depth 24

[engines]
rules: smtbmc bitwuzla
reach: smtbmc yices

[script]
read_slang -I. --top icu_dec_lane_formal icu_dec_lane_formal.v icu_dec_lane.v icu_dec_fetch.v icu_dec_visit.v icu_dec_summary.v icu_dec_summary_kind.v icu_dec_decide.v icu_dec_update.v icu_dec_buffer.v icu_bit_reader.v icu_ram_1r1w.v icu_fifo.v icu_dec_lane_prop.v bind.sv
prep -top icu_dec_lane_formal
memory_map
opt_clean

[file bind.sv]
rules: bind icu_dec_decide icu_dec_lane_prop #(.WORD_BITS(WORD_BITS), .CHECK_LOAD(0)) u_prop (.*);
reach: bind icu_dec_decide icu_dec_lane_prop #(.WORD_BITS(WORD_BITS), .CHECK_LOAD(1)) u_prop (.*);

[files]
../../rtl/icu_defs.vh
../../rtl/icu_first_set.vh
../../rtl/icu_two_of.vh
../../rtl/icu_dec_lane.v
../../rtl/icu_dec_fetch.v
../../rtl/icu_dec_visit.v
../../rtl/icu_dec_summary.v
../../rtl/icu_dec_summary_kind.v
../../rtl/icu_dec_decide.v
../../rtl/icu_dec_update.v
../../rtl/icu_dec_buffer.v
../../rtl/icu_bit_reader.v
../../rtl/icu_ram_1r1w.v
../../rtl/icu_fifo.v
icu_dec_lane_prop.v
icu_dec_lane_formal.v
