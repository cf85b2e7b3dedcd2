[tasks]
coherence
coherence_large
coherence_small
reread

[options]
coherence: mode prove
coherence: depth 4
coherence_large: mode prove
coherence_large: depth 4
coherence_small: mode prove
coherence_small: depth 4
reread: mode cover
reread: depth 8

[engines]
smtbmc bitwuzla

[script]
coherence: read_slang -I. --top icu_dec_fetch_formal icu_dec_fetch_formal.v icu_dec_fetch.v icu_ram_1r1w_free.v
reread: read_slang -I. --top icu_dec_fetch_formal icu_dec_fetch_formal.v icu_dec_fetch.v icu_ram_1r1w_free.v
coherence_large: read_slang -I. -G WORDS=1024 -G BLOCK_BITS=13 --top icu_dec_fetch_formal icu_dec_fetch_formal.v icu_dec_fetch.v icu_ram_1r1w_free.v
coherence_small: read_slang -I. -G WORDS=2048 -G BLOCK_BITS=13 --top icu_dec_fetch_formal icu_dec_fetch_formal.v icu_dec_fetch.v icu_ram_1r1w_free.v
prep -top icu_dec_fetch_formal

[files]
../../rtl/icu_defs.vh
../../rtl/icu_dec_fetch.v
icu_ram_1r1w_free.v
icu_dec_fetch_formal.v
