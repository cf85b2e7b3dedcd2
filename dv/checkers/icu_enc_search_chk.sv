module icu_enc_search_chk #(
    parameter SUBS = 1,
    parameter SLOT_BITS = 1,
    parameter POSITION_BITS = 10,
    parameter QUEUE = 6,
    parameter CHUNK_BITS = 6,
    parameter CHUNK = 64,
    parameter TABLE_BITS = 10,
    parameter WORDS = 1024,
    parameter CHUNKS = 16,
    parameter SLOT_CHUNKS = 16,
    parameter INDEX_BITS = 4,
    parameter ADDRESS_BITS = 4
) (
    input wire                      clk,
    input wire                      rst_n,
    input wire                      clear,
    input wire                      discard,
    input wire [       3*CHUNK-1:0] level_masks,
    input wire                      sort,
    input wire [               2:0] phase,
    input wire [     SLOT_BITS-1:0] slot,
    input wire [   POSITION_BITS:0] position,
    input wire                      wb_group_write,
    input wire                      wb_state_write,
    input wire [     SLOT_BITS-1:0] wb_slot,
    input wire [ POSITION_BITS-1:0] wb_position,
    input wire [               2:0] wb_bits,
    input wire                      wb_set_valid,
    input wire [ POSITION_BITS-1:0] wb_set_position,
    input wire [               3:0] wb_set_mask,
    input wire [               2:0] wb_set_shift,
    input wire                      set_valid,
    input wire [     SLOT_BITS-1:0] set_slot,
    input wire [ POSITION_BITS-1:0] set_position,
    input wire [               3:0] set_mask,
    input wire [               2:0] set_shift,
    input wire                      group_merge_valid_reg,
    input wire                      state_merge_valid_reg,
    input wire [      3*CHUNKS-1:0] group_summary_reg,
    input wire [      3*CHUNKS-1:0] refine_summary_reg,
    input wire [      3*CHUNKS-1:0] sort_summary_reg,
    input wire [         QUEUE-1:0] entry_valid_reg,
    input wire [         QUEUE-1:0] entry_ready_reg,
    input wire                      entry_sort_reg   [QUEUE],
    input wire [               2:0] entry_phase_reg  [QUEUE],
    input wire [     SLOT_BITS-1:0] entry_slot_reg   [QUEUE],
    input wire [    INDEX_BITS-1:0] entry_index_reg  [QUEUE],
    input wire [         CHUNK-1:0] entry_bits_reg   [QUEUE]
);

  localparam [2:0] PH_GROUP = 3'd1;
  localparam [2:0] PH_LEVEL1 = 3'd2;

  function automatic [TABLE_BITS-1:0] word_of(input [SLOT_BITS-1:0] slot_in, input [POSITION_BITS-1:0] position_in);
    logic [SLOT_BITS+POSITION_BITS-1:0] joined;
    joined = {slot_in, position_in};
    if (SUBS == 1) joined = {{SLOT_BITS{1'b0}}, position_in};
    return joined[TABLE_BITS-1:0];
  endfunction

  // the targets of a set, the sets written back with a record, and the word written with them share a chunk
  genvar t;
  generate
    for (t = 0; t < 4; t = t + 1) begin : g_target
      wire [POSITION_BITS-1:0] target = set_position + (POSITION_BITS'(t) << set_shift);
      wire [POSITION_BITS-1:0] wb_target = wb_set_position + (POSITION_BITS'(t) << wb_set_shift);
      assert property (@(posedge clk) disable iff (!rst_n || discard)
                       set_valid && set_mask[t] |-> (target >> CHUNK_BITS) == (set_position >> CHUNK_BITS));
      assert property (@(posedge clk) disable iff (!rst_n || discard)
                       wb_set_valid && wb_set_mask[t] |-> (wb_target >> CHUNK_BITS) == (wb_set_position >> CHUNK_BITS));
    end
  endgenerate
  assert property (@(posedge clk) disable iff (!rst_n || discard)
                   wb_set_valid && wb_state_write |-> (wb_set_position >> CHUNK_BITS) == (wb_position >> CHUNK_BITS));

  // reference maps, written as the table words are written back and as splits are decided
  logic [WORDS-1:0] group_ref[3];
  logic [WORDS-1:0] refine_ref;
  logic [WORDS-1:0] sort_ref;
  logic coherent_reg;

  always_ff @(posedge clk) begin
    if (!rst_n || discard) coherent_reg <= 1'b0;
    else if (clear) coherent_reg <= 1'b1;
    if (!rst_n || clear) begin
      for (int k = 0; k < 3; k++) group_ref[k] <= '0;
      refine_ref <= '0;
      sort_ref <= '0;
    end else begin
      if (wb_group_write) for (int k = 0; k < 3; k++) group_ref[k][word_of(wb_slot, wb_position)] <= wb_bits[k];
      if (wb_state_write) begin
        refine_ref[word_of(wb_slot, wb_position)] <= wb_bits[0];
        sort_ref[word_of(wb_slot, wb_position)]   <= wb_bits[1];
      end
      if (set_valid)
        for (int s = 0; s < 4; s++)
          if (set_mask[s]) sort_ref[word_of(set_slot, set_position + (POSITION_BITS'(s) << set_shift))] <= 1'b1;
    end
  end

  // with no update in flight, every second-level bit is the OR of its chunk under its entry group
  wire quiet = coherent_reg && !group_merge_valid_reg && !state_merge_valid_reg && !wb_group_write &&
      !wb_state_write && !wb_set_valid;
  genvar c;
  genvar m;
  generate
    for (c = 0; c < CHUNKS; c = c + 1) begin : g_chunk
      for (m = 0; m < 3; m = m + 1) begin : g_level
        assert property (@(posedge clk) disable iff (!rst_n || !quiet)
                         group_summary_reg[m*CHUNKS+c] == |group_ref[m][c*CHUNK+:CHUNK]);
        assert property (@(posedge clk) disable iff (!rst_n || !quiet)
                         refine_summary_reg[m*CHUNKS+c] == |(refine_ref[c*CHUNK+:CHUNK] & level_masks[m*CHUNK+:CHUNK]));
        assert property (@(posedge clk) disable iff (!rst_n || !quiet)
                         sort_summary_reg[m*CHUNKS+c] == |(sort_ref[c*CHUNK+:CHUNK] & level_masks[m*CHUNK+:CHUNK]));
      end
    end
  endgenerate

  // a fetched chunk of the sweep searched holds exactly the work from the search position on
  genvar e;
  generate
    for (e = 0; e < QUEUE; e = e + 1) begin : g_entry
      wire mine = entry_valid_reg[e] && entry_ready_reg[e] && entry_sort_reg[e] == sort &&
          entry_phase_reg[e] == phase && (SUBS == 1 || entry_slot_reg[e] == slot);
      wire [POSITION_BITS-1:0] base = POSITION_BITS'(entry_index_reg[e]) << CHUNK_BITS;
      wire [TABLE_BITS-1:0] first = word_of(entry_slot_reg[e], base);
      wire [1:0] level = entry_phase_reg[e][1:0] - 2'd2;
      wire [1:0] kind = !entry_sort_reg[e] ? 2'd0 : (entry_phase_reg[e] == PH_GROUP) ? 2'd2 : 2'd1;
      wire [CHUNK-1:0] expect_bits = (entry_phase_reg[e] < PH_LEVEL1) ? group_ref[kind][first+:CHUNK] :
          ((entry_sort_reg[e] ? sort_ref[first+:CHUNK] : refine_ref[first+:CHUNK]) &
           level_masks[level*CHUNK+:CHUNK]);
      wire [POSITION_BITS:0] index_wide = (POSITION_BITS + 1)'(entry_index_reg[e]);
      wire [CHUNK-1:0] ahead = position[POSITION_BITS] ? '0 :
          (index_wide > (position >> CHUNK_BITS)) ? '1 :
          (index_wide == (position >> CHUNK_BITS)) ? ({CHUNK{1'b1}} << position[CHUNK_BITS-1:0]) : '0;
      assert property (@(posedge clk) disable iff (!rst_n || !coherent_reg)
                       mine |-> (entry_bits_reg[e] & ahead) == (expect_bits & ahead));
    end
  endgenerate

endmodule

bind icu_enc_search icu_enc_search_chk #(
    .SUBS(SUBS),
    .SLOT_BITS(SLOT_BITS),
    .POSITION_BITS(POSITION_BITS),
    .QUEUE(QUEUE),
    .CHUNK_BITS(CHUNK_BITS),
    .CHUNK(CHUNK),
    .TABLE_BITS(TABLE_BITS),
    .WORDS(WORDS),
    .CHUNKS(CHUNKS),
    .SLOT_CHUNKS(SLOT_CHUNKS),
    .INDEX_BITS(INDEX_BITS),
    .ADDRESS_BITS(ADDRESS_BITS)
) u_enc_search_chk (.*);
