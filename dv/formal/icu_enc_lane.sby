[tasks]
rules
reach

[options]
rules: mode prove
rules: depth 2
reach: mode cover
reach: depth 16

[engines]
rules: smtbmc bitwuzla
reach: smtbmc yices

[script]
rules: read_slang -I. --top icu_enc_rules_formal icu_enc_rules_formal.v icu_enc_decode.v icu_enc_visit.v icu_state_rules_prop.v
rules: prep -top icu_enc_rules_formal
reach: read_slang -I. --top icu_enc_lane_formal icu_enc_lane_formal.v icu_enc_lane.v icu_enc_geometry.v icu_enc_search.v icu_enc_decode.v icu_enc_visit.v icu_enc_emit.v icu_enc_prescan.v icu_enc_records.v icu_enc_control.v icu_ram_1r1w.v icu_fifo.v icu_bit_packer.v icu_lane_buffer.v icu_state_rules_prop.v icu_enc_lane_prop.v bind.sv
reach: prep -top icu_enc_lane_formal

[file bind.sv]
bind icu_enc_lane icu_enc_lane_prop u_prop (.*);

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
../../rtl/icu_ram_1r1w.v
../../rtl/icu_fifo.v
../../rtl/icu_bit_packer.v
../../rtl/icu_lane_buffer.v
icu_state_rules_prop.v
icu_enc_lane_prop.v
icu_enc_lane_formal.v
icu_enc_rules_formal.v
