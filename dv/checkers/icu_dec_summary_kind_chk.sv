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
    input wire                     fresh,
    input wire [   CHUNK_BITS-1:0] load_chunk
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

  function automatic logic level2_covers();
    for (int g = 0; g < GROUPS; g++) begin
      for (int c = 0; c < CHUNKS; c++) begin
        if (!level2[g*CHUNKS+c] && ((shadow[c] & pattern[g*ROW_BITS+:ROW_BITS]) != '0)) return 1'b0;
      end
    end
    return 1'b1;
  endfunction
  assert property (@(posedge clk) disable iff (!rst_n || discard) level2_covers());

  // one entry per chunk, none for the held chunk, and never more entries than the queue holds
  function automatic logic entries_unique();
    for (int i = 0; i < DEPTH; i++) begin
      for (int j = i + 1; j < DEPTH; j++) begin
        if (entry_valid_reg[i] && entry_valid_reg[j] && (entry_chunk_reg[i] == entry_chunk_reg[j]))
          return 1'b0;
      end
    end
    return 1'b1;
  endfunction
  assert property (@(posedge clk) disable iff (!rst_n) entries_unique());
  assert property (@(posedge clk) disable iff (!rst_n) held_ready |-> !held_entry_any);
  assert property (@(posedge clk) disable iff (!rst_n || discard) push_new |-> free_any);
  assert property (@(posedge clk) disable iff (!rst_n || discard)
                   extra_push_new |-> (push_new ? second_free_any : free_any));
  assert property (@(posedge clk) disable iff (!rst_n) update_en && extra_en |-> update_chunk != extra_chunk);

endmodule

bind icu_dec_summary_kind icu_dec_summary_kind_chk #(
    .CHUNKS    (CHUNKS),
    .CHUNK_BITS(CHUNK_BITS),
    .ROW_BITS  (ROW_BITS),
    .GROUPS    (GROUPS),
    .INIT      (INIT),
    .DEPTH     (DEPTH)
) u_dec_summary_kind_chk (.*);
