[tasks]
zero
ones
cover_zero
cover_ones

[options]
zero: mode prove
zero: depth 6
ones: mode prove
ones: depth 6
cover_zero: mode cover
cover_zero: depth 16
cover_ones: mode cover
cover_ones: depth 16

[engines]
smtbmc bitwuzla

[script]
zero: read_slang -I. --top icu_dec_summary_formal -G INIT=0 icu_dec_summary_formal.v icu_dec_summary_kind.v icu_ram_1r1w.v icu_dec_summary_prop.v bind.sv
ones: read_slang -I. --top icu_dec_summary_formal -G INIT=1 icu_dec_summary_formal.v icu_dec_summary_kind.v icu_ram_1r1w.v icu_dec_summary_prop.v bind.sv
cover_zero: read_slang -I. --top icu_dec_summary_formal -G INIT=0 icu_dec_summary_formal.v icu_dec_summary_kind.v icu_ram_1r1w.v icu_dec_summary_prop.v bind.sv
cover_ones: read_slang -I. --top icu_dec_summary_formal -G INIT=1 icu_dec_summary_formal.v icu_dec_summary_kind.v icu_ram_1r1w.v icu_dec_summary_prop.v bind.sv
prep -top icu_dec_summary_formal
memory_map
opt_clean

[file bind.sv]
bind icu_dec_summary_kind icu_dec_summary_prop #(.CHUNKS(CHUNKS), .CHUNK_BITS(CHUNK_BITS), .ROW_BITS(ROW_BITS), .INIT(INIT), .DEPTH(DEPTH), .INDEX_BITS(INDEX_BITS), .RAM_BITS(RAM_BITS)) u_prop (.*);

[files]
../../rtl/icu_dec_summary_kind.v
../../rtl/icu_ram_1r1w.v
icu_dec_summary_formal.v
icu_dec_summary_prop.v
