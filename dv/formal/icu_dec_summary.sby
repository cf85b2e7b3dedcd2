[tasks]
zero
ones

[options]
mode prove
depth 6

[engines]
smtbmc bitwuzla

[script]
zero: read_slang -I. --top icu_dec_summary_formal -G INIT=0 icu_dec_summary_formal.v icu_dec_summary_kind.v icu_ram_1r1w.v icu_dec_summary_prop.v bind.sv
ones: read_slang -I. --top icu_dec_summary_formal -G INIT=1 icu_dec_summary_formal.v icu_dec_summary_kind.v icu_ram_1r1w.v icu_dec_summary_prop.v bind.sv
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
