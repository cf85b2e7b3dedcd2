module row48_padding #(
    parameter POSITION_BITS = 10
) (
    input wire [SLOT_CHUNKS-1:0] value
);

  // widths as icu_enc_search derives them from POSITION_BITS
  localparam CHUNK_BITS = (POSITION_BITS < 6) ? POSITION_BITS : 6;
  localparam SLOT_CHUNK_BITS = POSITION_BITS - CHUNK_BITS;
  localparam SLOT_CHUNKS = 1 << SLOT_CHUNK_BITS;

  wire [63:0] padded = {{(64 - SLOT_CHUNKS) {1'b0}}, value};
  wire [63:0] padded_mutant = {{(65 - SLOT_CHUNKS) {1'b0}}, value};

  always @(*) begin
    assert (padded_mutant == padded);
  end

  // every chunk bit reaches the padded word
  genvar chunk;
  generate
    for (chunk = 0; chunk < SLOT_CHUNKS; chunk = chunk + 1) begin : g_chunk
      always @(*) cover (padded[chunk]);
    end
  endgenerate

endmodule
