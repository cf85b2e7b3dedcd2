module icu_dec_summary_kind_chk #(
    parameter CHUNKS = 32,
    parameter CHUNK_BITS = 5,
    parameter ROW_BITS = 64,
    parameter GROUPS = 3,
    parameter [0:0] INIT = 1'b0,
    parameter DEPTH = 8
) (
    input wire clk,
    input wire rst_n,
    input wire discard,

    input wire [GROUPS*ROW_BITS-1:0] pattern,
    input wire                       update_en,
    input wire [     CHUNK_BITS-1:0] update_chunk,
    input wire [       ROW_BITS-1:0] set_in,
    input wire [       ROW_BITS-1:0] clear_in,
    input wire                       extra_en,
    input wire [     CHUNK_BITS-1:0] extra_chunk,
    input wire [       ROW_BITS-1:0] extra_set,

    input wire                     held_ready,
    input wire [   CHUNK_BITS-1:0] held_chunk_reg,
    input wire [     ROW_BITS-1:0] held_word_reg,
    input wire                     held_entry_any,
    input wire                     push_new,
    input wire                     free_any,
    input wire                     second_free_any,
    input wire                     extra_push_new,
    input wire [        DEPTH-1:0] entry_valid_reg,
    input wire [   CHUNK_BITS-1:0] entry_chunk_reg[DEPTH],
    input wire [GROUPS*CHUNKS-1:0] level2,
    input wire [   CHUNK_BITS-1:0] merge_chunk,
    input wire [   CHUNK_BITS-1:0] write_chunk,
    input wire                     fresh,
    input wire [   CHUNK_BITS-1:0] load_chunk,
    input wire [              1:0] held_state_reg,
    input wire [              1:0] merge_state_reg,
    input wire                     merge_read_reg,
    input wire [              3:0] ahead_state,
    input wire [              1:0] ahead_ready,
    input wire [ 2*CHUNK_BITS-1:0] ahead_held_chunk,
    input wire [   2*ROW_BITS-1:0] ahead_held_word,
    input wire                     merge_cancel
);

  // the word last written to every chunk
  logic [ROW_BITS-1:0] shadow[CHUNKS];
  always_ff @(posedge clk) begin
    if (!rst_n || discard) begin
      for (int c = 0; c < CHUNKS; c++) shadow[c] <= {ROW_BITS{INIT}};
    end else begin
      if (update_en) shadow[update_chunk] <= (shadow[update_chunk] & ~clear_in) | set_in;
      if (extra_en) shadow[extra_chunk] <= shadow[extra_chunk] | extra_set;
    end
  end

  // the held word is the chunk's last word, and the second level covers every chunk with work
  assert property (@(posedge clk) disable iff (!rst_n || discard)
                   held_ready |-> held_word_reg == shadow[held_chunk_reg]);
  assert property (@(posedge clk) disable iff (!rst_n || discard)
                   fresh && !(held_ready && held_chunk_reg == load_chunk) |-> shadow[load_chunk] == {ROW_BITS{INIT}});

  // A chunk's second-level bits fall only when its word is written to the RAM, and its word changes only
  // with an update, so the chunks touched in the clock before are the only ones to check.
  function automatic logic level2_covers(input logic [CHUNK_BITS-1:0] c);
    for (int g = 0; g < GROUPS; g++) begin
      if (!level2[g*CHUNKS+c] && ((shadow[c] & pattern[g*ROW_BITS+:ROW_BITS]) != '0)) return 1'b0;
    end
    return 1'b1;
  endfunction
  logic [CHUNK_BITS-1:0] touched_reg[4];
  logic [GROUPS*ROW_BITS-1:0] pattern_reg;
  always_ff @(posedge clk) begin
    touched_reg[0] <= update_chunk;
    touched_reg[1] <= extra_chunk;
    touched_reg[2] <= write_chunk;
    touched_reg[3] <= merge_chunk;
    pattern_reg <= pattern;
  end
  function automatic logic level2_covers_all();
    for (int c = 0; c < CHUNKS; c++) begin
      if (!level2_covers(c[CHUNK_BITS-1:0])) return 1'b0;
    end
    return 1'b1;
  endfunction
  assert property (@(posedge clk) disable iff (!rst_n || discard) level2_covers(
      touched_reg[0]
  ) && level2_covers(
      touched_reg[1]
  ) && level2_covers(
      touched_reg[2]
  ) && level2_covers(
      touched_reg[3]
  ));
  // the level patterns change only when a part starts, where every chunk is checked again
  assert property (@(posedge clk) disable iff (!rst_n || discard) (pattern != pattern_reg) |-> level2_covers_all());

  // one entry per chunk, none for the held chunk, and never more entries than the queue holds
  function automatic logic chunk_free(input logic [CHUNK_BITS-1:0] c);
    for (int i = 0; i < DEPTH; i++) begin
      if (entry_valid_reg[i] && (entry_chunk_reg[i] == c)) return 1'b0;
    end
    return 1'b1;
  endfunction
  assert property (@(posedge clk) disable iff (!rst_n || discard) push_new |-> chunk_free(
      update_chunk
  ));
  assert property (@(posedge clk) disable iff (!rst_n || discard) extra_push_new |-> chunk_free(
      extra_chunk
  ));
  assert property (@(posedge clk) disable iff (!rst_n) held_ready |-> !held_entry_any);
  assert property (@(posedge clk) disable iff (!rst_n || discard) push_new |-> free_any);
  assert property (@(posedge clk) disable iff (!rst_n || discard)
                   extra_push_new |-> (push_new ? second_free_any : free_any));
  assert property (@(posedge clk) disable iff (!rst_n) update_en && extra_en |-> update_chunk != extra_chunk);

  // a merge that captures beside a load read nothing, because the load took the port
  assert property (@(posedge clk) disable iff (!rst_n || discard)
                   held_state_reg == 2'd2 && merge_state_reg == 2'd1 |-> !merge_read_reg);

  // a read-ahead word is its chunk's last word once captured, and no chunk has two copies in registers
  for (genvar slot = 0; slot < 2; slot++) begin : g_ahead
    wire [CHUNK_BITS-1:0] chunk = ahead_held_chunk[slot*CHUNK_BITS+:CHUNK_BITS];
    assert property (@(posedge clk) disable iff (!rst_n || discard)
                     ahead_ready[slot] |-> ahead_held_word[slot*ROW_BITS+:ROW_BITS] == shadow[chunk]);
    assert property (@(posedge clk) disable iff (!rst_n || discard)
                     (ahead_state[slot*2+:2] != 2'd0) && (held_state_reg != 2'd0) |-> chunk != held_chunk_reg);
  end
  assert property (@(posedge clk) disable iff (!rst_n || discard)
                   (ahead_state[1:0] != 2'd0) && (ahead_state[3:2] != 2'd0) |->
                   ahead_held_chunk[0+:CHUNK_BITS] != ahead_held_chunk[CHUNK_BITS+:CHUNK_BITS]);

  // merge cancelled by the held capture
  // The testbench reads the hit count, because Verilator gives covergroups no coverage at run time.
  covergroup merge_cancel_cg @(posedge clk);
    held_capture: coverpoint merge_cancel iff (rst_n && !discard) {bins cancelled = {1'b1};}
  endgroup
  merge_cancel_cg merge_cancel_cov = new();

  int unsigned merge_cancel_hits;
  always_ff @(posedge clk) begin
    if (!rst_n) merge_cancel_hits <= 0;
    else if (merge_cancel && !discard) merge_cancel_hits <= merge_cancel_hits + 1;
  end

endmodule

bind icu_dec_summary_kind icu_dec_summary_kind_chk #(
    .CHUNKS    (CHUNKS),
    .CHUNK_BITS(CHUNK_BITS),
    .ROW_BITS  (ROW_BITS),
    .GROUPS    (GROUPS),
    .INIT      (INIT),
    .DEPTH     (DEPTH)
) u_dec_summary_kind_chk (.*);
