module icu_enc_search #(
    parameter SUBS = 1,
    parameter SLOT_BITS = 1,
    parameter POSITION_BITS = 10,
    parameter QUEUE = 6,
    parameter CHUNK_BITS = (POSITION_BITS < 6) ? POSITION_BITS : 6,
    parameter CHUNK = 1 << CHUNK_BITS
) (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire                     clear,
    input  wire                     discard,
    input  wire                     enable,
    input  wire [      3*CHUNK-1:0] level_masks,
    input  wire [              2:0] levels,
    input  wire                     sort,
    input  wire [              2:0] phase,
    input  wire [    SLOT_BITS-1:0] slot,
    input  wire                     part,
    input  wire [  POSITION_BITS:0] position,
    input  wire                     advance,
    output wire                     found,
    output wire [POSITION_BITS-1:0] found_position,
    output wire                     settling,
    input  wire                     split_pending,
    input  wire [POSITION_BITS-1:0] split_child,
    input  wire                     front_pending,
    input  wire [POSITION_BITS-1:0] front_child,
    input  wire [              2:0] word_shift,
    output wire [    SLOT_BITS-1:0] fetch_slot,
    output wire                     fetch_part,
    input  wire [              7:0] fetch_old_writes,
    input  wire [    SLOT_BITS-1:0] lookup_slot,
    input  wire [POSITION_BITS-1:0] lookup_position,
    output wire                     lookup_written,
    input  wire                     wb_group_write,
    input  wire                     wb_state_write,
    input  wire [    SLOT_BITS-1:0] wb_slot,
    input  wire [POSITION_BITS-1:0] wb_position,
    input  wire [              2:0] wb_bits,
    input  wire                     wb_part,
    input  wire [              2:0] wb_phase,
    input  wire                     wb_set_valid,
    input  wire [POSITION_BITS-1:0] wb_set_position,
    input  wire [              3:0] wb_set_mask,
    input  wire [              2:0] wb_set_shift,
    input  wire [              1:0] wb_set_level,
    input  wire                     set_valid,
    input  wire [    SLOT_BITS-1:0] set_slot,
    input  wire [POSITION_BITS-1:0] set_position,
    input  wire [              3:0] set_mask,
    input  wire [              2:0] set_shift,
    input  wire [              1:0] set_level,
    input  wire                     held_set_valid,
    input  wire [    SLOT_BITS-1:0] held_set_slot,
    input  wire [POSITION_BITS-1:0] held_set_position,
    input  wire [              3:0] held_set_mask,
    input  wire [              1:0] held_set_level,
    output wire                     busy
);

  localparam [2:0] PH_ROOT = 3'd0;
  localparam [2:0] PH_GROUP = 3'd1;
  localparam [2:0] PH_LEVEL1 = 3'd2;

  localparam SLOT_WIDTH = (SUBS > 1) ? SLOT_BITS : 0;
  localparam TABLE_BITS = POSITION_BITS + SLOT_WIDTH;
  localparam WORDS = 1 << TABLE_BITS;
  localparam SLOT_CHUNK_BITS = POSITION_BITS - CHUNK_BITS;
  localparam SLOT_CHUNKS = 1 << SLOT_CHUNK_BITS;
  localparam INDEX_BITS = (SLOT_CHUNK_BITS > 0) ? SLOT_CHUNK_BITS : 1;
  localparam CHUNKS = SUBS * SLOT_CHUNKS;
  localparam ADDRESS_BITS = (CHUNKS > 1) ? $clog2(CHUNKS) : 1;
  localparam RAM_DEPTH = (CHUNKS > 1) ? CHUNKS : 2;
  localparam COUNT_BITS = $clog2(QUEUE + 1);

  // fields of a map word: root refinement, root sorting and group sorting in a group word, refinement and
  // sorting in a state word
  localparam [1:0] KIND_FIRST = 2'd0;
  localparam [1:0] KIND_SECOND = 2'd1;
  localparam [1:0] KIND_THIRD = 2'd2;

  `include "icu_first_set.vh"

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic [ADDRESS_BITS-1:0] chunk_address;
    input [SLOT_BITS-1:0] slot_in;
    input [POSITION_BITS-1:0] position_in;
    reg [SLOT_BITS+POSITION_BITS-1:0] joined;
    begin
      joined = {slot_in, position_in};
      if (SUBS == 1) joined = {{SLOT_BITS{1'b0}}, position_in};
      joined = joined >> CHUNK_BITS;
      chunk_address = joined[ADDRESS_BITS-1:0];
    end
  endfunction

  function automatic [INDEX_BITS-1:0] chunk_index;
    input [POSITION_BITS-1:0] position_in;
    reg [POSITION_BITS+INDEX_BITS-1:0] wide;
    begin
      wide = {{INDEX_BITS{1'b0}}, position_in} >> CHUNK_BITS;
      chunk_index = wide[INDEX_BITS-1:0];
    end
  endfunction

  function automatic [POSITION_BITS-1:0] chunk_base;
    input [INDEX_BITS-1:0] index;
    reg [POSITION_BITS+INDEX_BITS-1:0] wide;
    begin
      wide = {{POSITION_BITS{1'b0}}, index} << CHUNK_BITS;
      chunk_base = wide[POSITION_BITS-1:0];
    end
  endfunction

  function automatic [TABLE_BITS-1:0] word_address;
    input [SLOT_BITS-1:0] slot_in;
    input [POSITION_BITS-1:0] position_in;
    reg [SLOT_BITS+POSITION_BITS-1:0] joined;
    begin
      joined = {slot_in, position_in};
      word_address = joined[TABLE_BITS-1:0];
    end
  endfunction

  // the targets of a set all lie in the chunk of the first
  function automatic [CHUNK-1:0] set_bits_of;
    input [POSITION_BITS-1:0] position_in;
    input [3:0] mask_in;
    input [2:0] shift_in;
    integer t;
    reg [POSITION_BITS-1:0] target;
    begin
      set_bits_of = {CHUNK{1'b0}};
      for (t = 0; t < 4; t = t + 1) begin
        target = position_in + ({{(POSITION_BITS - 2) {1'b0}}, t[1:0]} << shift_in);
        if (mask_in[t]) set_bits_of[target[CHUNK_BITS-1:0]] = 1'b1;
      end
    end
  endfunction

  function automatic [CHUNK_BITS-1:0] first_bit;
    input [CHUNK-1:0] value;
    reg [5:0] index;
    begin
      index = first_of_64({{(64 - CHUNK) {1'b0}}, value});
      first_bit = index[CHUNK_BITS-1:0];
    end
  endfunction

  function automatic [INDEX_BITS-1:0] first_chunk;
    input [SLOT_CHUNKS-1:0] value;
    reg [5:0] index;
    begin
      index = first_of_64({{(64 - SLOT_CHUNKS) {1'b0}}, value});
      first_chunk = index[INDEX_BITS-1:0];
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // written flag of every state word, read at random by each table read

  reg [WORDS-1:0] written_reg;

  always @(posedge clk) begin
    if (!rst_n || clear) written_reg <= {WORDS{1'b0}};
    else if (wb_state_write) written_reg[word_address(wb_slot, wb_position)] <= 1'b1;
  end

  assign lookup_written = written_reg[word_address(lookup_slot, lookup_position)];

  // first level in RAM, one word per chunk, with a fetch copy for the search and a merge copy for the updates

  wire fetch_read_group;
  wire fetch_read_state;
  wire [ADDRESS_BITS-1:0] fetch_read_address;
  wire [3*CHUNK-1:0] group_fetch_word;
  wire [2*CHUNK-1:0] state_fetch_word;
  wire [3*CHUNK-1:0] group_merge_word;
  wire [2*CHUNK-1:0] state_merge_word;

  // update stage: the write-back stage reads the merge copy, the next clock merges and writes both copies
  wire [ADDRESS_BITS-1:0] group_update_address = chunk_address(wb_slot, wb_position);
  wire state_update = wb_state_write || wb_set_valid;
  wire [ADDRESS_BITS-1:0] state_update_address = wb_state_write ? chunk_address(
      wb_slot, wb_position
  ) : chunk_address(
      wb_slot, wb_set_position
  );

  reg group_merge_valid_reg;
  reg [ADDRESS_BITS-1:0] group_merge_address_reg;
  reg [CHUNK_BITS-1:0] group_merge_bit_reg;
  reg [2:0] group_merge_bits_reg;
  reg state_merge_valid_reg;
  reg [ADDRESS_BITS-1:0] state_merge_address_reg;
  reg state_merge_write_reg;
  reg [CHUNK_BITS-1:0] state_merge_bit_reg;
  reg [1:0] state_merge_bits_reg;
  reg [CHUNK-1:0] state_merge_sets_reg;
  reg [SLOT_BITS-1:0] merge_slot_reg;
  reg merge_part_reg;
  reg [2:0] merge_phase_reg;

  // the last write of each copy pair, for the read issued in the same clock
  reg group_last_valid_reg;
  reg [ADDRESS_BITS-1:0] group_last_address_reg;
  reg [3*CHUNK-1:0] group_last_word_reg;
  reg state_last_valid_reg;
  reg [ADDRESS_BITS-1:0] state_last_address_reg;
  reg [2*CHUNK-1:0] state_last_word_reg;

  reg [CHUNKS-1:0] group_stored_reg;
  reg [CHUNKS-1:0] state_stored_reg;

  always @(posedge clk) begin
    if (!rst_n || discard) begin
      group_merge_valid_reg <= 1'b0;
      state_merge_valid_reg <= 1'b0;
      group_last_valid_reg  <= 1'b0;
      state_last_valid_reg  <= 1'b0;
    end else begin
      group_merge_valid_reg <= wb_group_write;
      state_merge_valid_reg <= state_update;
      group_last_valid_reg  <= group_merge_valid_reg;
      state_last_valid_reg  <= state_merge_valid_reg;
    end
  end

  always @(posedge clk) begin
    group_merge_address_reg <= group_update_address;
    group_merge_bit_reg <= wb_position[CHUNK_BITS-1:0];
    group_merge_bits_reg <= wb_bits;
    state_merge_address_reg <= state_update_address;
    state_merge_write_reg <= wb_state_write;
    state_merge_bit_reg <= wb_position[CHUNK_BITS-1:0];
    state_merge_bits_reg <= wb_bits[1:0];
    state_merge_sets_reg <= wb_set_valid ? set_bits_of(
        wb_set_position, wb_set_mask, wb_set_shift
    ) : {CHUNK{1'b0}};
    merge_slot_reg <= wb_slot;
    merge_part_reg <= wb_part;
    merge_phase_reg <= wb_phase;
  end

  // A word not yet written in the segment reads as empty, whatever the RAM holds.
  wire [3*CHUNK-1:0] group_base = !group_stored_reg[group_merge_address_reg] ? {3 * CHUNK{1'b0}} :
      (group_last_valid_reg && group_last_address_reg == group_merge_address_reg) ? group_last_word_reg :
      group_merge_word;
  wire [2*CHUNK-1:0] state_base = !state_stored_reg[state_merge_address_reg] ? {2 * CHUNK{1'b0}} :
      (state_last_valid_reg && state_last_address_reg == state_merge_address_reg) ? state_last_word_reg :
      state_merge_word;

  reg [3*CHUNK-1:0] group_merged;
  reg [2*CHUNK-1:0] state_merged;
  reg [CHUNK-1:0] merge_kind;
  reg [CHUNK-1:0] merge_refine;
  reg [CHUNK-1:0] merge_sort;
  integer k;
  always @(*) begin
    for (k = 0; k < 3; k = k + 1) begin
      merge_kind = group_base[k*CHUNK+:CHUNK];
      merge_kind[group_merge_bit_reg] = group_merge_bits_reg[k];
      group_merged[k*CHUNK+:CHUNK] = merge_kind;
    end
    merge_refine = state_base[CHUNK-1:0];
    merge_sort   = state_base[2*CHUNK-1:CHUNK];
    if (state_merge_write_reg) begin
      merge_refine[state_merge_bit_reg] = state_merge_bits_reg[0];
      merge_sort[state_merge_bit_reg]   = state_merge_bits_reg[1];
    end
    state_merged = {merge_sort | state_merge_sets_reg, merge_refine};
  end

  always @(posedge clk) begin
    group_last_address_reg <= group_merge_address_reg;
    group_last_word_reg <= group_merged;
    state_last_address_reg <= state_merge_address_reg;
    state_last_word_reg <= state_merged;
  end

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      group_stored_reg <= {CHUNKS{1'b0}};
      state_stored_reg <= {CHUNKS{1'b0}};
    end else begin
      if (group_merge_valid_reg) group_stored_reg[group_merge_address_reg] <= 1'b1;
      if (state_merge_valid_reg) state_stored_reg[state_merge_address_reg] <= 1'b1;
    end
  end

  icu_ram_1r1w #(
      .DEPTH(RAM_DEPTH),
      .WIDTH(3 * CHUNK)
  ) u_group_fetch_ram (
      .clk  (clk),
      .re   (fetch_read_group),
      .raddr(fetch_read_address),
      .rdata(group_fetch_word),
      .we   (group_merge_valid_reg),
      .waddr(group_merge_address_reg),
      .wdata(group_merged)
  );

  icu_ram_1r1w #(
      .DEPTH(RAM_DEPTH),
      .WIDTH(3 * CHUNK)
  ) u_group_merge_ram (
      .clk  (clk),
      .re   (wb_group_write),
      .raddr(group_update_address),
      .rdata(group_merge_word),
      .we   (group_merge_valid_reg),
      .waddr(group_merge_address_reg),
      .wdata(group_merged)
  );

  icu_ram_1r1w #(
      .DEPTH(RAM_DEPTH),
      .WIDTH(2 * CHUNK)
  ) u_state_fetch_ram (
      .clk  (clk),
      .re   (fetch_read_state),
      .raddr(fetch_read_address),
      .rdata(state_fetch_word),
      .we   (state_merge_valid_reg),
      .waddr(state_merge_address_reg),
      .wdata(state_merged)
  );

  icu_ram_1r1w #(
      .DEPTH(RAM_DEPTH),
      .WIDTH(2 * CHUNK)
  ) u_state_merge_ram (
      .clk  (clk),
      .re   (state_update),
      .raddr(state_update_address),
      .rdata(state_merge_word),
      .we   (state_merge_valid_reg),
      .waddr(state_merge_address_reg),
      .wdata(state_merged)
  );

  // second level: one bit per chunk, kind and entry group

  reg [3*CHUNKS-1:0] group_summary_reg;
  reg [3*CHUNKS-1:0] refine_summary_reg;
  reg [3*CHUNKS-1:0] sort_summary_reg;

  // sets decided but not yet merged, which a rewrite of their chunk must keep
  wire [ADDRESS_BITS-1:0] set_address = chunk_address(set_slot, set_position);
  wire [ADDRESS_BITS-1:0] held_set_address = chunk_address(held_set_slot, held_set_position);
  wire [ADDRESS_BITS-1:0] wb_set_address = chunk_address(wb_slot, wb_set_position);
  wire [CHUNK-1:0] set_bits = set_bits_of(
      set_position, set_mask, set_shift
  ) & level_masks[set_level*CHUNK+:CHUNK];
  wire [CHUNK-1:0] held_set_bits = set_bits_of(
      held_set_position, held_set_mask, 3'd0
  ) & level_masks[held_set_level*CHUNK+:CHUNK];
  wire [CHUNK-1:0] wb_set_bits = set_bits_of(
      wb_set_position, wb_set_mask, wb_set_shift
  ) & level_masks[wb_set_level*CHUNK+:CHUNK];

  reg [2:0] kept_sort;
  integer m;
  always @(*) begin
    for (m = 0; m < 3; m = m + 1) begin
      kept_sort[m] = (held_set_valid && held_set_level == m[1:0] && held_set_address == state_merge_address_reg) ||
          (wb_set_valid && wb_set_level == m[1:0] && wb_set_address == state_merge_address_reg);
    end
  end

  integer c, kc, mc;
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      group_summary_reg  <= {3 * CHUNKS{1'b0}};
      refine_summary_reg <= {3 * CHUNKS{1'b0}};
      sort_summary_reg   <= {3 * CHUNKS{1'b0}};
    end else begin
      for (c = 0; c < CHUNKS; c = c + 1) begin
        if (group_merge_valid_reg && group_merge_address_reg == c[ADDRESS_BITS-1:0]) begin
          for (kc = 0; kc < 3; kc = kc + 1)
          group_summary_reg[kc*CHUNKS+c] <= |group_merged[kc*CHUNK+:CHUNK];
        end
        for (mc = 0; mc < 3; mc = mc + 1) begin
          if (state_merge_valid_reg && state_merge_address_reg == c[ADDRESS_BITS-1:0]) begin
            refine_summary_reg[mc*CHUNKS+c] <= |(state_merged[CHUNK-1:0] & level_masks[mc*CHUNK+:CHUNK]);
            sort_summary_reg[mc*CHUNKS+c] <= |(state_merged[2*CHUNK-1:CHUNK] & level_masks[mc*CHUNK+:CHUNK]) ||
                kept_sort[mc] || (set_valid && set_level == mc[1:0] && set_address == c[ADDRESS_BITS-1:0]);
          end else if (set_valid && set_level == mc[1:0] && set_address == c[ADDRESS_BITS-1:0]) begin
            sort_summary_reg[mc*CHUNKS+c] <= 1'b1;
          end
        end
      end
    end
  end

  // fetch: walks the sweeps of the control one ahead, and reads the chunks with work into the queue

  reg fetch_sort_reg;
  reg [2:0] fetch_phase_reg;
  reg [SLOT_BITS-1:0] fetch_slot_reg;
  reg fetch_part_reg;
  reg fetch_ahead_reg;
  reg [INDEX_BITS:0] fetch_index_reg;

  wire fetch_group = (fetch_phase_reg <= PH_GROUP);
  wire fetch_sorting = fetch_sort_reg && !fetch_group;
  wire [1:0] fetch_level = fetch_phase_reg[1:0] - 2'd2;
  wire [1:0] fetch_kind = fetch_group ? (!fetch_sort_reg ? KIND_FIRST :
      (fetch_phase_reg == PH_ROOT) ? KIND_SECOND : KIND_THIRD) : (fetch_sort_reg ? KIND_SECOND : KIND_FIRST);
  wire position_end = position[POSITION_BITS];
  wire [SLOT_BITS-1:0] fetch_slot_used = (SUBS > 1) ? fetch_slot_reg : {SLOT_BITS{1'b0}};

  wire [CHUNKS-1:0] fetch_summary_all = fetch_group ? group_summary_reg[fetch_kind*CHUNKS+:CHUNKS] :
      fetch_sort_reg ? sort_summary_reg[fetch_level*CHUNKS+:CHUNKS] : refine_summary_reg[fetch_level*CHUNKS+:CHUNKS];
  wire [SLOT_CHUNKS-1:0] fetch_summary = fetch_summary_all[fetch_slot_used*SLOT_CHUNKS+:SLOT_CHUNKS];
  wire fetch_end = fetch_index_reg[INDEX_BITS] || (SLOT_CHUNK_BITS == 0 && fetch_index_reg[0]);
  wire [SLOT_CHUNKS-1:0] fetch_from = fetch_end ? {SLOT_CHUNKS{1'b0}} :
      ({SLOT_CHUNKS{1'b1}} << fetch_index_reg[INDEX_BITS-1:0]);
  wire [SLOT_CHUNKS-1:0] fetch_avail = fetch_summary & fetch_from;
  wire fetch_have = |fetch_avail;
  wire [INDEX_BITS-1:0] fetch_next = first_chunk(fetch_avail);

  // old writes that the fetched words must see, as the search holds for them
  wire [7:0] wb_old = ((wb_group_write || state_update) && wb_part != fetch_part_reg && wb_slot == fetch_slot_reg) ?
      (8'd1 << wb_phase) : 8'd0;
  wire [7:0] merge_old = ((group_merge_valid_reg || state_merge_valid_reg) && merge_part_reg != fetch_part_reg &&
      merge_slot_reg == fetch_slot_reg) ? (8'd1 << merge_phase_reg) : 8'd0;
  wire [7:0] fetch_old = fetch_old_writes | wb_old | merge_old;
  reg fetch_hold;
  always @(*) begin
    if (fetch_phase_reg <= PH_GROUP) fetch_hold = fetch_old[PH_ROOT] || fetch_old[PH_GROUP];
    else if (fetch_phase_reg == PH_LEVEL1)
      fetch_hold = fetch_old[PH_ROOT] || fetch_old[PH_GROUP] || fetch_old[PH_LEVEL1];
    else fetch_hold = fetch_old[fetch_phase_reg] || fetch_old[fetch_phase_reg-3'd1];
  end

  // A sorting sweep is not fetched past the chunk of the first child that an undecided split of the phase
  // before can still set. That chunk is read even without work, so that the set lands in the queue. While
  // the phase before is searched, the words it has not reached bound the fetch as well.
  wire [POSITION_BITS-1:0] front_group = position[POSITION_BITS-1:0] << (word_shift + 3'd2);
  wire [POSITION_BITS-1:0] front_first = (phase == PH_GROUP) ? front_group : position[POSITION_BITS-1:0];
  wire [INDEX_BITS-1:0] front_index = chunk_index(front_first);
  wire [INDEX_BITS-1:0] front_child_index = chunk_index(front_child);
  wire ahead_bounded = front_pending || !position_end;
  wire [INDEX_BITS-1:0] ahead_index = !front_pending ? front_index : position_end ? front_child_index :
      ((front_child_index < front_index) ? front_child_index : front_index);
  wire bounded = fetch_sorting && (fetch_ahead_reg ? ahead_bounded : split_pending);
  wire [INDEX_BITS-1:0] bound_index = fetch_ahead_reg ? ahead_index : chunk_index(split_child);
  wire bound_passed = fetch_end || (fetch_index_reg[INDEX_BITS-1:0] > bound_index);
  wire [INDEX_BITS-1:0] fetch_target = (bounded && !(fetch_have && fetch_next < bound_index)) ? bound_index :
      fetch_next;

  reg [COUNT_BITS-1:0] count_reg;
  wire room = (count_reg < QUEUE[COUNT_BITS-1:0]);
  wire fetch_allowed = enable && !discard && !fetch_hold;
  wire fetch_issue = fetch_allowed && room && (bounded ? !bound_passed : fetch_have);
  wire fetch_done = fetch_allowed && !bounded && !fetch_have;

  // next sweep, in the order of the control
  wire [2:0] fetch_last_phase = (levels >= 3'd2) ? levels : (fetch_sort_reg ? PH_GROUP : PH_ROOT);
  wire fetch_last_slot = (fetch_slot_reg == SUBS[SLOT_BITS-1:0] - 1'b1);

  always @(posedge clk) begin
    if (!rst_n || discard) begin
      fetch_sort_reg  <= 1'b0;
      fetch_phase_reg <= PH_ROOT;
      fetch_slot_reg  <= {SLOT_BITS{1'b0}};
      fetch_part_reg  <= part;
      fetch_ahead_reg <= 1'b0;
      fetch_index_reg <= {(INDEX_BITS + 1) {1'b0}};
    end else begin
      if (advance) fetch_ahead_reg <= 1'b0;
      if (fetch_issue) begin
        fetch_index_reg <= {1'b0, fetch_target} + 1'b1;
      end else if (fetch_done && !fetch_ahead_reg) begin
        fetch_ahead_reg <= 1'b1;
        fetch_index_reg <= {(INDEX_BITS + 1) {1'b0}};
        if (fetch_phase_reg != fetch_last_phase) begin
          fetch_phase_reg <= (!fetch_sort_reg && fetch_phase_reg == PH_ROOT) ? PH_LEVEL1 : fetch_phase_reg + 3'd1;
        end else if (!fetch_sort_reg) begin
          fetch_sort_reg  <= 1'b1;
          fetch_phase_reg <= PH_ROOT;
        end else begin
          fetch_sort_reg  <= 1'b0;
          fetch_phase_reg <= PH_ROOT;
          fetch_part_reg  <= !fetch_part_reg;
          fetch_slot_reg  <= fetch_last_slot ? {SLOT_BITS{1'b0}} : fetch_slot_reg + 1'b1;
        end
      end
    end
  end

  assign fetch_slot = fetch_slot_reg;
  assign fetch_part = fetch_part_reg;

  // read and capture of a fetched chunk
  reg capture_group_reg;
  reg [ADDRESS_BITS-1:0] capture_address_reg;
  reg [1:0] capture_kind_reg;
  reg [1:0] capture_level_reg;
  reg capture_stored_reg;

  wire [ADDRESS_BITS-1:0] fetch_address = chunk_address(fetch_slot_reg, chunk_base(fetch_target));

  always @(posedge clk) begin
    capture_group_reg <= fetch_group;
    capture_address_reg <= fetch_address;
    capture_kind_reg <= fetch_kind;
    capture_level_reg <= fetch_level;
    capture_stored_reg <= fetch_group ? group_stored_reg[fetch_address] : state_stored_reg[fetch_address];
  end

  assign fetch_read_group   = fetch_issue && fetch_group;
  assign fetch_read_state   = fetch_issue && !fetch_group;
  assign fetch_read_address = fetch_address;

  // a read that met a write of its word takes the written word
  wire capture_group_met = group_last_valid_reg && group_last_address_reg == capture_address_reg;
  wire capture_state_met = state_last_valid_reg && state_last_address_reg == capture_address_reg;
  wire [3*CHUNK-1:0] capture_group_word = capture_group_met ? group_last_word_reg :
      capture_stored_reg ? group_fetch_word : {3 * CHUNK{1'b0}};
  wire [2*CHUNK-1:0] capture_state_word = capture_state_met ? state_last_word_reg :
      capture_stored_reg ? state_fetch_word : {2 * CHUNK{1'b0}};
  wire [CHUNK-1:0] captured = capture_group_reg ? capture_group_word[capture_kind_reg*CHUNK+:CHUNK] :
      (capture_state_word[capture_kind_reg[0]*CHUNK+:CHUNK] & level_masks[capture_level_reg*CHUNK+:CHUNK]);

  // queue of fetched chunks, oldest first, searched in entries 0 and 1

  reg [QUEUE-1:0] entry_valid_reg;
  reg [QUEUE-1:0] entry_ready_reg;
  reg entry_sort_reg[0:QUEUE-1];
  reg [2:0] entry_phase_reg[0:QUEUE-1];
  reg [SLOT_BITS-1:0] entry_slot_reg[0:QUEUE-1];
  reg [INDEX_BITS-1:0] entry_index_reg[0:QUEUE-1];
  reg [CHUNK-1:0] entry_bits_reg[0:QUEUE-1];

  function automatic entry_mine;
    input valid;
    input entry_sort;
    input [2:0] entry_phase;
    input [SLOT_BITS-1:0] entry_slot;
    input sweep_sort;
    input [2:0] sweep_phase;
    input [SLOT_BITS-1:0] sweep_slot;
    begin
      entry_mine = valid && entry_sort == sweep_sort && entry_phase == sweep_phase &&
          (SUBS == 1 || entry_slot == sweep_slot);
    end
  endfunction

  // sets of a sorting sweep reach the queued chunks of its entry group
  function automatic [CHUNK-1:0] snoop;
    input entry_sort;
    input [2:0] entry_phase;
    input [SLOT_BITS-1:0] entry_slot;
    input [INDEX_BITS-1:0] entry_index;
    input on;
    input [1:0] level;
    input [ADDRESS_BITS-1:0] address;
    input [CHUNK-1:0] bits;
    reg [1:0] entry_level;
    begin
      entry_level = entry_phase[1:0] - 2'd2;
      snoop = (on && entry_sort && entry_phase >= PH_LEVEL1 && entry_level == level &&
               chunk_address(entry_slot, chunk_base(entry_index)) == address) ?
          bits : {CHUNK{1'b0}};
    end
  endfunction

  // search within entries 0 and 1
  wire [INDEX_BITS-1:0] position_index = chunk_index(position[POSITION_BITS-1:0]);
  wire [CHUNK_BITS-1:0] position_bit = position[CHUNK_BITS-1:0];
  wire sorting = sort && (phase >= PH_LEVEL1);

  reg [1:0] mine;
  reg [1:0] ready;
  reg [CHUNK-1:0] hits[0:1];
  integer e;
  always @(*) begin
    for (e = 0; e < 2; e = e + 1) begin
      mine[e] = entry_mine(
        entry_valid_reg[e],
        entry_sort_reg[e],
        entry_phase_reg[e],
        entry_slot_reg[e],
        sort,
        phase,
        slot
      );
      ready[e] = entry_ready_reg[e];
      if (!mine[e] || !ready[e] || position_end || entry_index_reg[e] < position_index)
        hits[e] = {CHUNK{1'b0}};
      else if (entry_index_reg[e] == position_index)
        hits[e] = entry_bits_reg[e] & ({CHUNK{1'b1}} << position_bit);
      else hits[e] = entry_bits_reg[e];
    end
  end

  wire first_found = |hits[0];
  wire second_found = |hits[1];
  wire first_kept = sorting && split_pending && (entry_index_reg[0] >= chunk_index(split_child));
  assign found = first_found || second_found;
  assign found_position = first_found ? (chunk_base(
      entry_index_reg[0]
  ) | {{(POSITION_BITS - CHUNK_BITS) {1'b0}}, first_bit(
      hits[0]
  )}) : (chunk_base(
      entry_index_reg[1]
  ) | {{(POSITION_BITS - CHUNK_BITS) {1'b0}}, first_bit(
      hits[1]
  )});
  assign settling = !fetch_ahead_reg || (mine[0] && (!ready[0] || first_found || first_kept)) || mine[1];

  // Entry 0 leaves once it holds nothing more for its sweep, and at once when it belongs to no sweep in hand.
  wire first_ahead = entry_mine(
      entry_valid_reg[0],
      entry_sort_reg[0],
      entry_phase_reg[0],
      entry_slot_reg[0],
      fetch_sort_reg,
      fetch_phase_reg,
      fetch_slot_reg
  );
  wire pop = entry_valid_reg[0] && (mine[0] ? (ready[0] && !first_found && !first_kept) : !first_ahead);

  wire [COUNT_BITS-1:0] count_after_pop = count_reg - {{(COUNT_BITS - 1) {1'b0}}, pop};

  integer q, qc;
  reg [QUEUE-1:0] next_valid;
  reg [QUEUE-1:0] next_ready;
  reg next_sort[0:QUEUE-1];
  reg [2:0] next_phase[0:QUEUE-1];
  reg [SLOT_BITS-1:0] next_slot[0:QUEUE-1];
  reg [INDEX_BITS-1:0] next_index[0:QUEUE-1];
  reg [CHUNK-1:0] next_bits[0:QUEUE-1];
  reg [CHUNK-1:0] new_bits;
  always @(*) begin
    new_bits = snoop(
      fetch_sort_reg,
      fetch_phase_reg,
      fetch_slot_reg,
      fetch_target,
      set_valid,
      set_level,
      set_address,
      set_bits
    ) | snoop(
      fetch_sort_reg,
      fetch_phase_reg,
      fetch_slot_reg,
      fetch_target,
      held_set_valid,
      held_set_level,
      held_set_address,
      held_set_bits
    ) | snoop(
      fetch_sort_reg,
      fetch_phase_reg,
      fetch_slot_reg,
      fetch_target,
      wb_set_valid,
      wb_set_level,
      wb_set_address,
      wb_set_bits
    );
    for (q = 0; q < QUEUE; q = q + 1) begin
      if (pop && q + 1 < QUEUE) begin
        next_valid[q] = entry_valid_reg[q+1];
        next_ready[q] = entry_ready_reg[q+1];
        next_sort[q]  = entry_sort_reg[q+1];
        next_phase[q] = entry_phase_reg[q+1];
        next_slot[q]  = entry_slot_reg[q+1];
        next_index[q] = entry_index_reg[q+1];
        next_bits[q]  = entry_bits_reg[q+1];
      end else if (pop) begin
        next_valid[q] = 1'b0;
        next_ready[q] = 1'b1;
        next_sort[q]  = 1'b0;
        next_phase[q] = PH_ROOT;
        next_slot[q]  = {SLOT_BITS{1'b0}};
        next_index[q] = {INDEX_BITS{1'b0}};
        next_bits[q]  = {CHUNK{1'b0}};
      end else begin
        next_valid[q] = entry_valid_reg[q];
        next_ready[q] = entry_ready_reg[q];
        next_sort[q]  = entry_sort_reg[q];
        next_phase[q] = entry_phase_reg[q];
        next_slot[q]  = entry_slot_reg[q];
        next_index[q] = entry_index_reg[q];
        next_bits[q]  = entry_bits_reg[q];
      end
      if (!next_ready[q]) next_bits[q] = next_bits[q] | captured;
      next_bits[q] = next_bits[q] | snoop(
        next_sort[q],
        next_phase[q],
        next_slot[q],
        next_index[q],
        set_valid,
        set_level,
        set_address,
        set_bits
      );
      next_ready[q] = 1'b1;
      if (fetch_issue && count_after_pop == q[COUNT_BITS-1:0]) begin
        next_valid[q] = 1'b1;
        next_ready[q] = 1'b0;
        next_sort[q]  = fetch_sort_reg;
        next_phase[q] = fetch_phase_reg;
        next_slot[q]  = fetch_slot_reg;
        next_index[q] = fetch_target;
        next_bits[q]  = new_bits;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n || discard) begin
      entry_valid_reg <= {QUEUE{1'b0}};
      entry_ready_reg <= {QUEUE{1'b1}};
      count_reg <= {COUNT_BITS{1'b0}};
    end else begin
      entry_valid_reg <= next_valid;
      entry_ready_reg <= next_ready;
      count_reg <= count_after_pop + {{(COUNT_BITS - 1) {1'b0}}, fetch_issue};
    end
  end

  always @(posedge clk) begin
    for (qc = 0; qc < QUEUE; qc = qc + 1) begin
      entry_sort_reg[qc]  <= next_sort[qc];
      entry_phase_reg[qc] <= next_phase[qc];
      entry_slot_reg[qc]  <= next_slot[qc];
      entry_index_reg[qc] <= next_index[qc];
      entry_bits_reg[qc]  <= next_bits[qc];
    end
  end

  assign busy = group_merge_valid_reg || state_merge_valid_reg;

endmodule
