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
    input wire                              clk,
    input wire                              rst_n,
    input wire                              clear,
    input wire [ MASKS*(1<<CHUNK_BITS)-1:0] cfg_masks,
    input wire                              find_enable,
    input wire [                       1:0] find_kind,
    input wire [                       1:0] find_mask,
    input wire [             SLOT_BITS-1:0] find_slot,
    input wire [           POSITION_BITS:0] find_position,
    input wire                              found,
    input wire [         POSITION_BITS-1:0] found_position,
    input wire                              ready,
    input wire                              write_valid,
    input wire [          ADDRESS_BITS-1:0] write_address,
    input wire [                       2:0] write_bits,
    input wire                              set_valid,
    input wire [                       3:0] set_mask,
    input wire [                       2:0] set_shift,
    input wire [          ADDRESS_BITS-1:0] set_address,
    input wire [      CHUNK_INDEX_BITS-1:0] set_chunk,
    input wire                              update_lost,
    input wire                              write_issue,
    input wire [      RAM_ADDRESS_BITS-1:0] write_address_ram,
    input wire [     (1<<CHUNK_BITS)-1:0]   write_data,
    input wire [RAM_KINDS*MASKS*CHUNKS-1:0] summary_reg,
    input wire [      RAM_KINDS*CHUNKS-1:0] stored_reg,
    input wire [                 LINES-1:0] line_used_reg,
    input wire [                 LINES-1:0] line_full_reg,
    input wire [               2*LINES-1:0] line_kinds,
    input wire [CHUNK_INDEX_BITS*LINES-1:0] line_chunks,
    input wire [ (1<<CHUNK_BITS)*LINES-1:0] line_words,
    input wire [ (1<<CHUNK_BITS)*LINES-1:0] line_clears
);

  localparam CHUNK = 1 << CHUNK_BITS;
  localparam MAP_WORDS = RAM_KINDS * CHUNKS;
  localparam MAP_INDEX_BITS = $clog2(MAP_WORDS + 1);
  localparam SLOT_CHUNKS = 1 << (POSITION_BITS - CHUNK_BITS);
  localparam SUMMARY_BITS = RAM_KINDS * MASKS * CHUNKS;
  localparam TOUCHES = RAM_KINDS + 2 + LINES;

  // The map is kept word by word and updated per write and set. Every check runs in a clocked block and
  // flags its result for the assertions one clock later, because with every signal public the simulator
  // evaluates combinational blocks several times a clock. Words no line holds are compared only where an
  // edge can have changed them, and in full in the first clock after a clear and whenever stored_reg
  // changes, so the checks equal a comparison of every word in every clock.

  function automatic [MAP_INDEX_BITS-1:0] map_index;
    input [1:0] kind;
    input [CHUNK_INDEX_BITS-1:0] chunk;
    begin
      map_index = kind * CHUNKS + chunk;
    end
  endfunction

  function automatic [MASKS-1:0] work_of;
    input [CHUNK-1:0] word;
    input [MASKS*CHUNK-1:0] masks;
    integer m;
    begin
      for (m = 0; m < MASKS; m = m + 1) work_of[m] = |(word & masks[m*CHUNK+:CHUNK]);
    end
  endfunction

  reg [CHUNK-1:0] reference_mem[0:MAP_WORDS-1];
  reg [CHUNK-1:0] ram_copy[0:RAM_DEPTH-1];
  reg [SUMMARY_BITS-1:0] summary_reference_reg;
  reg [MASKS*CHUNK-1:0] masks_reg;
  reg [MAP_INDEX_BITS-1:0] touch_reg[0:TOUCHES-1];
  reg [TOUCHES-1:0] touch_valid_reg;
  reg [LINES-1:0] used_before_reg;
  reg [2*LINES-1:0] kinds_before_reg;
  reg [CHUNK_INDEX_BITS*LINES-1:0] chunks_before_reg;
  reg [RAM_KINDS*CHUNKS-1:0] stored_before_reg;
  reg fresh_reg;

  reg lost_error_reg;
  reg found_error_reg;
  reg position_error_reg;
  reg target_error_reg;
  reg shared_error_reg;
  reg line_error_reg;
  reg word_error_reg;
  reg summary_error_reg;

  // clock temporaries
  reg [CHUNK-1:0] set_bits_reference;
  reg [ADDRESS_BITS-1:0] set_target;
  reg [CHUNK_INDEX_BITS-1:0] write_chunk;
  reg [CHUNK_BITS-1:0] write_offset;
  reg set_joins_write;
  reg [CHUNK-1:0] word;
  reg [CHUNK-1:0] view;
  reg [MAP_INDEX_BITS-1:0] index;
  reg [LINES-1:0] owners;
  reg [TOUCHES-1:0] touch_active;
  reg [SUMMARY_BITS-1:0] summary_reference;
  reg [MASKS-1:0] work;
  reg [ADDRESS_BITS-1:0] find_address;
  reg [CHUNK_INDEX_BITS-1:0] find_chunk;
  reg [POSITION_BITS-CHUNK_BITS:0] find_slot_chunk;
  reg [CHUNK-1:0] hits;
  reg reference_found;
  reg [POSITION_BITS-1:0] reference_position;
  reg checking;
  reg shared;
  reg line_wrong;
  reg word_wrong;
  integer a;
  integer b;
  integer c;
  integer e;
  integer i;
  integer k;
  integer s;
  integer w;
  integer bit_index;

  always @(posedge clk) begin
    checking = rst_n && !clear;

    // set targets, from the set's own fields
    set_bits_reference = {CHUNK{1'b0}};
    target_error_reg <= 1'b0;
    for (a = 0; a < 4; a = a + 1) begin
      set_target = set_address + (a[ADDRESS_BITS-1:0] << set_shift);
      if (set_mask[a]) set_bits_reference[set_target[CHUNK_BITS-1:0]] = 1'b1;
      if (checking && set_valid && set_mask[a] &&
          (set_target >> CHUNK_BITS) != {{(ADDRESS_BITS - CHUNK_INDEX_BITS) {1'b0}}, set_chunk})
        target_error_reg <= 1'b1;
    end
    write_chunk = write_address >> CHUNK_BITS;
    write_offset = write_address[CHUNK_BITS-1:0];
    set_joins_write = write_valid && set_valid && set_chunk == write_chunk;
    lost_error_reg <= checking && update_lost;

    // lines against the map, and no two lines on one word
    shared = 1'b0;
    line_wrong = 1'b0;
    for (b = 0; b < LINES; b = b + 1) begin
      if (line_used_reg[b]) begin
        index = map_index(line_kinds[2*b+:2], line_chunks[CHUNK_INDEX_BITS*b+:CHUNK_INDEX_BITS]);
        if (index >= MAP_WORDS) begin
          line_wrong = 1'b1;
        end else begin
          view = stored_reg[index] ? ram_copy[index] : {CHUNK{1'b0}};
          if (!line_full_reg[b]) view = (view & ~line_clears[CHUNK*b+:CHUNK]) | line_words[CHUNK*b+:CHUNK];
          else view = line_words[CHUNK*b+:CHUNK];
          if (view != reference_mem[index]) line_wrong = 1'b1;
        end
        for (c = b + 1; c < LINES; c = c + 1) begin
          if (line_used_reg[c] && line_kinds[2*c+:2] == line_kinds[2*b+:2] &&
              line_chunks[CHUNK_INDEX_BITS*c+:CHUNK_INDEX_BITS] ==
              line_chunks[CHUNK_INDEX_BITS*b+:CHUNK_INDEX_BITS])
            shared = 1'b1;
        end
      end
    end
    shared_error_reg <= checking && shared;
    line_error_reg <= checking && line_wrong;

    // words no line holds, where the last edge may have changed them
    touch_active = touch_valid_reg;
    for (e = 0; e < LINES; e = e + 1) begin
      if (line_used_reg[e] && used_before_reg[e] && line_kinds[2*e+:2] == kinds_before_reg[2*e+:2] &&
          line_chunks[CHUNK_INDEX_BITS*e+:CHUNK_INDEX_BITS] ==
          chunks_before_reg[CHUNK_INDEX_BITS*e+:CHUNK_INDEX_BITS])
        touch_active[RAM_KINDS+2+e] = 1'b0;
    end
    word_wrong = 1'b0;
    if (fresh_reg || stored_reg != stored_before_reg) begin
      for (w = 0; w < MAP_WORDS; w = w + 1) begin
        for (e = 0; e < LINES; e = e + 1)
          owners[e] = line_used_reg[e] &&
              map_index(line_kinds[2*e+:2], line_chunks[CHUNK_INDEX_BITS*e+:CHUNK_INDEX_BITS]) == w;
        view = stored_reg[w] ? ram_copy[w] : {CHUNK{1'b0}};
        if (owners == {LINES{1'b0}} && view != reference_mem[w]) word_wrong = 1'b1;
      end
    end else begin
      for (w = 0; w < TOUCHES; w = w + 1) begin
        if (touch_active[w] && touch_reg[w] < MAP_WORDS) begin
          index = touch_reg[w];
          for (e = 0; e < LINES; e = e + 1)
            owners[e] = line_used_reg[e] &&
                map_index(line_kinds[2*e+:2], line_chunks[CHUNK_INDEX_BITS*e+:CHUNK_INDEX_BITS]) == index;
          view = stored_reg[index] ? ram_copy[index] : {CHUNK{1'b0}};
          if (owners == {LINES{1'b0}} && view != reference_mem[index]) word_wrong = 1'b1;
        end
      end
    end
    word_error_reg <= checking && word_wrong;

    // second level against the reference, recomputed whole when the masks changed at the last edge
    summary_reference = summary_reference_reg;
    if (cfg_masks != masks_reg || fresh_reg) begin
      for (w = 0; w < MAP_WORDS; w = w + 1) begin
        work = work_of(reference_mem[w], cfg_masks);
        for (i = 0; i < MASKS; i = i + 1) summary_reference[((w/CHUNKS)*MASKS+i)*CHUNKS+(w%CHUNKS)] = work[i];
      end
    end
    summary_error_reg <= checking && ((summary_reference & ~summary_reg) != {SUMMARY_BITS{1'b0}});

    // what the search answers from the map, from the find position to the end of the slot
    find_address = (({{ADDRESS_BITS{1'b0}}, find_slot} << POSITION_BITS) | find_position[POSITION_BITS-1:0]) &
        {ADDRESS_BITS{1'b1}};
    find_chunk = find_address >> CHUNK_BITS;
    find_slot_chunk = find_position >> CHUNK_BITS;
    reference_found = 1'b0;
    reference_position = {POSITION_BITS{1'b0}};
    if (find_enable && ready && !find_position[POSITION_BITS]) begin
      for (s = 0; s < SLOT_CHUNKS; s = s + 1) begin
        if (!reference_found && s >= find_slot_chunk) begin
          hits = reference_mem[map_index(find_kind, find_chunk + (s - find_slot_chunk))] &
              cfg_masks[find_mask*CHUNK+:CHUNK];
          if (s == find_slot_chunk) hits = hits & ({CHUNK{1'b1}} << find_position[CHUNK_BITS-1:0]);
          if (hits != {CHUNK{1'b0}}) begin
            for (bit_index = CHUNK - 1; bit_index >= 0; bit_index = bit_index - 1)
              if (hits[bit_index]) reference_position = s * CHUNK + bit_index;
            reference_found = 1'b1;
          end
        end
      end
    end
    found_error_reg <= checking && find_enable && ready && found != reference_found;
    position_error_reg <= checking && find_enable && ready && found && found_position != reference_position;

    // map updates of this edge
    if (!rst_n || clear) begin
      for (w = 0; w < MAP_WORDS; w = w + 1) reference_mem[w] <= {CHUNK{1'b0}};
      summary_reference_reg <= {SUMMARY_BITS{1'b0}};
    end else begin
      if (write_valid) begin
        for (k = 0; k < RAM_KINDS; k = k + 1) begin
          word = reference_mem[map_index(k[1:0], write_chunk)];
          word[write_offset] = write_bits[k];
          if (k == 1 && set_joins_write) word = word | set_bits_reference;
          reference_mem[map_index(k[1:0], write_chunk)] <= word;
          work = work_of(word, cfg_masks);
          for (i = 0; i < MASKS; i = i + 1) summary_reference[(k*MASKS+i)*CHUNKS+write_chunk] = work[i];
        end
      end
      if (set_valid && !set_joins_write) begin
        word = reference_mem[map_index(2'd1, set_chunk)] | set_bits_reference;
        reference_mem[map_index(2'd1, set_chunk)] <= word;
        work = work_of(word, cfg_masks);
        for (i = 0; i < MASKS; i = i + 1) summary_reference[(MASKS+i)*CHUNKS+set_chunk] = work[i];
      end
      summary_reference_reg <= summary_reference;
    end
    masks_reg <= cfg_masks;
    if (write_issue) ram_copy[write_address_ram] <= write_data;

    // words this edge may change, for the next clock
    for (e = 0; e < RAM_KINDS; e = e + 1) begin
      touch_reg[e] <= map_index(e[1:0], write_chunk);
      touch_valid_reg[e] <= write_valid;
    end
    touch_reg[RAM_KINDS] <= map_index(2'd1, set_chunk);
    touch_valid_reg[RAM_KINDS] <= set_valid;
    touch_reg[RAM_KINDS+1] <= write_address_ram;
    touch_valid_reg[RAM_KINDS+1] <= write_issue;
    for (e = 0; e < LINES; e = e + 1) begin
      touch_reg[RAM_KINDS+2+e] <= map_index(
          line_kinds[2*e+:2], line_chunks[CHUNK_INDEX_BITS*e+:CHUNK_INDEX_BITS]
      );
      touch_valid_reg[RAM_KINDS+2+e] <= line_used_reg[e];
    end
    used_before_reg <= line_used_reg;
    kinds_before_reg <= line_kinds;
    chunks_before_reg <= line_chunks;
    stored_before_reg <= stored_reg;
    fresh_reg <= !rst_n || clear;
  end

  assert property (@(posedge clk) !lost_error_reg);
  assert property (@(posedge clk) !found_error_reg);
  assert property (@(posedge clk) !position_error_reg);
  assert property (@(posedge clk) !target_error_reg);

  // every first-level word equals the map, one line at most holds it, and the second level covers its work
  assert property (@(posedge clk) !shared_error_reg);
  assert property (@(posedge clk) !line_error_reg);
  assert property (@(posedge clk) !word_error_reg);
  assert property (@(posedge clk) !summary_error_reg);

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
