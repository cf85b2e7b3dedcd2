[tasks]
rules
table
reach

[options]
rules: mode prove
rules: depth 4
table: mode bmc
table: depth 24
reach: mode cover
reach: depth 24

[engines]
rules: smtbmc bitwuzla
table: smtbmc yices
reach: smtbmc yices

[script]
read_slang -I. --top icu_enc_lane_formal icu_enc_lane_formal.v icu_enc_lane.v icu_enc_geometry.v icu_enc_scan.v icu_ram_1r1w.v icu_fifo.v icu_bit_packer.v icu_lane_buffer.v icu_state_rules_prop.v icu_enc_lane_prop.v bind.sv
prep -top icu_enc_lane_formal

[file bind.sv]
rules: bind icu_enc_lane icu_enc_lane_prop #(.ENTRY_BITS(ENTRY_BITS), .CHECK_LOAD(0)) u_prop (.*);
table: bind icu_enc_lane icu_enc_lane_prop #(.ENTRY_BITS(ENTRY_BITS), .CHECK_LOAD(1)) u_prop (.*);
reach: bind icu_enc_lane icu_enc_lane_prop #(.ENTRY_BITS(ENTRY_BITS), .CHECK_LOAD(1)) u_prop (.*);

[files]
../../rtl/icu_defs.vh
../../rtl/icu_enc_lane.v
../../rtl/icu_enc_geometry.v
../../rtl/icu_enc_scan.v
../../rtl/icu_ram_1r1w.v
../../rtl/icu_fifo.v
../../rtl/icu_bit_packer.v
../../rtl/icu_lane_buffer.v
icu_state_rules_prop.v
icu_enc_lane_prop.v
icu_enc_lane_formal.v
