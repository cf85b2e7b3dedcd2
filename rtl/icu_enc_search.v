module icu_enc_search #(
    parameter SLOTS = 1,
    parameter SLOT_BITS = 1,
    parameter POSITION_BITS = 10,
    parameter MASKS = 1,
    parameter CHUNK_BITS = (POSITION_BITS < 6) ? POSITION_BITS : 6,
    parameter CHUNK = 1 << CHUNK_BITS
) (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire                     clear,
    input  wire [  MASKS*CHUNK-1:0] cfg_masks,
    input  wire [              1:0] find_kind,
    input  wire [              1:0] find_mask,
    input  wire [    SLOT_BITS-1:0] find_slot,
    input  wire [  POSITION_BITS:0] find_position,
    output wire                     found,
    output wire [POSITION_BITS-1:0] found_position,
    input  wire [    SLOT_BITS-1:0] lookup_slot,
    input  wire [POSITION_BITS-1:0] lookup_position,
    output wire                     lookup_written,
    input  wire                     write_valid,
    input  wire [    SLOT_BITS-1:0] write_slot,
    input  wire [POSITION_BITS-1:0] write_position,
    input  wire [              2:0] write_bits,
    input  wire                     set_valid,
    input  wire [    SLOT_BITS-1:0] set_slot,
    input  wire [POSITION_BITS-1:0] set_position,
    input  wire [              3:0] set_mask,
    input  wire [              2:0] set_shift
);

  localparam KINDS = 3;
  localparam SLOT_WIDTH = (SLOTS > 1) ? SLOT_BITS : 0;
  localparam ADDRESS_BITS = POSITION_BITS + SLOT_WIDTH;
  localparam WORDS = 1 << ADDRESS_BITS;
  localparam SLOT_CHUNK_BITS = POSITION_BITS - CHUNK_BITS;
  localparam SLOT_CHUNKS = 1 << SLOT_CHUNK_BITS;
  localparam CHUNKS = SLOTS * SLOT_CHUNKS;
  localparam CHUNK_INDEX_BITS = (ADDRESS_BITS > CHUNK_BITS) ? (ADDRESS_BITS - CHUNK_BITS) : 1;
  localparam SUMMARIES = KINDS * MASKS;

  // flat vectors, so that synthesis keeps them as flip-flops rather than inferring a memory
  reg [KINDS*WORDS-1:0] map_reg;
  reg [SUMMARIES*CHUNKS-1:0] summary_reg;

  `include "icu_first_set.vh"

  function automatic [ADDRESS_BITS-1:0] address_of;
    input [SLOT_BITS-1:0] slot;
    input [POSITION_BITS-1:0] position;
    // the slot bit is absent when the table holds one sub-stream
    /* verilator lint_off UNUSEDSIGNAL */
    reg [SLOT_BITS+POSITION_BITS-1:0] joined;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      joined = {slot, position};
      address_of = joined[ADDRESS_BITS-1:0];
    end
  endfunction

  function automatic [CHUNK_INDEX_BITS-1:0] chunk_of;
    input [ADDRESS_BITS-1:0] address;
    integer i;
    begin
      chunk_of = {CHUNK_INDEX_BITS{1'b0}};
      for (i = CHUNK_BITS; i < ADDRESS_BITS; i = i + 1) chunk_of[i-CHUNK_BITS] = address[i];
    end
  endfunction

  function automatic [POSITION_BITS-1:0] position_of;
    input [5:0] value;
    integer i;
    begin
      position_of = {POSITION_BITS{1'b0}};
      for (i = 0; i < 6 && i < POSITION_BITS; i = i + 1) position_of[i] = value[i];
    end
  endfunction

  function automatic [CHUNK-1:0] chunk_bits;
    input [WORDS-1:0] map;
    input [CHUNK_INDEX_BITS-1:0] chunk;
    begin
      chunk_bits = map[chunk*CHUNK+:CHUNK];
    end
  endfunction

  // current chunk from the position on, then the next chunk of this slot with work
  wire [ADDRESS_BITS-1:0] find_address = address_of(find_slot, find_position[POSITION_BITS-1:0]);
  wire find_end = find_position[POSITION_BITS];
  wire [CHUNK_INDEX_BITS-1:0] find_chunk = chunk_of(find_address);
  wire [CHUNK_BITS-1:0] find_bit = find_position[CHUNK_BITS-1:0];
  wire [CHUNK-1:0] find_mask_bits = cfg_masks[find_mask*CHUNK+:CHUNK];
  wire [WORDS-1:0] find_map = map_reg[find_kind*WORDS+:WORDS];
  wire [CHUNKS-1:0] find_summary = summary_reg[(find_kind*MASKS+{30'd0, find_mask})*CHUNKS+:CHUNKS];

  wire [CHUNK-1:0] current_hits = find_end ? {CHUNK{1'b0}} : (chunk_bits(
      find_map, find_chunk
  ) & find_mask_bits & ({CHUNK{1'b1}} << find_bit));

  wire [SLOT_CHUNKS-1:0] slot_summary = find_summary[find_slot*SLOT_CHUNKS+:SLOT_CHUNKS];
  wire [POSITION_BITS-1:0] find_chunk_base = (find_position[POSITION_BITS-1:0] >> CHUNK_BITS) << CHUNK_BITS;
  wire [POSITION_BITS:0] find_slot_chunk = {1'b0, find_position[POSITION_BITS-1:0]} >> CHUNK_BITS;
  wire [SLOT_CHUNKS-1:0] after_chunk = {{(SLOT_CHUNKS - 1) {1'b1}}, 1'b0} << find_slot_chunk;
  wire [SLOT_CHUNKS-1:0] later_chunks = find_end ? {SLOT_CHUNKS{1'b0}} : (slot_summary & after_chunk);

  wire [63:0] later_padded = {{(64 - SLOT_CHUNKS) {1'b0}}, later_chunks};
  wire [5:0] next_slot_chunk = first_of_64(later_padded);
  wire [POSITION_BITS-1:0] next_chunk_base = position_of(next_slot_chunk) << CHUNK_BITS;
  wire [CHUNK-1:0] next_hits = chunk_bits(
      find_map, chunk_of(address_of(find_slot, next_chunk_base))
  ) & find_mask_bits;

  wire [63:0] current_padded = {{(64 - CHUNK) {1'b0}}, current_hits};
  wire [63:0] next_padded = {{(64 - CHUNK) {1'b0}}, next_hits};
  wire [5:0] current_first = first_of_64(current_padded);
  wire [5:0] next_first = first_of_64(next_padded);
  wire current_found = |current_hits;

  assign found = current_found || (|later_chunks);
  wire [POSITION_BITS-1:0] current_bit = position_of(current_first);
  wire [POSITION_BITS-1:0] next_bit = position_of(next_first);
  assign found_position = current_found ? (find_chunk_base | current_bit) : (next_chunk_base | next_bit);

  // written bit of one word
  wire [ADDRESS_BITS-1:0] lookup_address = address_of(lookup_slot, lookup_position);
  assign lookup_written = map_reg[2*WORDS+lookup_address];

  // a chunk with this clock's write and set applied
  wire [ADDRESS_BITS-1:0] write_address = address_of(write_slot, write_position);
  wire [ADDRESS_BITS-1:0] set_address = address_of(set_slot, set_position);
  wire [CHUNK_INDEX_BITS-1:0] write_chunk = chunk_of(write_address);
  wire [CHUNK_INDEX_BITS-1:0] set_chunk = chunk_of(set_address);
  reg [ADDRESS_BITS-1:0] set_targets[0:3];

  integer t;
  always @(*) begin
    for (t = 0; t < 4; t = t + 1) set_targets[t] = set_address + (t[ADDRESS_BITS-1:0] << set_shift);
  end

  // A set marks one child word, or the first words of up to four sibling blocks. They all lie in the chunk
  // of the first target, so the set is applied as one chunk of bits.
  reg [CHUNK-1:0] set_bits;
  integer s;
  always @(*) begin
    set_bits = {CHUNK{1'b0}};
    for (s = 0; s < 4; s = s + 1) begin
      if (set_mask[s] && chunk_of(set_targets[s]) == set_chunk) set_bits[set_targets[s][CHUNK_BITS-1:0]] = 1'b1;
    end
  end

  function automatic [CHUNK-1:0] updated;
    input [CHUNK-1:0] value;
    input [CHUNK_INDEX_BITS-1:0] chunk;
    input integer kind;
    input write_on;
    input [CHUNK_INDEX_BITS-1:0] write_at;
    input [CHUNK_BITS-1:0] write_bit;
    input [2:0] write_values;
    input set_on;
    input [CHUNK_INDEX_BITS-1:0] set_at;
    input [CHUNK-1:0] set_values;
    begin
      updated = value;
      if (write_on && write_at == chunk) updated[write_bit] = write_values[kind];
      if (set_on && kind == 1 && set_at == chunk) updated = updated | set_values;
    end
  endfunction

  integer c;
  reg [CHUNK-1:0] write_chunk_next[0:KINDS-1];
  always @(*) begin
    for (c = 0; c < KINDS; c = c + 1) begin
      write_chunk_next[c] = updated(chunk_bits(map_reg[c*WORDS+:WORDS], write_chunk), write_chunk, c, write_valid,
                                    write_chunk, write_address[CHUNK_BITS-1:0], write_bits, set_valid, set_chunk,
                                    set_bits);
    end
  end

  // sets only ever reach the sorting map
  wire [CHUNK-1:0] set_chunk_next = updated(
      chunk_bits(map_reg[WORDS+:WORDS], set_chunk), set_chunk, 1, write_valid, write_chunk,
      write_address[CHUNK_BITS-1:0], write_bits, set_valid, set_chunk, set_bits
  );

  // whole chunks are written back, so each map bit takes a chunk decode rather than a word decode
  integer k;
  integer m;
  integer h;
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      map_reg <= {(KINDS * WORDS) {1'b0}};
      summary_reg <= {(SUMMARIES * CHUNKS) {1'b0}};
    end else begin
      for (h = 0; h < CHUNKS; h = h + 1) begin
        for (k = 0; k < KINDS; k = k + 1) begin
          if (write_valid && write_chunk == h[CHUNK_INDEX_BITS-1:0]) begin
            map_reg[(k*CHUNKS+h)*CHUNK+:CHUNK] <= write_chunk_next[k];
            for (m = 0; m < MASKS; m = m + 1) begin
              summary_reg[(k*MASKS+m)*CHUNKS+h] <= |(write_chunk_next[k] & cfg_masks[m*CHUNK+:CHUNK]);
            end
          end
        end
        if (set_valid && set_chunk == h[CHUNK_INDEX_BITS-1:0]) begin
          map_reg[(CHUNKS+h)*CHUNK+:CHUNK] <= set_chunk_next;
          for (m = 0; m < MASKS; m = m + 1) begin
            summary_reg[(MASKS+m)*CHUNKS+h] <= |(set_chunk_next & cfg_masks[m*CHUNK+:CHUNK]);
          end
        end
      end
    end
  end

endmodule
