module icu_dec_summary_formal #(
    parameter CHUNKS = 4,
    parameter CHUNK_BITS = 2,
    parameter ROW_BITS = 4,
    parameter [0:0] INIT = 1'b0,
    parameter DEPTH = 4
) (
    input wire clk,

    // free inputs
    input wire                  discard,
    input wire                  update_en,
    input wire [CHUNK_BITS-1:0] update_chunk,
    input wire [  ROW_BITS-1:0] update_set,
    input wire [  ROW_BITS-1:0] update_clear,
    input wire                  extra_en,
    input wire [CHUNK_BITS-1:0] extra_chunk,
    input wire [  ROW_BITS-1:0] extra_set,
    input wire                  load_req,
    input wire [CHUNK_BITS-1:0] load_chunk,
    input wire [           1:0] ahead_req,
    input wire [2*CHUNK_BITS-1:0] ahead_chunk,
    input wire                  search_here
);

  reg reset_done = 1'b0;
  always @(posedge clk) reset_done <= 1'b1;
  wire rst_n = reset_done;

  wire held_ready;
  wire fresh;
  wire [CHUNK_BITS-1:0] held_chunk;
  wire [ROW_BITS-1:0] held_word;
  wire [1:0] ahead_ready;
  wire [2*CHUNK_BITS-1:0] ahead_held_chunk;
  wire [2*ROW_BITS-1:0] ahead_held_word;
  wire [CHUNKS-1:0] level2;
  wire room;

  icu_dec_summary_kind #(
      .CHUNKS    (CHUNKS),
      .CHUNK_BITS(CHUNK_BITS),
      .ROW_BITS  (ROW_BITS),
      .GROUPS    (1),
      .INIT      (INIT),
      .CLEARS    (1),
      .DEPTH     (DEPTH),
      .SPARE     (DEPTH)
  ) u_kind (
      .clk           (clk),
      .rst_n         (rst_n),
      .discard       (discard),
      .pattern       ({ROW_BITS{1'b1}}),
      .update_en     (update_en),
      .update_chunk  (update_chunk),
      .update_set    (update_set),
      .update_clear  (update_clear),
      .extra_en      (extra_en),
      .extra_chunk   (extra_chunk),
      .extra_set     (extra_set),
      .load_req      (load_req),
      .load_chunk    (load_chunk),
      .held_ready    (held_ready),
      .fresh         (fresh),
      .held_chunk_reg(held_chunk),
      .held_word_reg (held_word),
      .ahead_req       (ahead_req),
      .ahead_chunk     (ahead_chunk),
      .search_here     (search_here),
      .ahead_ready     (ahead_ready),
      .ahead_held_chunk(ahead_held_chunk),
      .ahead_held_word (ahead_held_word),
      .level2        (level2),
      .room          (room)
  );

  // a bit is either set or cleared by one update, and the lane never fills the queue
  always @(*) begin
    assume ((update_set & update_clear) == {ROW_BITS{1'b0}});
    assume (!(update_en && extra_en && (update_chunk == extra_chunk)));
    assume (!(u_kind.push_new && !u_kind.free_any));
    assume (!(u_kind.extra_push_new && !(u_kind.push_new ? u_kind.second_free_any : u_kind.free_any)));
  end

endmodule
