module row50_chunk_loop #(
    parameter WORD_BITS = 10
) (
    input wire [CHUNKS-1:0] window_level2,
    input wire [CHUNK_BITS-1:0] chunk_reg,
    input wire [WORD_BITS:0] range_end_reg
);

  // widths as icu_dec_visit derives them from WORD_BITS
  localparam WORDS = 1 << WORD_BITS;
  localparam ROW_BITS = (WORDS >= 64) ? 64 : WORDS;
  localparam COL_BITS = $clog2(ROW_BITS);
  localparam CHUNKS = WORDS / ROW_BITS;
  localparam CHUNK_BITS = (CHUNKS > 1) ? $clog2(CHUNKS) : 1;
  localparam ROW_INDEX_BITS = WORD_BITS + 1 - COL_BITS;

  wire [ROW_INDEX_BITS-1:0] end_row = range_end_reg[WORD_BITS:COL_BITS];
  wire [COL_BITS-1:0] end_col = range_end_reg[COL_BITS-1:0];

  // the block as the design has it
  reg [CHUNKS-1:0] later_chunks;
  integer chunk_index;
  always @(*) begin
    for (chunk_index = 0; chunk_index < CHUNKS; chunk_index = chunk_index + 1) begin
      later_chunks[chunk_index] = window_level2[chunk_index] && (chunk_index > chunk_reg) &&
          ((chunk_index < {{(32 - ROW_INDEX_BITS) {1'b0}}, end_row}) ||
           ((chunk_index == {{(32 - ROW_INDEX_BITS) {1'b0}}, end_row}) && (end_col != {COL_BITS{1'b0}})));
    end
  end

  // the block with the mutated loop bound of row 50
  reg [CHUNKS-1:0] later_chunks_mutant;
  integer mutant_index;
  always @(*) begin
    for (mutant_index = 0; mutant_index <= CHUNKS; mutant_index = mutant_index + 1) begin
      later_chunks_mutant[mutant_index] = window_level2[mutant_index] && (mutant_index > chunk_reg) &&
          ((mutant_index < {{(32 - ROW_INDEX_BITS) {1'b0}}, end_row}) ||
           ((mutant_index == {{(32 - ROW_INDEX_BITS) {1'b0}}, end_row}) && (end_col != {COL_BITS{1'b0}})));
    end
  end

  always @(*) begin
    assert (later_chunks_mutant == later_chunks);
  end

  // every chunk after the first can be reported, so the comparison is not vacuous
  genvar chunk;
  generate
    for (chunk = 1; chunk < CHUNKS; chunk = chunk + 1) begin : g_chunk
      always @(*) cover (later_chunks[chunk]);
    end
  endgenerate

endmodule
