[tasks]
coherence
reread

[options]
coherence: mode prove
coherence: depth 3
reread: mode cover
reread: depth 30

[engines]
smtbmc yices

[script]
coherence: read_slang -I. --top icu_enc_table_formal icu_enc_table_formal.v icu_enc_lane.v icu_enc_geometry.v icu_enc_search.v icu_enc_decode.v icu_enc_visit.v icu_enc_emit.v icu_enc_prescan.v icu_enc_records.v icu_enc_control.v icu_ram_1r1w_free.v icu_fifo.v icu_bit_packer.v icu_lane_buffer.v
reread: read_slang -I. -G SHORT_SEGMENT=1 --top icu_enc_table_formal icu_enc_table_formal.v icu_enc_lane.v icu_enc_geometry.v icu_enc_search.v icu_enc_decode.v icu_enc_visit.v icu_enc_emit.v icu_enc_prescan.v icu_enc_records.v icu_enc_control.v icu_ram_1r1w_free.v icu_fifo.v icu_bit_packer.v icu_lane_buffer.v
prep -top icu_enc_table_formal

[files]
../../rtl/icu_defs.vh
../../rtl/icu_first_set.vh
../../rtl/icu_part_bound.vh
../../rtl/icu_enc_lane.v
../../rtl/icu_enc_geometry.v
../../rtl/icu_enc_search.v
../../rtl/icu_enc_decode.v
../../rtl/icu_enc_visit.v
../../rtl/icu_enc_emit.v
../../rtl/icu_enc_prescan.v
../../rtl/icu_enc_records.v
../../rtl/icu_enc_control.v
../../rtl/icu_fifo.v
../../rtl/icu_bit_packer.v
../../rtl/icu_lane_buffer.v
icu_ram_1r1w_free.v
icu_enc_table_formal.v
