module icu_enc_search_chk #(
    parameter SLOT_BITS = 1,
    parameter POSITION_BITS = 10,
    parameter MASKS = 1,
    parameter RAM_KINDS = 3,
    parameter LINES = 8,
    parameter ADDRESS_BITS = 10,
    parameter CHUNK_BITS = 6,
    parameter CHUNK_INDEX_BITS = 4,
    parameter CHUNKS = 16,
    parameter WORDS = 1024,
    parameter RAM_DEPTH = 32,
    parameter RAM_ADDRESS_BITS = 5
) (
    input wire                             clk,
    input wire                             rst_n,
    input wire                             clear,
    input wire [MASKS*(1<<CHUNK_BITS)-1:0] cfg_masks,
    input wire                             find_enable,
    input wire [1:0]                       find_kind,
    input wire [1:0]                       find_mask,
    input wire [SLOT_BITS-1:0]             find_slot,
    input wire [POSITION_BITS:0]           find_position,
    input wire                             found,
    input wire [POSITION_BITS-1:0]         found_position,
    input wire                             ready,
    input wire                             write_valid,
    input wire [ADDRESS_BITS-1:0]          write_address,
    input wire [2:0]                       write_bits,
    input wire                             set_valid,
    input wire [3:0]                       set_mask,
    input wire [2:0]                       set_shift,
    input wire [ADDRESS_BITS-1:0]          set_address,
    input wire [CHUNK_INDEX_BITS-1:0]      set_chunk,
    input wire [(1<<CHUNK_BITS)-1:0]       set_bits,
    input wire                             update_lost,
    input wire                             write_issue,
    input wire [RAM_ADDRESS_BITS-1:0]      write_address_ram,
    input wire [(1<<CHUNK_BITS)-1:0]       write_data,
    input wire [RAM_KINDS*MASKS*CHUNKS-1:0] summary_reg,
    input wire [RAM_KINDS*CHUNKS-1:0]      stored_reg,
    input wire [LINES-1:0]                 line_used_reg,
    input wire [LINES-1:0]                 line_full_reg,
    input wire [2*LINES-1:0]               line_kinds,
    input wire [CHUNK_INDEX_BITS*LINES-1:0] line_chunks,
    input wire [(1<<CHUNK_BITS)*LINES-1:0] line_words,
    input wire [(1<<CHUNK_BITS)*LINES-1:0] line_clears
);

  localparam CHUNK = 1 << CHUNK_BITS;

  // reference map with every write and set applied in its own clock
  reg [RAM_KINDS*WORDS-1:0] reference_reg;
  reg [RAM_KINDS*WORDS-1:0] reference_next;
  reg [CHUNK-1:0] ram_copy[0:RAM_DEPTH-1];
  integer k;
  always @(*) begin
    reference_next = reference_reg;
    for (k = 0; k < RAM_KINDS; k = k + 1) begin
      if (write_valid) reference_next[k*WORDS+write_address] = write_bits[k];
    end
    if (set_valid) reference_next[WORDS+set_chunk*CHUNK+:CHUNK] = reference_next[WORDS+set_chunk*CHUNK+:CHUNK] | set_bits;
  end

  always @(posedge clk) begin
    if (!rst_n || clear) reference_reg <= {(RAM_KINDS * WORDS) {1'b0}};
    else reference_reg <= reference_next;
    if (write_issue) ram_copy[write_address_ram] <= write_data;
  end

  // what the search answers from the reference map
  wire [ADDRESS_BITS-1:0] find_address = (({{ADDRESS_BITS{1'b0}}, find_slot} << POSITION_BITS) |
      find_position[POSITION_BITS-1:0]) & {ADDRESS_BITS{1'b1}};
  wire [ADDRESS_BITS-1:0] slot_base = find_address & ~(({{ADDRESS_BITS{1'b0}}, 1'b1} << POSITION_BITS) - 1'b1);
  localparam SLOT_CHUNKS = 1 << (POSITION_BITS - CHUNK_BITS);
  reg reference_found;
  reg [POSITION_BITS-1:0] reference_position;
  reg [CHUNK-1:0] hits;
  reg [CHUNK-1:0] first_hits;
  integer first_chunk;
  integer a;
  integer b;
  always @(*) begin
    reference_found = 1'b0;
    reference_position = {POSITION_BITS{1'b0}};
    first_hits = {CHUNK{1'b0}};
    first_chunk = 0;
    for (a = SLOT_CHUNKS - 1; a >= 0; a = a - 1) begin
      hits = reference_reg[find_kind*WORDS+slot_base+a*CHUNK+:CHUNK] & cfg_masks[find_mask*CHUNK+:CHUNK];
      if (a < (find_position >> CHUNK_BITS)) hits = {CHUNK{1'b0}};
      if (a == (find_position >> CHUNK_BITS)) hits = hits & ({CHUNK{1'b1}} << find_position[CHUNK_BITS-1:0]);
      if (hits != {CHUNK{1'b0}}) begin
        first_hits = hits;
        first_chunk = a;
      end
    end
    for (b = CHUNK - 1; b >= 0; b = b - 1) begin
      if (first_hits[b]) begin
        reference_found = 1'b1;
        reference_position = first_chunk * CHUNK + b;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n || clear) !update_lost);

  assert property (@(posedge clk) disable iff (!rst_n || clear)
                   find_enable && ready |-> found == reference_found);

  assert property (@(posedge clk) disable iff (!rst_n || clear)
                   find_enable && ready && found |-> found_position == reference_position);

  // every target of a set lies in the chunk of the first
  genvar t;
  generate
    for (t = 0; t < 4; t = t + 1) begin : g_target
      wire [ADDRESS_BITS-1:0] target = set_address + (t[ADDRESS_BITS-1:0] << set_shift);
      assert property (@(posedge clk) disable iff (!rst_n || clear)
                       set_valid && set_mask[t] |-> (target >> CHUNK_BITS) == {{(ADDRESS_BITS - CHUNK_INDEX_BITS) {1'b0}}, set_chunk});
    end
  endgenerate

  // Every first-level word, wherever it lives, equals the reference, and the second level covers its work.
  genvar j;
  genvar c;
  genvar m;
  generate
    for (j = 0; j < RAM_KINDS; j = j + 1) begin : g_kind
      for (c = 0; c < CHUNKS; c = c + 1) begin : g_chunk
        reg [CHUNK-1:0] view;
        reg [LINES-1:0] owners;
        integer l;
        always @(*) begin
          view = stored_reg[j*CHUNKS+c] ? ram_copy[j*CHUNKS+c] : {CHUNK{1'b0}};
          owners = {LINES{1'b0}};
          for (l = 0; l < LINES; l = l + 1) begin
            if (line_used_reg[l] && line_kinds[2*l+:2] == j &&
                line_chunks[CHUNK_INDEX_BITS*l+:CHUNK_INDEX_BITS] == c) begin
              owners[l] = 1'b1;
              view = line_full_reg[l] ? line_words[CHUNK*l+:CHUNK] :
                  ((view & ~line_clears[CHUNK*l+:CHUNK]) | line_words[CHUNK*l+:CHUNK]);
            end
          end
        end
        assert property (@(posedge clk) disable iff (!rst_n || clear) $onehot0(owners));
        assert property (@(posedge clk) disable iff (!rst_n || clear)
                         view == reference_reg[j*WORDS+c*CHUNK+:CHUNK]);
        for (m = 0; m < MASKS; m = m + 1) begin : g_mask
          assert property (@(posedge clk) disable iff (!rst_n || clear)
                           |(reference_reg[j*WORDS+c*CHUNK+:CHUNK] & cfg_masks[m*CHUNK+:CHUNK]) |->
                           summary_reg[(j*MASKS+m)*CHUNKS+c]);
        end
      end
    end
  endgenerate

endmodule

bind icu_enc_search icu_enc_search_chk #(
    .SLOT_BITS(SLOT_BITS),
    .POSITION_BITS(POSITION_BITS),
    .MASKS(MASKS),
    .RAM_KINDS(RAM_KINDS),
    .LINES(LINES),
    .ADDRESS_BITS(ADDRESS_BITS),
    .CHUNK_BITS(CHUNK_BITS),
    .CHUNK_INDEX_BITS(CHUNK_INDEX_BITS),
    .CHUNKS(CHUNKS),
    .WORDS(WORDS),
    .RAM_DEPTH(RAM_DEPTH),
    .RAM_ADDRESS_BITS(RAM_ADDRESS_BITS)
) u_enc_search_chk (.*);
