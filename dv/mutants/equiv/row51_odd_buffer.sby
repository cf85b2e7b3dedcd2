[tasks]
column_level1_large: column inductive
column_shared_large: column inductive column_shared
column_level1_small: column inductive
column_shared_small: column inductive column_shared
unit_level1_large: unit
unit_shared_large: unit
unit_level1_small: unit
unit_shared_small: unit
cover_shared_large: column column_shared cover
cover_shared_small: column column_shared cover

[options]
~cover: mode prove
inductive: depth 24
unit: depth 8
cover: mode cover
cover: depth 40
cover: vcd off

[engines]
smtbmc bitwuzla

[script]
column_level1_large: read_slang -I. -f sources.f --top row51_odd_buffer -G MAX_COLUMNS=2048 -G SAMPLE_BITS=16 -G FIRST_LEVEL=1 -G CONTEXTS=1 -G CONTEXT_BITS=1 -G ISSUE_INTERVAL=1 -G BYPASS=0 -G UNIT=0
column_shared_large: read_slang -I. -f sources.f --top row51_odd_buffer -G MAX_COLUMNS=2048 -G SAMPLE_BITS=16 -G FIRST_LEVEL=2 -G CONTEXTS=3 -G CONTEXT_BITS=2 -G ISSUE_INTERVAL=2 -G BYPASS=1 -G UNIT=0
column_level1_small: read_slang -I. -f sources.f --top row51_odd_buffer -G MAX_COLUMNS=1024 -G SAMPLE_BITS=12 -G FIRST_LEVEL=1 -G CONTEXTS=1 -G CONTEXT_BITS=1 -G ISSUE_INTERVAL=2 -G BYPASS=0 -G UNIT=0
column_shared_small: read_slang -I. -f sources.f --top row51_odd_buffer -G MAX_COLUMNS=1024 -G SAMPLE_BITS=12 -G FIRST_LEVEL=2 -G CONTEXTS=3 -G CONTEXT_BITS=2 -G ISSUE_INTERVAL=2 -G BYPASS=1 -G UNIT=0
unit_level1_large: read_slang -I. -f sources.f --top row51_odd_buffer -G MAX_COLUMNS=2048 -G SAMPLE_BITS=16 -G FIRST_LEVEL=1 -G CONTEXTS=1 -G CONTEXT_BITS=1 -G ISSUE_INTERVAL=1 -G BYPASS=0 -G UNIT=1
unit_shared_large: read_slang -I. -f sources.f --top row51_odd_buffer -G MAX_COLUMNS=2048 -G SAMPLE_BITS=16 -G FIRST_LEVEL=2 -G CONTEXTS=3 -G CONTEXT_BITS=2 -G ISSUE_INTERVAL=2 -G BYPASS=1 -G UNIT=1
unit_level1_small: read_slang -I. -f sources.f --top row51_odd_buffer -G MAX_COLUMNS=1024 -G SAMPLE_BITS=12 -G FIRST_LEVEL=1 -G CONTEXTS=1 -G CONTEXT_BITS=1 -G ISSUE_INTERVAL=2 -G BYPASS=0 -G UNIT=1
cover_shared_large: read_slang -I. -f sources.f --top row51_odd_buffer -G MAX_COLUMNS=2048 -G SAMPLE_BITS=16 -G FIRST_LEVEL=2 -G CONTEXTS=3 -G CONTEXT_BITS=2 -G ISSUE_INTERVAL=2 -G BYPASS=1 -G UNIT=0
cover_shared_small: read_slang -I. -f sources.f --top row51_odd_buffer -G MAX_COLUMNS=1024 -G SAMPLE_BITS=12 -G FIRST_LEVEL=2 -G CONTEXTS=3 -G CONTEXT_BITS=2 -G ISSUE_INTERVAL=2 -G BYPASS=1 -G UNIT=0
unit_shared_small: read_slang -I. -f sources.f --top row51_odd_buffer -G MAX_COLUMNS=1024 -G SAMPLE_BITS=12 -G FIRST_LEVEL=2 -G CONTEXTS=3 -G CONTEXT_BITS=2 -G ISSUE_INTERVAL=2 -G BYPASS=1 -G UNIT=1
prep -top row51_odd_buffer
memory_map c:*stage_reg c:*control_reg
opt_expr
opt_clean
memory_nordff
unit: delete w:u_gold.u_col.out_valid %a %ci1 w:* %d
unit: delete w:u_gold.u_col.out_context %a %ci1 w:* %d
unit: delete w:u_gold.u_col.out_first %a %ci1 w:* %d
unit: delete w:u_gold.u_col.out_last %a %ci1 w:* %d
unit: delete w:u_gold.u_col.out_data %a %ci1 w:* %d
unit: delete w:u_gate.u_col.out_valid %a %ci1 w:* %d
unit: connect -nounset -set \u_gate.u_col.out_valid \g_unit.gate_col_valid
unit: delete w:u_gate.u_col.out_context %a %ci1 w:* %d
unit: connect -nounset -set \u_gate.u_col.out_context \g_unit.gate_col_context
unit: delete w:u_gate.u_col.out_first %a %ci1 w:* %d
unit: connect -nounset -set \u_gate.u_col.out_first \g_unit.gate_col_first
unit: delete w:u_gate.u_col.out_last %a %ci1 w:* %d
unit: connect -nounset -set \u_gate.u_col.out_last \g_unit.gate_col_last
unit: delete w:u_gate.u_col.out_data %a %ci1 w:* %d
unit: connect -nounset -set \u_gate.u_col.out_data \g_unit.gate_col_data
column: delete w:u_gate.u_col.g_buffer[0].write_data %a %ci1 w:* %d
column: connect -nounset -set \u_gate.u_col.g_buffer[0].write_data \u_gold.u_col.g_buffer[0].write_data
column: delete w:u_gate.u_col.g_buffer[1].write_data %a %ci1 w:* %d
column: connect -nounset -set \u_gate.u_col.g_buffer[1].write_data \u_gold.u_col.g_buffer[1].write_data
column: delete w:u_gate.u_col.g_buffer[2].write_data %a %ci1 w:* %d
column: connect -nounset -set \u_gate.u_col.g_buffer[2].write_data \u_gold.u_col.g_buffer[2].write_data
column: delete w:u_gate.u_col.g_buffer[3].write_data %a %ci1 w:* %d
column: connect -nounset -set \u_gate.u_col.g_buffer[3].write_data \u_gold.u_col.g_buffer[3].write_data
column: delete w:u_gate.u_col.g_buffer[4].write_data %a %ci1 w:* %d
column: connect -nounset -set \u_gate.u_col.g_buffer[4].write_data \u_gold.u_col.g_buffer[4].write_data
column: delete w:u_gate.u_col.g_buffer[0].g_context[0].u_ram.rdata %a %ci1 w:* %d
column: connect -nounset -set \u_gate.u_col.g_buffer[0].g_context[0].u_ram.rdata \u_gold.u_col.g_buffer[0].g_context[0].u_ram.rdata
column_shared: delete w:u_gate.u_col.g_buffer[0].g_context[1].u_ram.rdata %a %ci1 w:* %d
column_shared: connect -nounset -set \u_gate.u_col.g_buffer[0].g_context[1].u_ram.rdata \u_gold.u_col.g_buffer[0].g_context[1].u_ram.rdata
column_shared: delete w:u_gate.u_col.g_buffer[0].g_context[2].u_ram.rdata %a %ci1 w:* %d
column_shared: connect -nounset -set \u_gate.u_col.g_buffer[0].g_context[2].u_ram.rdata \u_gold.u_col.g_buffer[0].g_context[2].u_ram.rdata
column: delete w:u_gate.u_col.g_buffer[1].g_context[0].u_ram.rdata %a %ci1 w:* %d
column: connect -nounset -set \u_gate.u_col.g_buffer[1].g_context[0].u_ram.rdata \u_gold.u_col.g_buffer[1].g_context[0].u_ram.rdata
column_shared: delete w:u_gate.u_col.g_buffer[1].g_context[1].u_ram.rdata %a %ci1 w:* %d
column_shared: connect -nounset -set \u_gate.u_col.g_buffer[1].g_context[1].u_ram.rdata \u_gold.u_col.g_buffer[1].g_context[1].u_ram.rdata
column_shared: delete w:u_gate.u_col.g_buffer[1].g_context[2].u_ram.rdata %a %ci1 w:* %d
column_shared: connect -nounset -set \u_gate.u_col.g_buffer[1].g_context[2].u_ram.rdata \u_gold.u_col.g_buffer[1].g_context[2].u_ram.rdata
column: delete w:u_gate.u_col.g_buffer[2].g_context[0].u_ram.rdata %a %ci1 w:* %d
column: connect -nounset -set \u_gate.u_col.g_buffer[2].g_context[0].u_ram.rdata \u_gold.u_col.g_buffer[2].g_context[0].u_ram.rdata
column_shared: delete w:u_gate.u_col.g_buffer[2].g_context[1].u_ram.rdata %a %ci1 w:* %d
column_shared: connect -nounset -set \u_gate.u_col.g_buffer[2].g_context[1].u_ram.rdata \u_gold.u_col.g_buffer[2].g_context[1].u_ram.rdata
column_shared: delete w:u_gate.u_col.g_buffer[2].g_context[2].u_ram.rdata %a %ci1 w:* %d
column_shared: connect -nounset -set \u_gate.u_col.g_buffer[2].g_context[2].u_ram.rdata \u_gold.u_col.g_buffer[2].g_context[2].u_ram.rdata
column: delete w:u_gate.u_col.g_buffer[3].g_context[0].u_ram.rdata %a %ci1 w:* %d
column: connect -nounset -set \u_gate.u_col.g_buffer[3].g_context[0].u_ram.rdata \u_gold.u_col.g_buffer[3].g_context[0].u_ram.rdata
column_shared: delete w:u_gate.u_col.g_buffer[3].g_context[1].u_ram.rdata %a %ci1 w:* %d
column_shared: connect -nounset -set \u_gate.u_col.g_buffer[3].g_context[1].u_ram.rdata \u_gold.u_col.g_buffer[3].g_context[1].u_ram.rdata
column_shared: delete w:u_gate.u_col.g_buffer[3].g_context[2].u_ram.rdata %a %ci1 w:* %d
column_shared: connect -nounset -set \u_gate.u_col.g_buffer[3].g_context[2].u_ram.rdata \u_gold.u_col.g_buffer[3].g_context[2].u_ram.rdata
opt_clean

[file sources.f]
icu_inv_engine.v
icu_inv_engine_gate.v
icu_inv_col.v
icu_inv_lane.v
icu_inv_row.v
icu_inv_step.v
icu_lift97_mul.v
icu_dwt_delay.v
icu_ram_1r1w_free.v
row51_odd_buffer.sv

[files]
gold/icu_defs.vh
gold/icu_inv_kind.vh
gold/icu_inv_engine.v
icu_inv_engine_gate.v
gold/icu_inv_col.v
gold/icu_inv_lane.v
gold/icu_inv_row.v
gold/icu_inv_step.v
gold/icu_lift97_mul.v
gold/icu_dwt_delay.v
icu_ram_1r1w_free.v
row51_odd_buffer.sv
