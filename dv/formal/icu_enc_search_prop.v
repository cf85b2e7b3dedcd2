module icu_enc_search_prop #(
    parameter RAM_KINDS = 2,
    parameter LINES = 3,
    parameter ADDRESS_BITS = 7,
    parameter CHUNK_BITS = 6,
    parameter CHUNK_INDEX_BITS = 1,
    parameter CHUNKS = 2,
    parameter RAM_ADDRESS_BITS = 2
) (
    input wire                             clk,
    input wire                             rst_n,
    input wire                             clear,
    input wire                             write_valid,
    input wire [         ADDRESS_BITS-1:0] write_address,
    input wire [                      2:0] write_bits,
    input wire                             set_valid,
    input wire [         ADDRESS_BITS-1:0] set_address,
    input wire [                      3:0] set_mask,
    input wire [                      2:0] set_shift,
    input wire                             update_lost,
    input wire                             read_issue,
    input wire [     RAM_ADDRESS_BITS-1:0] read_address,
    input wire [      (1<<CHUNK_BITS)-1:0] ram_read_data,
    input wire                             write_issue,
    input wire [     RAM_ADDRESS_BITS-1:0] write_address_ram,
    input wire [      (1<<CHUNK_BITS)-1:0] write_data,
    input wire [    RAM_KINDS*CHUNKS-1:0] stored_reg,
    input wire [                LINES-1:0] line_used_reg,
    input wire [                LINES-1:0] line_full_reg,
    input wire [                LINES-1:0] line_fill_reg,
    input wire [                LINES-1:0] line_dirty_reg,
    input wire [2*LINES-1:0] line_kinds,
    input wire [CHUNK_INDEX_BITS*LINES-1:0] line_chunks,
    input wire [(1<<CHUNK_BITS)*LINES-1:0] line_words,
    input wire [(1<<CHUNK_BITS)*LINES-1:0] line_clears
);

  localparam CHUNK = 1 << CHUNK_BITS;

  reg reset_done = 1'b0;
  always @(posedge clk) reset_done <= 1'b1;
  always @(*) if (!reset_done) assume (!rst_n);

  // one free first-level word
  reg [1:0] free_kind;
  reg [CHUNK_INDEX_BITS-1:0] free_chunk;
  always @(posedge clk) begin
    free_kind  <= free_kind;
    free_chunk <= free_chunk;
  end
  wire [RAM_ADDRESS_BITS-1:0] free_address = free_kind * CHUNKS + free_chunk;
  always @(*) begin
    assume (free_kind < RAM_KINDS);
    assume (free_chunk < CHUNKS);
  end

  // the lane keeps the targets of one set in one chunk, and gives every update a line
  wire [CHUNK_INDEX_BITS-1:0] set_chunk = set_address >> CHUNK_BITS;
  integer t;
  always @(*) begin
    for (t = 0; t < 4; t = t + 1) begin
      if (set_valid && set_mask[t]) assume (((set_address + (t << set_shift)) >> CHUNK_BITS) == set_chunk);
    end
    assume (!update_lost);
  end

  // last word written, or the initial word
  reg [CHUNK-1:0] reference_reg;
  reg [CHUNK-1:0] reference_next;
  integer u;
  always @(*) begin
    reference_next = reference_reg;
    if (write_valid && (write_address >> CHUNK_BITS) == free_chunk)
      reference_next[write_address[CHUNK_BITS-1:0]] = write_bits[free_kind];
    if (set_valid && free_kind == 2'd1 && set_chunk == free_chunk) begin
      for (u = 0; u < 4; u = u + 1) begin
        if (set_mask[u]) reference_next[(set_address + (u << set_shift)) % CHUNK] = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n || clear) reference_reg <= {CHUNK{1'b0}};
    else reference_reg <= reference_next;
  end

  // the macro returns the word read in the clock before, unless that word was written in the same clock
  reg [CHUNK-1:0] ram_word_reg;
  reg read_reg;
  always @(posedge clk) begin
    if (write_issue && write_address_ram == free_address) ram_word_reg <= write_data;
    read_reg <= read_issue && read_address == free_address &&
        !(write_issue && write_address_ram == free_address);
  end

  always @(*) if (read_reg) assume (ram_read_data == ram_word_reg);

  // the word as the search reads it
  wire [LINES-1:0] owners;
  wire [CHUNK*LINES-1:0] owned_words;
  genvar g;
  generate
    for (g = 0; g < LINES; g = g + 1) begin : g_line
      wire [1:0] kind = line_kinds[2*g+:2];
      wire [CHUNK_INDEX_BITS-1:0] chunk = line_chunks[CHUNK_INDEX_BITS*g+:CHUNK_INDEX_BITS];
      wire [CHUNK-1:0] word = line_words[CHUNK*g+:CHUNK];
      wire [CHUNK-1:0] clear_bits = line_clears[CHUNK*g+:CHUNK];
      wire [CHUNK-1:0] stored_word = stored_reg[free_address] ? ram_word_reg : {CHUNK{1'b0}};

      // a clean line holds what the RAM holds
      always @(*) begin
        if (reset_done && rst_n && owners[g] && !line_dirty_reg[g]) begin
          if (line_full_reg[g]) assert (word == stored_word);
          else assert (word == {CHUNK{1'b0}} && clear_bits == {CHUNK{1'b0}});
        end
      end
      assign owners[g] = line_used_reg[g] && kind == free_kind && chunk == free_chunk;
      assign owned_words[CHUNK*g+:CHUNK] = !owners[g] ? {CHUNK{1'b0}} :
          (line_full_reg[g] ? word : ((stored_word & ~clear_bits) | word));
    end
  endgenerate

  reg [CHUNK-1:0] view;
  integer l;
  always @(*) begin
    view = (owners == {LINES{1'b0}} && stored_reg[free_address]) ? ram_word_reg : {CHUNK{1'b0}};
    for (l = 0; l < LINES; l = l + 1) view = view | owned_words[CHUNK*l+:CHUNK];
  end

  // no two lines hold one word
  genvar a;
  genvar b;
  generate
    for (a = 0; a < LINES; a = a + 1) begin : g_first
      for (b = a + 1; b < LINES; b = b + 1) begin : g_second
        always @(*) begin
          if (reset_done && rst_n && line_used_reg[a] && line_used_reg[b])
            assert (line_kinds[2*a+:2] != line_kinds[2*b+:2] ||
                    line_chunks[CHUNK_INDEX_BITS*a+:CHUNK_INDEX_BITS] !=
                    line_chunks[CHUNK_INDEX_BITS*b+:CHUNK_INDEX_BITS]);
        end
      end
    end
  endgenerate

  integer w;
  always @(*) begin
    if (reset_done && rst_n) begin
      assert (view == reference_reg);
      assert ((owners & (owners - 1'b1)) == {LINES{1'b0}});
      assert (!(read_issue && write_issue && read_address == free_address && write_address_ram == free_address));
      for (w = 0; w < LINES; w = w + 1) begin
        if (owners[w] && !line_full_reg[w]) assert (stored_reg[free_address]);
        if (owners[w] && line_fill_reg[w]) assert (read_reg && !line_full_reg[w]);
        if (!line_used_reg[w]) assert (!line_fill_reg[w]);
        if (line_used_reg[w]) assert (line_kinds[2*w+:2] < RAM_KINDS);
        if (line_fill_reg[w]) assert (!line_full_reg[w]);
      end
    end
  end

endmodule
