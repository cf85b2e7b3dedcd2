module icu_enc_search_chk #(
    parameter MASKS = 1,
    parameter ADDRESS_BITS = 10,
    parameter CHUNK_BITS = 6,
    parameter CHUNK_INDEX_BITS = 4,
    parameter CHUNKS = 16,
    parameter WORDS = 1024
) (
    input wire                          clk,
    input wire                          rst_n,
    input wire                          clear,
    input wire [MASKS*(1<<CHUNK_BITS)-1:0] cfg_masks,
    input wire                          set_valid,
    input wire [3:0]                    set_mask,
    input wire [2:0]                    set_shift,
    input wire [ADDRESS_BITS-1:0]       set_address,
    input wire [CHUNK_INDEX_BITS-1:0]   set_chunk,
    input wire [3*WORDS-1:0]            map_reg,
    input wire [3*MASKS*CHUNKS-1:0]     summary_reg
);

  localparam CHUNK = 1 << CHUNK_BITS;

  // every target of a set lies in the chunk of the first
  genvar t;
  generate
    for (t = 0; t < 4; t = t + 1) begin : g_target
      wire [ADDRESS_BITS-1:0] target = set_address + (t[ADDRESS_BITS-1:0] << set_shift);
      assert property (@(posedge clk) disable iff (!rst_n || clear)
                       set_valid && set_mask[t] |-> (target >> CHUNK_BITS) == {{(ADDRESS_BITS - CHUNK_INDEX_BITS) {1'b0}}, set_chunk});
    end
  endgenerate

  // each summary bit is the OR of its chunk under its mask
  genvar k;
  genvar m;
  genvar c;
  generate
    for (k = 0; k < 3; k = k + 1) begin : g_kind
      for (m = 0; m < MASKS; m = m + 1) begin : g_mask
        for (c = 0; c < CHUNKS; c = c + 1) begin : g_chunk
          assert property (@(posedge clk) disable iff (!rst_n)
                           summary_reg[(k*MASKS+m)*CHUNKS+c] ==
                           |(map_reg[k*WORDS+c*CHUNK+:CHUNK] & cfg_masks[m*CHUNK+:CHUNK]));
        end
      end
    end
  endgenerate

endmodule

bind icu_enc_search icu_enc_search_chk #(
    .MASKS(MASKS),
    .ADDRESS_BITS(ADDRESS_BITS),
    .CHUNK_BITS(CHUNK_BITS),
    .CHUNK_INDEX_BITS(CHUNK_INDEX_BITS),
    .CHUNKS(CHUNKS),
    .WORDS(WORDS)
) u_enc_search_chk (.*);
