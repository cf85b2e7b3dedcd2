module icu_enc_search #(
    parameter SLOTS = 1,
    parameter SLOT_BITS = 1,
    parameter POSITION_BITS = 10,
    parameter MASKS = 1,
    parameter RAM_KINDS = 3,
    parameter FLAGS = 0,
    parameter LINES = 8,
    parameter PIN_WORDS = 1,
    parameter CHUNK_BITS = (POSITION_BITS < 6) ? POSITION_BITS : 6,
    parameter CHUNK = 1 << CHUNK_BITS
) (
    input  wire                               clk,
    input  wire                               rst_n,
    input  wire                               clear,
    input  wire [            MASKS*CHUNK-1:0] cfg_masks,
    input  wire [                  CHUNK-1:0] find_bits,
    input  wire [                        1:0] find_kind,
    input  wire [                        1:0] find_mask,
    input  wire [              SLOT_BITS-1:0] find_slot,
    input  wire [            POSITION_BITS:0] find_position,
    input  wire                               find_enable,
    input  wire                               find_sort,
    output wire                               found,
    output wire [          POSITION_BITS-1:0] found_position,
    output wire                               ready,
    input  wire                               reserve_valid,
    input  wire [              SLOT_BITS-1:0] reserve_slot,
    input  wire [          POSITION_BITS-1:0] reserve_position,
    output wire                               reserve_ready,
    input  wire                               hint_valid,
    input  wire [                        1:0] hint_kind,
    input  wire [                        1:0] hint_mask,
    input  wire [              SLOT_BITS-1:0] hint_slot,
    input  wire [              PIN_WORDS-1:0] pin_valid,
    input  wire [    PIN_WORDS*SLOT_BITS-1:0] pin_slot,
    input  wire [PIN_WORDS*POSITION_BITS-1:0] pin_position,
    input  wire [              SLOT_BITS-1:0] lookup_slot,
    input  wire [          POSITION_BITS-1:0] lookup_position,
    output wire                               lookup_written,
    input  wire                               write_valid,
    input  wire [              SLOT_BITS-1:0] write_slot,
    input  wire [          POSITION_BITS-1:0] write_position,
    input  wire [                        2:0] write_bits,
    input  wire                               set_valid,
    input  wire                               set_may,
    input  wire [              SLOT_BITS-1:0] set_slot,
    input  wire [          POSITION_BITS-1:0] set_position,
    input  wire [                        3:0] set_mask,
    input  wire [                        2:0] set_shift
);

  localparam SLOT_WIDTH = (SLOTS > 1) ? SLOT_BITS : 0;
  localparam ADDRESS_BITS = POSITION_BITS + SLOT_WIDTH;
  localparam WORDS = 1 << ADDRESS_BITS;
  localparam SLOT_CHUNK_BITS = POSITION_BITS - CHUNK_BITS;
  localparam SLOT_CHUNKS = 1 << SLOT_CHUNK_BITS;
  localparam CHUNKS = SLOTS * SLOT_CHUNKS;
  localparam CHUNK_INDEX_BITS = (ADDRESS_BITS > CHUNK_BITS) ? (ADDRESS_BITS - CHUNK_BITS) : 1;
  localparam KIND_ADDRESS_BITS = (RAM_KINDS > 2) ? 2 : 1;
  localparam RAM_DEPTH = CHUNKS << KIND_ADDRESS_BITS;
  localparam RAM_ADDRESS_BITS = $clog2(RAM_DEPTH);
  localparam SUMMARIES = RAM_KINDS * MASKS;
  localparam LINE_BITS = $clog2(LINES);
  localparam FLAG_WORDS = FLAGS ? WORDS : 1;
  localparam MISSES = RAM_KINDS;
  localparam REQUESTS = 8;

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

  function automatic [CHUNK-1:0] bit_of;
    /* verilator lint_off UNUSEDSIGNAL */
    input [ADDRESS_BITS-1:0] address;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      bit_of = {{(CHUNK - 1) {1'b0}}, 1'b1} << address[CHUNK_BITS-1:0];
    end
  endfunction

  function automatic [RAM_ADDRESS_BITS-1:0] ram_address;
    input [1:0] kind;
    input [CHUNK_INDEX_BITS-1:0] chunk;
    /* verilator lint_off UNUSEDSIGNAL */
    reg [31:0] index;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      index = {30'd0, kind} * CHUNKS + {{(32 - CHUNK_INDEX_BITS) {1'b0}}, chunk};
      ram_address = index[RAM_ADDRESS_BITS-1:0];
    end
  endfunction

  // second level and first-level word state
  reg [SUMMARIES*CHUNKS-1:0] summary_reg;
  reg [RAM_KINDS*CHUNKS-1:0] stored_reg;

  reg [FLAG_WORDS-1:0] written_reg;

  // lines: first-level words held in registers
  reg [LINES-1:0] line_used_reg;
  reg [LINES-1:0] line_full_reg;
  reg [LINES-1:0] line_fill_reg;
  reg [LINES-1:0] line_dirty_reg;
  reg [1:0] line_kind_reg[0:LINES-1];
  reg [CHUNK_INDEX_BITS-1:0] line_chunk_reg[0:LINES-1];
  reg [CHUNK-1:0] line_word_reg[0:LINES-1];
  reg [CHUNK-1:0] line_clear_reg[0:LINES-1];

  wire [CHUNK-1:0] ram_read_data;

  // flat copies of the line fields, because the formal tools do not connect unpacked array ports
  /* verilator lint_off UNUSEDSIGNAL */
  wire [2*LINES-1:0] line_kinds;
  wire [CHUNK_INDEX_BITS*LINES-1:0] line_chunks;
  wire [CHUNK*LINES-1:0] line_words;
  wire [CHUNK*LINES-1:0] line_clears;
  /* verilator lint_on UNUSEDSIGNAL */

  // Per-line logic is written as generate loops. Procedural loops over a module-level integer are not
  // unrolled by the simulator when every signal is public, and ran several times a clock in the benches.
  genvar flat;
  generate
    for (flat = 0; flat < LINES; flat = flat + 1) begin : g_flat
      assign line_kinds[2*flat+:2] = line_kind_reg[flat];
      assign line_chunks[CHUNK_INDEX_BITS*flat+:CHUNK_INDEX_BITS] = line_chunk_reg[flat];
      assign line_words[CHUNK*flat+:CHUNK] = line_word_reg[flat];
      assign line_clears[CHUNK*flat+:CHUNK] = line_clear_reg[flat];
    end
  endgenerate

  // updates of this clock
  wire [ADDRESS_BITS-1:0] write_address = address_of(write_slot, write_position);
  wire [ADDRESS_BITS-1:0] set_address = address_of(set_slot, set_position);
  wire [CHUNK_INDEX_BITS-1:0] write_chunk = chunk_of(write_address);
  wire [CHUNK_INDEX_BITS-1:0] set_chunk = chunk_of(set_address);
  wire [CHUNK-1:0] write_bit = bit_of(write_address);

  // A set marks one child word, or the first words of up to four sibling blocks. They all lie in the chunk
  // of the first target, so the set is applied as one chunk of bits.
  function automatic [CHUNK-1:0] set_bits_of;
    input [ADDRESS_BITS-1:0] address;
    input [3:0] mask;
    input [2:0] shift;
    integer i;
    reg [ADDRESS_BITS-1:0] target;
    begin
      set_bits_of = {CHUNK{1'b0}};
      for (i = 0; i < 4; i = i + 1) begin
        target = address + (i[ADDRESS_BITS-1:0] << shift);
        if (mask[i] && chunk_of(target) == chunk_of(address)) set_bits_of[target[CHUNK_BITS-1:0]] = 1'b1;
      end
    end
  endfunction

  wire [CHUNK-1:0] set_bits = set_bits_of(set_address, set_mask, set_shift);

  // Bits one kind of one chunk takes this clock, with the set when set_on. Lines are chosen and kept for a set
  // that may come (set_may, known from registers) rather than for the decided set, so that the choice does not
  // wait for the decision.
  function automatic [CHUNK-1:0] sets_of;
    input [1:0] kind;
    input [CHUNK_INDEX_BITS-1:0] chunk;
    input set_on;
    begin
      sets_of = {CHUNK{1'b0}};
      if (write_valid && write_chunk == chunk && write_bits[kind]) sets_of = write_bit;
      if (set_on && kind == 2'd1 && set_chunk == chunk) sets_of = sets_of | set_bits;
    end
  endfunction

  function automatic [CHUNK-1:0] clears_of;
    input [1:0] kind;
    input [CHUNK_INDEX_BITS-1:0] chunk;
    input set_on;
    begin
      clears_of = {CHUNK{1'b0}};
      if (write_valid && write_chunk == chunk && !write_bits[kind]) clears_of = write_bit;
      if (set_on && kind == 2'd1 && set_chunk == chunk) clears_of = clears_of & ~set_bits;
    end
  endfunction

  // tag match of every line
  function automatic [LINES-1:0] lines_of;
    input [1:0] kind;
    input [CHUNK_INDEX_BITS-1:0] chunk;
    integer l;
    begin
      for (l = 0; l < LINES; l = l + 1)
      lines_of[l] = line_used_reg[l] && line_kind_reg[l] == kind && line_chunk_reg[l] == chunk;
    end
  endfunction

  function automatic [CHUNK-1:0] word_of;
    input [LINES-1:0] select;
    integer l;
    begin
      word_of = {CHUNK{1'b0}};
      for (l = 0; l < LINES; l = l + 1) if (select[l]) word_of = word_of | line_word_reg[l];
    end
  endfunction

  // search from the current position, then the next chunk of this slot with work
  wire [ADDRESS_BITS-1:0] find_address = address_of(find_slot, find_position[POSITION_BITS-1:0]);
  wire find_end = find_position[POSITION_BITS];
  wire [CHUNK_INDEX_BITS-1:0] current_chunk = chunk_of(find_address);
  wire [CHUNK_BITS-1:0] find_bit = find_position[CHUNK_BITS-1:0];
  // the mask of find_mask, registered by the caller with its phase
  wire [CHUNK-1:0] find_mask_bits = find_bits;
  wire [CHUNKS-1:0] find_summary = summary_reg[(find_kind*MASKS+{30'd0, find_mask})*CHUNKS+:CHUNKS];

  wire [SLOT_CHUNKS-1:0] slot_summary = find_summary[find_slot*SLOT_CHUNKS+:SLOT_CHUNKS];
  wire [POSITION_BITS-1:0] find_chunk_base = (find_position[POSITION_BITS-1:0] >> CHUNK_BITS) << CHUNK_BITS;
  wire [POSITION_BITS:0] find_slot_chunk = {1'b0, find_position[POSITION_BITS-1:0]} >> CHUNK_BITS;
  wire [SLOT_CHUNKS-1:0] this_chunk = {{(SLOT_CHUNKS - 1) {1'b0}}, 1'b1} << find_slot_chunk;
  wire [SLOT_CHUNKS-1:0] after_chunk = {{(SLOT_CHUNKS - 1) {1'b1}}, 1'b0} << find_slot_chunk;
  wire current_work = find_enable && !find_end && (|(slot_summary & this_chunk));
  wire [SLOT_CHUNKS-1:0] later_chunks = (!find_enable || find_end) ? {SLOT_CHUNKS{1'b0}} : (slot_summary & after_chunk);
  wire later_work = |later_chunks;

  wire [63:0] later_padded = {{(64 - SLOT_CHUNKS) {1'b0}}, later_chunks};
  wire [5:0] next_slot_chunk = first_of_64(later_padded);
  wire [POSITION_BITS-1:0] next_chunk_base = position_of(next_slot_chunk) << CHUNK_BITS;
  wire [CHUNK_INDEX_BITS-1:0] next_chunk = chunk_of(address_of(find_slot, next_chunk_base));

  wire [LINES-1:0] current_lines = lines_of(find_kind, current_chunk) & line_full_reg;
  wire [LINES-1:0] next_lines = lines_of(find_kind, next_chunk) & line_full_reg;
  wire current_held = |current_lines;
  wire next_held = |next_lines;

  wire [CHUNK-1:0] current_word = word_of(current_lines);
  wire [CHUNK-1:0] current_hits = current_work ? (current_word & find_mask_bits & ({CHUNK{1'b1}} << find_bit)) :
      {CHUNK{1'b0}};
  wire [CHUNK-1:0] next_hits = word_of(next_lines) & find_mask_bits;

  wire [63:0] current_padded = {{(64 - CHUNK) {1'b0}}, current_hits};
  wire [63:0] next_padded = {{(64 - CHUNK) {1'b0}}, next_hits};
  wire [5:0] current_first = first_of_64(current_padded);
  wire [5:0] next_first = first_of_64(next_padded);
  wire current_found = |current_hits;

  assign found = current_found || later_work;
  wire [POSITION_BITS-1:0] current_bit = position_of(current_first);
  wire [POSITION_BITS-1:0] next_bit = position_of(next_first);
  assign found_position = current_found ? (find_chunk_base | current_bit) : (next_chunk_base | next_bit);

  wire word_ready = (!current_work || current_held) && (current_found || !later_work || next_held);
  wire [CHUNK_INDEX_BITS-1:0] found_chunk = current_found ? current_chunk : next_chunk;

  // the other kinds a sorting word writes back
  function automatic [5:0] sides_of;
    input [1:0] kind;
    integer i;
    reg [1:0] first;
    reg [1:0] second;
    reg first_valid;
    reg second_valid;
    begin
      first = 2'd0;
      second = 2'd0;
      first_valid = 1'b0;
      second_valid = 1'b0;
      for (i = RAM_KINDS - 1; i >= 0; i = i - 1) begin
        if (i[1:0] != kind) begin
          second = first;
          second_valid = first_valid;
          first = i[1:0];
          first_valid = 1'b1;
        end
      end
      sides_of = {second_valid, second, first_valid, first};
    end
  endfunction

  wire [1:0] side_kind_first;
  wire [1:0] side_kind_second;
  wire side_valid_first;
  wire side_valid_second;
  assign {side_valid_second, side_kind_second, side_valid_first, side_kind_first} = sides_of(find_kind);

  // both chunks are looked up before the search knows which of them it found
  wire side_current_0 = |lines_of(side_kind_first, current_chunk);
  wire side_current_1 = |lines_of(side_kind_second, current_chunk);
  wire side_next_0 = |lines_of(side_kind_first, next_chunk);
  wire side_next_1 = |lines_of(side_kind_second, next_chunk);
  wire side_found_0 = !side_valid_first || (current_found ? side_current_0 : side_next_0);
  wire side_found_1 = !side_valid_second || (current_found ? side_current_1 : side_next_1);
  wire side_ready = !find_sort || !found || (side_found_0 && side_found_1);
  assign ready = word_ready && side_ready;

  wire [CHUNK_INDEX_BITS-1:0] reserve_chunk = chunk_of(address_of(reserve_slot, reserve_position));
  assign reserve_ready = !reserve_valid || (|lines_of(2'd1, reserve_chunk));

  // first chunk with work of the search that follows this one
  wire [CHUNKS-1:0] hint_summary = summary_reg[(hint_kind*MASKS+{30'd0, hint_mask})*CHUNKS+:CHUNKS];
  wire [SLOT_CHUNKS-1:0] hint_chunks = hint_summary[hint_slot*SLOT_CHUNKS+:SLOT_CHUNKS];
  wire [63:0] hint_padded = {{(64 - SLOT_CHUNKS) {1'b0}}, hint_chunks};
  wire [POSITION_BITS-1:0] hint_base = position_of(first_of_64(hint_padded)) << CHUNK_BITS;
  wire [CHUNK_INDEX_BITS-1:0] hint_chunk = chunk_of(address_of(hint_slot, hint_base));

  // lines the search needs, in order of urgency
  reg [REQUESTS-1:0] request_valid;
  reg [1:0] request_kind[0:REQUESTS-1];
  reg [CHUNK_INDEX_BITS-1:0] request_chunk[0:REQUESTS-1];
  reg [REQUESTS-1:0] request_full;
  always @(*) begin
    request_valid[0] = current_work;
    request_kind[0]  = find_kind;
    request_chunk[0] = current_chunk;
    request_full[0]  = 1'b1;
    request_valid[1] = find_sort && word_ready && found && side_valid_first;
    request_kind[1]  = side_kind_first;
    request_chunk[1] = found_chunk;
    request_full[1]  = 1'b0;
    request_valid[2] = find_sort && word_ready && found && side_valid_second;
    request_kind[2]  = side_kind_second;
    request_chunk[2] = found_chunk;
    request_full[2]  = 1'b0;
    request_valid[3] = later_work;
    request_kind[3]  = find_kind;
    request_chunk[3] = next_chunk;
    request_full[3]  = 1'b1;
    request_valid[4] = reserve_valid;
    request_kind[4]  = 2'd1;
    request_chunk[4] = reserve_chunk;
    request_full[4]  = 1'b0;
    request_valid[5] = find_sort && later_work && side_valid_first;
    request_kind[5]  = side_kind_first;
    request_chunk[5] = next_chunk;
    request_full[5]  = 1'b0;
    request_valid[6] = find_sort && later_work && side_valid_second;
    request_kind[6]  = side_kind_second;
    request_chunk[6] = next_chunk;
    request_full[6]  = 1'b0;
    request_valid[7] = hint_valid && (|hint_chunks);
    request_kind[7]  = hint_kind;
    request_chunk[7] = hint_chunk;
    request_full[7]  = 1'b1;
  end

  // pinned lines hold chunks that words in flight will still write
  wire [CHUNK_INDEX_BITS*PIN_WORDS-1:0] pin_chunks;
  wire [LINES-1:0] line_pinned;
  wire [LINES-1:0] line_touched;
  wire [LINES-1:0] line_touchable;
  wire [CHUNK-1:0] line_sets[0:LINES-1];
  wire [CHUNK-1:0] line_clears_now[0:LINES-1];
  genvar pin;
  genvar line;
  generate
    for (pin = 0; pin < PIN_WORDS; pin = pin + 1) begin : g_pin
      assign pin_chunks[CHUNK_INDEX_BITS*pin+:CHUNK_INDEX_BITS] = chunk_of(
          address_of(pin_slot[pin*SLOT_BITS+:SLOT_BITS], pin_position[pin*POSITION_BITS+:POSITION_BITS])
      );
    end
    for (line = 0; line < LINES; line = line + 1) begin : g_touch
      wire [PIN_WORDS-1:0] pin_match;
      for (pin = 0; pin < PIN_WORDS; pin = pin + 1) begin : g_match
        assign pin_match[pin] = pin_valid[pin] &&
            pin_chunks[CHUNK_INDEX_BITS*pin+:CHUNK_INDEX_BITS] == line_chunk_reg[line];
      end
      assign line_pinned[line] = |pin_match;
      assign line_sets[line] = sets_of(line_kind_reg[line], line_chunk_reg[line], set_valid);
      assign line_clears_now[line] = clears_of(line_kind_reg[line], line_chunk_reg[line], set_valid);
      assign line_touched[line] = line_used_reg[line] && ((line_sets[line] | line_clears_now[line]) != {CHUNK{1'b0}});
      assign line_touchable[line] = line_used_reg[line] && ((sets_of(
          line_kind_reg[line], line_chunk_reg[line], set_may
      ) | clears_of(
          line_kind_reg[line], line_chunk_reg[line], set_may
      )) != {CHUNK{1'b0}});
    end
  endgenerate

  // Lines of the requests, all of them and those more urgent than the first missing one. A request may take
  // the line of a less urgent one, so the search can never wait on lines it holds for later.
  wire [LINES-1:0] request_lines[0:REQUESTS-1];
  wire [LINES-1:0] request_fills[0:REQUESTS-1];
  wire [LINES-1:0] wanted_chain[0:REQUESTS];
  wire [LINES-1:0] needed_chain[0:REQUESTS];
  wire [LINES-1:0] fill_chain[0:REQUESTS];
  wire [REQUESTS:0] missing_chain;
  wire [REQUESTS-1:0] first_missing;
  wire [2+CHUNK_INDEX_BITS:0] missing_chain_fields[0:REQUESTS];
  assign wanted_chain[0] = {LINES{1'b0}};
  assign needed_chain[0] = {LINES{1'b0}};
  assign fill_chain[0] = {LINES{1'b0}};
  assign missing_chain[0] = 1'b0;
  assign missing_chain_fields[0] = {(3 + CHUNK_INDEX_BITS) {1'b0}};
  genvar request;
  generate
    for (request = 0; request < REQUESTS; request = request + 1) begin : g_request
      assign request_lines[request] = request_valid[request] ? lines_of(
          request_kind[request], request_chunk[request]
      ) : {LINES{1'b0}};
      assign request_fills[request] = request_full[request] ?
          (request_lines[request] & ~line_full_reg & ~line_fill_reg) : {LINES{1'b0}};
      assign wanted_chain[request+1] = wanted_chain[request] | request_lines[request];
      assign needed_chain[request+1] = needed_chain[request] |
          (missing_chain[request] ? {LINES{1'b0}} : request_lines[request]);
      assign first_missing[request] = request_valid[request] && request_lines[request] == {LINES{1'b0}} &&
          !missing_chain[request];
      assign missing_chain[request+1] = missing_chain[request] || first_missing[request];
      assign missing_chain_fields[request+1] = first_missing[request] ?
          {request_full[request], request_kind[request], request_chunk[request]} : missing_chain_fields[request];
      assign fill_chain[request+1] = (fill_chain[request] == {LINES{1'b0}}) ? request_fills[request] :
          fill_chain[request];
    end
  endgenerate

  // The requests are registered, and lines are allocated, filled and evicted from the registered copy one clock
  // later, so that the search path ends here rather than at the RAM pins and line tags. A registered request is
  // checked against the lines as they are now: a chunk found held since is not allocated again, and only a line
  // that is still partial is filled.
  reg [LINES-1:0] wanted_reg;
  reg [LINES-1:0] needed_reg;
  reg missing_valid_reg;
  reg [2+CHUNK_INDEX_BITS:0] missing_fields_reg;
  reg [LINES-1:0] fill_line_reg;
  reg [LINES-1:0] fresh_reg;
  wire [LINES-1:0] allocate_line;
  wire [LINES-1:0] taken;
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      wanted_reg <= {LINES{1'b0}};
      needed_reg <= {LINES{1'b0}};
      missing_valid_reg <= 1'b0;
      fill_line_reg <= {LINES{1'b0}};
      fresh_reg <= {LINES{1'b0}};
    end else begin
      wanted_reg <= wanted_chain[REQUESTS];
      needed_reg <= needed_chain[REQUESTS];
      missing_valid_reg <= missing_chain[REQUESTS];
      fill_line_reg <= fill_chain[REQUESTS];
      fresh_reg <= taken | allocate_line;
    end
  end

  always @(posedge clk) missing_fields_reg <= missing_chain_fields[REQUESTS];

  // lines allocated in the clock before stay until the requests have seen them
  wire [LINES-1:0] line_wanted = wanted_reg | fresh_reg;
  wire [LINES-1:0] line_needed = needed_reg | fresh_reg;
  wire missing_full;
  wire [1:0] missing_kind;
  wire [CHUNK_INDEX_BITS-1:0] missing_chunk;
  assign {missing_full, missing_kind, missing_chunk} = missing_fields_reg;
  wire request_missing = missing_valid_reg && !(|lines_of(missing_kind, missing_chunk));
  wire [LINES-1:0] fill_line = fill_line_reg & line_used_reg & ~line_full_reg & ~line_fill_reg;
  wire request_fill = (fill_line != {LINES{1'b0}});

  // A line leaves only when nothing in flight or in the search still needs it, never in a clock in which it
  // takes an update, and only once written back, so that the write port is driven from line registers alone.
  wire [LINES-1:0] line_free = ~line_used_reg;
  wire [LINES-1:0] line_spare = line_used_reg & ~line_fill_reg & ~fill_line & ~line_pinned & ~line_touchable;
  wire [LINES-1:0] line_clean = line_spare & ~line_wanted & ~line_dirty_reg;
  wire [LINES-1:0] line_victim = line_spare & ~line_needed & ~line_dirty_reg;

  function automatic [LINES-1:0] lowest;
    input [LINES-1:0] value;
    begin
      lowest = value & (~value + 1'b1);
    end
  endfunction

  function automatic [LINE_BITS-1:0] index_of;
    input [LINES-1:0] one_hot;
    integer i;
    begin
      index_of = {LINE_BITS{1'b0}};
      for (i = 0; i < LINES; i = i + 1) if (one_hot[i]) index_of = index_of | i[LINE_BITS-1:0];
    end
  endfunction

  // updates that find no line take an empty or clean line
  wire [CHUNK_INDEX_BITS-1:0] update_chunk = write_valid ? write_chunk : set_chunk;
  wire [MISSES-1:0] miss_valid;
  wire [MISSES-1:0] miss_may;
  wire [LINES*MISSES-1:0] miss_picks;
  wire [LINES*MISSES-1:0] miss_lines;
  wire [LINES-1:0] taken_chain[0:MISSES];
  wire [MISSES-1:0] miss_lost;
  wire [MISSES-1:0] miss_collides;
  assign taken_chain[0] = {LINES{1'b0}};
  genvar miss;
  generate
    for (miss = 0; miss < MISSES; miss = miss + 1) begin : g_miss
      localparam [1:0] KIND = miss;
      wire [LINES-1:0] free_pick = lowest(line_free & ~taken_chain[miss]);
      wire [LINES-1:0] clean_pick = lowest(line_clean & ~taken_chain[miss]);
      wire unheld = !(|lines_of(KIND, update_chunk));
      assign miss_valid[miss] = ((sets_of(
          KIND, update_chunk, set_valid
      ) | clears_of(
          KIND, update_chunk, set_valid
      )) != {CHUNK{1'b0}}) && unheld;
      assign miss_may[miss] = ((sets_of(
          KIND, update_chunk, set_may
      ) | clears_of(
          KIND, update_chunk, set_may
      )) != {CHUNK{1'b0}}) && unheld;
      assign miss_picks[miss*LINES+:LINES] = !miss_may[miss] ? {LINES{1'b0}} :
          ((free_pick != {LINES{1'b0}}) ? free_pick : clean_pick);
      assign miss_lines[miss*LINES+:LINES] = miss_valid[miss] ? miss_picks[miss*LINES+:LINES] : {LINES{1'b0}};
      assign taken_chain[miss+1] = taken_chain[miss] | miss_picks[miss*LINES+:LINES];
      assign miss_lost[miss] = miss_valid[miss] && miss_lines[miss*LINES+:LINES] == {LINES{1'b0}};
      assign miss_collides[miss] = miss_may[miss] && missing_kind == KIND && missing_chunk == update_chunk;
    end
  endgenerate
  wire [LINES-1:0] miss_reserved = taken_chain[MISSES];
  function automatic [LINES-1:0] any_line;
    input [LINES*MISSES-1:0] picks;
    integer i;
    begin
      any_line = {LINES{1'b0}};
      for (i = 0; i < MISSES; i = i + 1) any_line = any_line | picks[i*LINES+:LINES];
    end
  endfunction

  wire [LINES-1:0] miss_taken = any_line(miss_lines);

  // a set to a chunk other than the written one needs a line of its own
  wire set_unheld = write_valid && set_chunk != write_chunk && !(|lines_of(2'd1, set_chunk));
  wire set_miss = set_valid && set_unheld;
  wire set_miss_may = set_may && set_unheld;
  wire [LINES-1:0] set_line_pick = lowest((line_free | line_clean) & ~miss_reserved);
  wire [LINES-1:0] set_line = set_miss ? set_line_pick : {LINES{1'b0}};

  // an update that found no line to take it, which the checker flags
  /* verilator lint_off UNUSEDSIGNAL */
  wire update_lost = (set_miss && (set_line_pick == {LINES{1'b0}})) || (|miss_lost);
  /* verilator lint_on UNUSEDSIGNAL */

  wire missing_stored = stored_reg[missing_kind*CHUNKS+{{(32-CHUNK_INDEX_BITS) {1'b0}}, missing_chunk}];

  // a line an update takes in this clock is not allocated twice
  wire missing_collides = (set_miss_may && missing_kind == 2'd1 && missing_chunk == set_chunk) || (|miss_collides);
  assign taken = miss_taken | set_line;
  wire [LINES-1:0] reserved = miss_reserved | (set_miss_may ? set_line_pick : {LINES{1'b0}});
  wire [LINES-1:0] allocate_free = lowest(
      line_free & ~reserved
  ) | ((line_free & ~reserved) == {LINES{1'b0}} ? lowest(
      line_victim & ~reserved
  ) : {LINES{1'b0}});
  assign allocate_line = (!request_missing || missing_collides) ? {LINES{1'b0}} : allocate_free;

  // port use: one fill read and one write back per clock
  wire [LINES-1:0] part_lines = line_used_reg & ~line_full_reg & ~line_fill_reg & line_dirty_reg;
  // a line the search needs whole is read in the clock it is allocated
  wire allocate_read = !request_fill && missing_full && missing_stored && (allocate_line != {LINES{1'b0}});
  wire [LINES-1:0] read_line = request_fill ? fill_line : (allocate_read ? {LINES{1'b0}} : lowest(part_lines));
  wire read_issue = (read_line != {LINES{1'b0}}) || allocate_read;
  // A line that takes an update in the clock of its write-back stays dirty, so the write-back does not wait
  // for the update.
  wire [LINES-1:0] write_line = lowest(line_used_reg & line_full_reg & line_dirty_reg & ~line_pinned);
  wire write_issue = (write_line != {LINES{1'b0}});
  wire [LINE_BITS-1:0] read_index = index_of(read_line);
  wire [LINE_BITS-1:0] write_index = index_of(write_line);
  wire [RAM_ADDRESS_BITS-1:0] read_address = allocate_read ? ram_address(
      missing_kind, missing_chunk
  ) : ram_address(
      line_kind_reg[read_index], line_chunk_reg[read_index]
  );
  wire [RAM_ADDRESS_BITS-1:0] write_address_ram = ram_address(line_kind_reg[write_index], line_chunk_reg[write_index]);
  wire [CHUNK-1:0] write_data = line_word_reg[write_index];

  icu_ram_1r1w #(
      .DEPTH(RAM_DEPTH),
      .WIDTH(CHUNK)
  ) u_summary_ram (
      .clk(clk),
      .re(read_issue),
      .raddr(read_address),
      .rdata(ram_read_data),
      .we(write_issue),
      .waddr(write_address_ram),
      .wdata(write_data)
  );

  // line update
  function automatic [2:0] miss_of;
    input [LINES*MISSES-1:0] picks;
    input integer line_index;
    integer i;
    begin
      miss_of = 3'd0;
      for (i = 0; i < MISSES; i = i + 1) if (picks[i*LINES+line_index]) miss_of = {1'b1, i[1:0]};
    end
  endfunction

  wire [CHUNK-1:0] line_next[0:LINES-1];
  wire [CHUNK-1:0] clear_next[0:LINES-1];
  wire [LINES-1:0] full_next;
  wire [LINES-1:0] used_next;
  wire [1:0] kind_next[0:LINES-1];
  wire [CHUNK_INDEX_BITS-1:0] chunk_next[0:LINES-1];
  generate
    for (line = 0; line < LINES; line = line + 1) begin : g_line
      wire [2:0] miss_hit = miss_of(miss_lines, line);
      reg [CHUNK-1:0] change_set;
      reg [CHUNK-1:0] change_clear;
      reg [CHUNK-1:0] base;
      reg [CHUNK-1:0] clear_bits;
      reg used;
      reg full;
      reg [1:0] kind;
      reg [CHUNK_INDEX_BITS-1:0] chunk;
      always @(*) begin
        used = line_used_reg[line];
        full = line_full_reg[line] || line_fill_reg[line];
        kind = line_kind_reg[line];
        chunk = line_chunk_reg[line];
        base = line_fill_reg[line] ? ((ram_read_data & ~line_clear_reg[line]) | line_word_reg[line]) :
            line_word_reg[line];
        clear_bits = line_clear_reg[line];
        change_set = line_sets[line];
        change_clear = line_clears_now[line];
        if (miss_hit[2]) begin
          used = 1'b1;
          kind = miss_hit[1:0];
          chunk = update_chunk;
          full = !stored_reg[{30'd0, miss_hit[1:0]}*CHUNKS+{{(32-CHUNK_INDEX_BITS) {1'b0}}, update_chunk}];
          base = {CHUNK{1'b0}};
          clear_bits = {CHUNK{1'b0}};
          change_set = sets_of(miss_hit[1:0], update_chunk, set_valid);
          change_clear = clears_of(miss_hit[1:0], update_chunk, set_valid);
        end
        if (set_line[line]) begin
          used = 1'b1;
          kind = 2'd1;
          chunk = set_chunk;
          full = !stored_reg[CHUNKS+{{(32-CHUNK_INDEX_BITS) {1'b0}}, set_chunk}];
          base = {CHUNK{1'b0}};
          clear_bits = {CHUNK{1'b0}};
          change_set = set_bits;
          change_clear = {CHUNK{1'b0}};
        end
        if (allocate_line[line]) begin
          used = 1'b1;
          kind = missing_kind;
          chunk = missing_chunk;
          full = !missing_stored;
          base = {CHUNK{1'b0}};
          clear_bits = {CHUNK{1'b0}};
          change_set = {CHUNK{1'b0}};
          change_clear = {CHUNK{1'b0}};
        end
      end
      assign used_next[line]  = used;
      assign full_next[line]  = full;
      assign kind_next[line]  = kind;
      assign chunk_next[line] = chunk;
      assign line_next[line]  = (base & ~change_clear) | change_set;
      assign clear_next[line] = full ? clear_bits : ((clear_bits & ~change_set) | change_clear);
    end
  endgenerate

  integer i;
  integer g;
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      line_used_reg  <= {LINES{1'b0}};
      line_full_reg  <= {LINES{1'b0}};
      line_fill_reg  <= {LINES{1'b0}};
      line_dirty_reg <= {LINES{1'b0}};
    end else begin
      for (i = 0; i < LINES; i = i + 1) begin
        line_used_reg[i] <= used_next[i];
        line_full_reg[i] <= full_next[i];
        line_fill_reg[i] <= read_line[i] || (allocate_read && allocate_line[i]);
        if (allocate_line[i] || miss_taken[i] || set_line[i]) line_dirty_reg[i] <= miss_taken[i] || set_line[i];
        else if (line_touched[i]) line_dirty_reg[i] <= 1'b1;
        else if (write_line[i]) line_dirty_reg[i] <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    for (g = 0; g < LINES; g = g + 1) begin
      line_kind_reg[g]  <= kind_next[g];
      line_chunk_reg[g] <= chunk_next[g];
      line_word_reg[g]  <= line_next[g];
      line_clear_reg[g] <= clear_next[g];
    end
  end

  // second level: exact from every full line, and sets ORed in for words still in RAM
  wire [MASKS-1:0] line_work[0:LINES-1];
  genvar mask;
  generate
    for (line = 0; line < LINES; line = line + 1) begin : g_work
      for (mask = 0; mask < MASKS; mask = mask + 1) begin : g_mask
        assign line_work[line][mask] = |(line_next[line] & cfg_masks[mask*CHUNK+:CHUNK]);
      end
    end
  endgenerate

  // A summary bit takes the work of the line that holds its chunk. A chunk is held by one line at most, so the
  // lines are ORed rather than chained.
  wire [SUMMARIES*CHUNKS-1:0] summary_hit;
  wire [SUMMARIES*CHUNKS-1:0] summary_work;
  genvar summary_index;
  generate
    for (summary_index = 0; summary_index < SUMMARIES * CHUNKS; summary_index = summary_index + 1) begin : g_summary
      localparam integer KIND_INDEX = summary_index / (MASKS * CHUNKS);
      localparam integer MASK_INDEX = (summary_index / CHUNKS) % MASKS;
      localparam integer CHUNK_INDEX = summary_index % CHUNKS;
      wire [LINES-1:0] hit;
      wire [LINES-1:0] work;
      for (line = 0; line < LINES; line = line + 1) begin : g_hit
        assign hit[line] = used_next[line] && kind_next[line] == KIND_INDEX[1:0] &&
            chunk_next[line] == CHUNK_INDEX[CHUNK_INDEX_BITS-1:0] &&
            (full_next[line] || line_work[line][MASK_INDEX]);
        assign work[line] = hit[line] && line_work[line][MASK_INDEX];
      end
      assign summary_hit[summary_index]  = |hit;
      assign summary_work[summary_index] = |work;
    end
  endgenerate

  integer h;
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      summary_reg <= {(SUMMARIES * CHUNKS) {1'b0}};
      stored_reg  <= {(RAM_KINDS * CHUNKS) {1'b0}};
    end else begin
      summary_reg <= (summary_reg & ~summary_hit) | summary_work;
      for (h = 0; h < LINES; h = h + 1) begin
        if (write_line[h] && line_kind_reg[h] < RAM_KINDS)
          stored_reg[{30'd0, line_kind_reg[h]}*CHUNKS+{{(32-CHUNK_INDEX_BITS) {1'b0}}, line_chunk_reg[h]}] <= 1'b1;
      end
    end
  end

  // written flags of the state table
  generate
    if (FLAGS) begin : g_flags
      wire [ADDRESS_BITS-1:0] lookup_address = address_of(lookup_slot, lookup_position);
      always @(posedge clk) begin
        if (!rst_n || clear) written_reg <= {FLAG_WORDS{1'b0}};
        else if (write_valid && write_bits[2]) written_reg[write_address] <= 1'b1;
      end
      assign lookup_written = written_reg[lookup_address];
    end else begin : g_no_flags
      always @(posedge clk) written_reg <= {FLAG_WORDS{1'b0}};
      assign lookup_written = 1'b0;
      /* verilator lint_off UNUSEDSIGNAL */
      wire unused_flags = |{written_reg, lookup_slot, lookup_position};
      /* verilator lint_on UNUSEDSIGNAL */
    end
  endgenerate

endmodule
