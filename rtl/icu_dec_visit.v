module icu_dec_visit #(
    parameter WORDS = 1024,
    parameter WORD_BITS = $clog2(WORDS)
) (
    input wire clk,
    input wire rst_n,

    input wire       clear,
    input wire       discard,
    input wire [2:0] cfg_levels,

    input  wire                 start,
    input  wire                 abort,
    input  wire [          1:0] sub,
    input  wire [WORD_BITS-1:0] state_base,
    input  wire [  WORD_BITS:0] state_end,
    input  wire [WORD_BITS-1:0] group_base,
    input  wire [  WORD_BITS:0] group_end,
    input  wire                 next_valid,
    input  wire [WORD_BITS-1:0] next_state_base,
    input  wire [WORD_BITS-1:0] next_group_base,
    output wire                 finished,
    output wire                 sorting,
    output wire [          2:0] phase,

    input  wire                 credit,
    output wire                 summary_room,
    input  wire                 limit_valid,
    input  wire [  WORD_BITS:0] limit,
    input  wire                 skip,
    input  wire                 quiet,
    output wire                 level_entry,
    output reg                  wait_valid_reg,
    output reg  [WORD_BITS-1:0] wait_addr_reg,
    output wire                 wait_written,

    output reg                pick_valid_reg,
    output reg                pick_step_reg,
    output reg  [        2:0] pick_phase_reg,
    output wire [WORD_BITS:0] pick_front,

    output reg                  issue_valid_reg,
    output reg                  issue_step_reg,
    output reg  [          2:0] issue_phase_reg,
    output reg  [WORD_BITS-1:0] issue_addr_reg,
    output reg  [WORD_BITS-1:0] issue_group_reg,
    output wire                 issue_state_written,
    output wire                 issue_group_written,

    input wire                 state_update_en,
    input wire [          2:0] state_update_phase,
    input wire [WORD_BITS-1:0] state_update_addr,
    input wire                 state_update_refine,
    input wire                 state_update_sort,
    input wire                 group_update_en,
    input wire [WORD_BITS-1:0] group_update_addr,
    input wire                 group_update_refine,
    input wire                 group_update_root,
    input wire                 group_update_band,
    input wire                 child_en,
    input wire [          2:0] child_phase,
    input wire [WORD_BITS-1:0] child_addr,
    input wire                 members_en,
    input wire [WORD_BITS-1:0] members_addr,
    input wire [          3:0] members_mask
);

  localparam [2:0] PHASE_ROOT = 3'd0;
  localparam [2:0] PHASE_GROUP = 3'd1;
  localparam [2:0] PHASE_LEVEL1 = 3'd2;
  localparam [2:0] PHASE_END = 3'd7;

  localparam ROW_BITS = (WORDS >= 64) ? 64 : WORDS;
  localparam COL_BITS = $clog2(ROW_BITS);
  localparam CHUNKS = WORDS / ROW_BITS;
  localparam CHUNK_BITS = (CHUNKS > 1) ? $clog2(CHUNKS) : 1;
  localparam ROW_INDEX_BITS = WORD_BITS + 1 - COL_BITS;

  localparam [2:0] KIND_STATE_REFINE = 3'd0;
  localparam [2:0] KIND_STATE_SORT = 3'd1;
  localparam [2:0] KIND_GROUP_REFINE = 3'd2;
  localparam [2:0] KIND_GROUP_ROOT = 3'd3;
  localparam [2:0] KIND_GROUP_BAND = 3'd4;

  reg running_reg;
  reg step_reg;
  reg [2:0] phase_reg;
  reg [2:0] kind_reg;
  reg [1:0] level_group_reg;
  reg [2:0] levels_reg;
  reg [WORD_BITS:0] range_end_reg;
  reg [CHUNK_BITS-1:0] chunk_reg;
  reg [WORD_BITS:0] pos_reg;
  reg after_reg;
  wire issue;

  // lazy-initialisation bits, one per table word
  // The group table reaches WORDS words only at L = 1, which has no state words, and stays below WORDS / 4
  // words from L = 2 up. At L = 1 the group words take the state words' bits, and above it bits of their own.
  localparam GROUP_WRITTEN = WORDS / 4;
  localparam GROUP_WRITTEN_BITS = WORD_BITS - 2;
  reg [WORDS-1:0] state_written_reg;
  reg [GROUP_WRITTEN-1:0] upper_written_reg;
  wire single_level = (levels_reg == 3'd1);

  // the group table's written bits as one vector, read by the testbench
  /* verilator lint_off UNUSEDSIGNAL */
  wire [WORDS-1:0] group_written_reg = single_level ? state_written_reg :
      {{(WORDS - GROUP_WRITTEN) {1'b0}}, upper_written_reg};
  /* verilator lint_on UNUSEDSIGNAL */

  wire level_phase = (phase_reg >= PHASE_LEVEL1) && (phase_reg != PHASE_END);
  wire [3:0] block_shift = (levels_reg == 3'd4) ? 4'd4 : (levels_reg == 3'd3) ? 4'd2 : 4'd0;

  function automatic [2:0] kind_of;
    input [3:0] target;
    begin
      if (target[2:0] == PHASE_ROOT) kind_of = target[3] ? KIND_GROUP_ROOT : KIND_GROUP_REFINE;
      else if (target[2:0] == PHASE_GROUP) kind_of = KIND_GROUP_BAND;
      else kind_of = target[3] ? KIND_STATE_SORT : KIND_STATE_REFINE;
    end
  endfunction

  function automatic [1:0] level_group_of;
    input [2:0] which;
    begin
      level_group_of = (which >= PHASE_LEVEL1) ? which[1:0] - 2'd2 : 2'd0;
    end
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic [CHUNK_BITS-1:0] chunk_of;
    input [WORD_BITS:0] word;
    reg [WORD_BITS+CHUNK_BITS:0] wide;
    begin
      wide = {{CHUNK_BITS{1'b0}}, word} >> COL_BITS;
      chunk_of = wide[CHUNK_BITS-1:0];
    end
  endfunction

  function automatic [ROW_INDEX_BITS-1:0] row_of_chunk;
    input [CHUNK_BITS-1:0] chunk;
    reg [ROW_INDEX_BITS+CHUNK_BITS-1:0] wide;
    begin
      wide = {{ROW_INDEX_BITS{1'b0}}, chunk};
      row_of_chunk = wide[ROW_INDEX_BITS-1:0];
    end
  endfunction

  function automatic [WORD_BITS:0] chunk_start;
    input [CHUNK_BITS-1:0] chunk;
    reg [WORD_BITS+CHUNK_BITS+1:0] wide;
    begin
      wide = {{(WORD_BITS + 2) {1'b0}}, chunk} << COL_BITS;
      chunk_start = wide[WORD_BITS:0];
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  `include "icu_first_set.vh"
  `include "icu_two_of.vh"

  function automatic [63:0] widen;
    input [ROW_BITS-1:0] value;
    integer i;
    begin
      widen = 64'd0;
      for (i = 0; i < ROW_BITS; i = i + 1) widen[i] = value[i];
    end
  endfunction

  function automatic [63:0] widen_chunks;
    input [CHUNKS-1:0] value;
    integer i;
    begin
      widen_chunks = 64'd0;
      for (i = 0; i < CHUNKS; i = i + 1) widen_chunks[i] = value[i];
    end
  endfunction

  // summary of the kind searched, with the held word of the chunk searched
  // Once the search has ended, the kinds not searched load the first chunks of the next part.
  wire ended = (phase_reg == PHASE_END);
  reg [1:0] ahead_valid_reg;
  reg [2*CHUNK_BITS-1:0] ahead_chunk_reg;
  wire window_ready;
  wire [ROW_BITS-1:0] window_word;
  wire [ROW_BITS-1:0] window_pattern;
  wire [CHUNKS-1:0] window_level2;
  wire search_load;

  icu_dec_summary #(
      .WORDS    (WORDS),
      .WORD_BITS(WORD_BITS)
  ) u_summary (
      .clk                 (clk),
      .rst_n               (rst_n),
      .clear               (clear),
      .discard             (discard),
      .configure           (start),
      .cfg_levels          (cfg_levels),
      .state_update_en     (state_update_en),
      .state_update_addr   (state_update_addr),
      .state_update_refine (state_update_refine),
      .state_update_sort   (state_update_sort),
      .group_update_en     (group_update_en),
      .group_update_addr   (group_update_addr),
      .group_update_refine (group_update_refine),
      .group_update_root   (group_update_root),
      .group_update_band   (group_update_band),
      .child_en            (child_en),
      .child_addr          (child_addr),
      .members_en          (members_en),
      .members_addr        (members_addr),
      .members_mask        (members_mask),
      .search_kind         (kind_reg),
      .search_group        (level_group_reg),
      .search_load         (search_load),
      .search_chunk        (chunk_reg),
      .ahead_req           (ahead_valid_reg),
      .ahead_chunk         (ahead_chunk_reg),
      .prefetch            (running_reg && (!ended || next_valid)),
      .prefetch_state_chunk(chunk_of({1'b0, ended ? next_state_base : state_base})),
      .prefetch_group_chunk(chunk_of({1'b0, ended ? next_group_base : group_base})),
      .window_ready        (window_ready),
      .window_word         (window_word),
      .window_pattern      (window_pattern),
      .window_level2       (window_level2),
      .room                (summary_room)
  );

  // window of the search inside the chunk: after the word last issued, up to the range end
  wire [ROW_INDEX_BITS-1:0] chunk_row = row_of_chunk(chunk_reg);
  wire [COL_BITS-1:0] pos_col = pos_reg[COL_BITS-1:0];
  wire [ROW_INDEX_BITS-1:0] end_row = range_end_reg[WORD_BITS:COL_BITS];
  wire [COL_BITS-1:0] end_col = range_end_reg[COL_BITS-1:0];
  wire [ROW_BITS-1:0] from_col = {ROW_BITS{1'b1}} << pos_col;
  wire [ROW_BITS-1:0] from_pos = after_reg ? {from_col[ROW_BITS-2:0], 1'b0} : from_col;
  wire [ROW_BITS-1:0] before_end = ~({ROW_BITS{1'b1}} << end_col);
  // checked by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [WORD_BITS:0] range_end = range_end_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  wire chunk_in_range = (chunk_row < end_row) || ((chunk_row == end_row) && (end_col != {COL_BITS{1'b0}}));
  wire [ROW_BITS-1:0] end_mask = (chunk_row < end_row) ? {ROW_BITS{1'b1}} :
      (chunk_row == end_row) ? before_end : {ROW_BITS{1'b0}};
  wire [ROW_BITS-1:0] window = window_word & window_pattern & from_pos & end_mask;

  // chunks with work after the one searched
  reg [CHUNKS-1:0] later_chunks;
  integer chunk_index;
  always @(*) begin
    for (chunk_index = 0; chunk_index < CHUNKS; chunk_index = chunk_index + 1) begin
      later_chunks[chunk_index] = window_level2[chunk_index] && (chunk_index > chunk_reg) &&
          ((chunk_index < {{(32 - ROW_INDEX_BITS) {1'b0}}, end_row}) ||
           ((chunk_index == {{(32 - ROW_INDEX_BITS) {1'b0}}, end_row}) && (end_col != {COL_BITS{1'b0}})));
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  wire [5:0] next_chunk_wide = first_of_64(widen_chunks(later_chunks));
  wire [5:0] found_col_wide = first_of_64(widen(window));
  /* verilator lint_on UNUSEDSIGNAL */
  wire [CHUNK_BITS-1:0] next_chunk = next_chunk_wide[CHUNK_BITS-1:0];
  wire next_chunk_valid = |later_chunks;
  wire [COL_BITS-1:0] found_col = found_col_wide[COL_BITS-1:0];
  wire chunk_work = window_level2[chunk_reg];

  // The next two chunks with work are read ahead, and past the last one of a level phase the first
  // chunk of the table, where the next level phase starts. Both requests come from registers, so the
  // summary RAM address does.
  localparam [CHUNKS-1:0] CHUNK_ONE = 1;
  wire [CHUNKS-1:0] after_next_chunks = later_chunks & (later_chunks - CHUNK_ONE);
  /* verilator lint_off UNUSEDSIGNAL */
  wire [5:0] after_next_wide = first_of_64(widen_chunks(after_next_chunks));
  /* verilator lint_on UNUSEDSIGNAL */
  wire after_next_valid = |after_next_chunks;
  wire [CHUNK_BITS-1:0] table_chunk = chunk_of({1'b0, state_base});
  wire ahead_running = running_reg && (phase_reg != PHASE_END);

  always @(posedge clk) begin
    if (!rst_n || abort || start) begin
      ahead_valid_reg <= 2'b00;
    end else begin
      ahead_valid_reg <= {ahead_running && next_chunk_valid && (after_next_valid || level_phase),
                          ahead_running && (next_chunk_valid || level_phase)};
    end
  end

  always @(posedge clk) begin
    ahead_chunk_reg <= {after_next_valid ? after_next_wide[CHUNK_BITS-1:0] : table_chunk,
                        next_chunk_valid ? next_chunk : table_chunk};
  end

  wire found = window_ready && |window;
  wire chunk_empty = !chunk_in_range || (window_ready ? !(|window) : !chunk_work);
  assign search_load = running_reg && (phase_reg != PHASE_END) && chunk_in_range && chunk_work && !window_ready;
  wire more_in_chunk = two_of_64(widen(window));
  wire more = more_in_chunk || next_chunk_valid;
  /* verilator lint_off WIDTHTRUNC */
  wire [WORD_BITS-1:0] found_addr = chunk_start(
      chunk_reg
  ) | {{(WORD_BITS + 1 - COL_BITS) {1'b0}}, found_col};
  /* verilator lint_on WIDTHTRUNC */

  // a word with work before the limit, found without waiting for the address
  wire [ROW_INDEX_BITS-1:0] limit_row = limit[WORD_BITS:COL_BITS];
  wire [COL_BITS-1:0] limit_col = limit[COL_BITS-1:0];
  wire [ROW_BITS-1:0] before_limit = ~({ROW_BITS{1'b1}} << limit_col);
  wire below_limit = found && ((limit_row > chunk_row) || ((limit_row == chunk_row) && |(window & before_limit)));

  // rule of the level phase searched, kept beside the phase
  localparam PATTERNS = 5;
  localparam PATTERN_L4_TOP = 0;
  localparam PATTERN_L4_MID = 1;
  localparam PATTERN_L4_LOW = 2;
  localparam PATTERN_L3_TOP = 3;
  localparam PATTERN_L3_LOW = 4;
  reg [PATTERNS-1:0] pattern_reg;

  function automatic [PATTERNS-1:0] pattern_of;
    input [2:0] levels;
    input [2:0] which;
    begin
      pattern_of = {PATTERNS{1'b0}};
      if (levels == 3'd4) begin
        case (which)
          3'd2: pattern_of[PATTERN_L4_TOP] = 1'b1;
          3'd3: pattern_of[PATTERN_L4_MID] = 1'b1;
          default: pattern_of[PATTERN_L4_LOW] = 1'b1;
        endcase
      end else if (levels == 3'd3) begin
        if (which == 3'd2) pattern_of[PATTERN_L3_TOP] = 1'b1;
        else pattern_of[PATTERN_L3_LOW] = 1'b1;
      end
    end
  endfunction

  // next word of the level phase at or after a word
  function automatic [WORD_BITS:0] pattern_next;
    input [WORD_BITS:0] from;
    input [PATTERNS-1:0] pattern;
    reg [WORD_BITS-4:0] row16;
    reg [WORD_BITS-2:0] row4;
    begin
      row16 = from[WORD_BITS:4] + 1'b1;
      row4 = from[WORD_BITS:2] + 1'b1;
      pattern_next = from;
      if (pattern[PATTERN_L4_TOP] && (from[3:0] != 4'd0)) pattern_next = {row16, 4'b0000};
      if (pattern[PATTERN_L4_MID]) begin
        if (from[3:0] == 4'd0) pattern_next = {from[WORD_BITS:4], 4'b0001};
        else if (from[3:2] != 2'b00) pattern_next = {row16, 4'b0001};
      end
      if (pattern[PATTERN_L4_LOW] && (from[3:2] == 2'b00)) pattern_next = {from[WORD_BITS:4], 4'b0100};
      if (pattern[PATTERN_L3_TOP] && (from[1:0] != 2'd0)) pattern_next = {row4, 2'b00};
      if (pattern[PATTERN_L3_LOW] && (from[1:0] == 2'd0)) pattern_next = {from[WORD_BITS:2], 2'b01};
    end
  endfunction

  // next word of the level phase after a word of the phase
  function automatic [WORD_BITS:0] pattern_after;
    input [WORD_BITS:0] word;
    input [PATTERNS-1:0] pattern;
    reg [4:0] distance;
    begin
      distance = 5'd1;
      if (pattern[PATTERN_L4_TOP]) distance = 5'd16;
      if (pattern[PATTERN_L4_MID] && (word[1:0] == 2'd3)) distance = 5'd14;
      if (pattern[PATTERN_L4_LOW] && (word[3:0] == 4'd15)) distance = 5'd5;
      if (pattern[PATTERN_L3_TOP]) distance = 5'd4;
      if (pattern[PATTERN_L3_LOW] && (word[1:0] == 2'd3)) distance = 5'd2;
      pattern_after = word + {{(WORD_BITS - 4) {1'b0}}, distance};
    end
  endfunction

  // Past the first word that an undecided split can still activate (the limit), words are taken only
  // while none is skipped, because a skipped word may gain work later. The word that may be taken there
  // is the next one of the phase after both the last word issued and the limit. Each candidate looks up
  // its own summary bit so that the lookup does not wait for the comparison.
  wire held = step_reg && level_phase && limit_valid;
  wire [WORD_BITS:0] next_from_pos = after_reg ? pattern_after(pos_reg, pattern_reg) :
      pattern_next(pos_reg, pattern_reg);
  wire [WORD_BITS:0] next_from_limit = pattern_next(limit, pattern_reg);
  wire limit_ahead = (next_from_limit > next_from_pos);
  // checked by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [WORD_BITS:0] next_pos = limit_ahead ? next_from_limit : next_from_pos;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [ROW_INDEX_BITS-1:0] next_chunk_row = row_of_chunk(next_chunk);

  // where a candidate lies against the chunk searched, the next chunk with work and the range end
  localparam FACT_SAME = 0;
  localparam FACT_LATER = 1;
  localparam FACT_BEFORE_NEXT = 2;
  localparam FACT_IN_RANGE = 3;
  localparam FACT_WORK = 4;

  function automatic [4:0] candidate_facts;
    input [WORD_BITS:0] candidate;
    input [ROW_INDEX_BITS-1:0] searched_row;
    input [ROW_INDEX_BITS-1:0] following_row;
    input [WORD_BITS:0] range_limit;
    input [ROW_BITS-1:0] word;
    reg [ROW_INDEX_BITS-1:0] row;
    begin
      row = candidate[WORD_BITS:COL_BITS];
      candidate_facts[FACT_SAME] = (row == searched_row);
      candidate_facts[FACT_LATER] = (row > searched_row);
      candidate_facts[FACT_BEFORE_NEXT] = (row < following_row);
      candidate_facts[FACT_IN_RANGE] = (candidate < range_limit);
      candidate_facts[FACT_WORK] = word[candidate[COL_BITS-1:0]];
    end
  endfunction

  wire [4:0] pos_facts = candidate_facts(next_from_pos, chunk_row, next_chunk_row, range_end_reg, window_word);
  wire [4:0] limit_facts = candidate_facts(next_from_limit, chunk_row, next_chunk_row, range_end_reg, window_word);
  wire [4:0] next_facts = limit_ahead ? limit_facts : pos_facts;
  wire next_in_range = next_facts[FACT_IN_RANGE];
  wire next_has_work = window_ready && next_facts[FACT_SAME] && next_facts[FACT_WORK] && next_facts[FACT_IN_RANGE];
  // A word in a later chunk is known free only once the chunk searched is known empty, because its
  // first-level word can still be on the way and hold a word before it.
  wire next_known = next_facts[FACT_SAME] ? (window_ready || !chunk_work) :
      (next_facts[FACT_LATER] && chunk_empty && (!next_chunk_valid || next_facts[FACT_BEFORE_NEXT]));

  // phases with work, per sub-stream
  // Refinement work follows significance, which is never cleared. A level phase of the sorting step
  // gains work only from a split in the phase above it, so the flag records the first such split.
  reg [3:0] refine_work_reg[0:3];
  reg [3:0] sort_seen_reg[0:3];
  reg phase_issued_reg;
  wire [3:0] refine_work = refine_work_reg[sub];
  wire [3:1] sort_seen = sort_seen_reg[sub][3:1];

  // flag index of a phase
  function automatic [1:0] phase_slot;
    input [2:0] which;
    begin
      phase_slot = (which >= PHASE_LEVEL1) ? which[1:0] - 2'd1 : 2'd0;
    end
  endfunction

  // Phases in visit order: refinement root and levels, sorting root, groups and levels, and the end. A
  // phase is passed over when it has no work, and a sorting level phase only while no word of the phase
  // above it is pending.
  localparam PLACES = 10;
  localparam PLACE_END = 9;

  function automatic [PLACES-1:0] places_present;
    input [2:0] levels;
    begin
      places_present = {
        1'b1, levels >= 3'd4, levels >= 3'd3, levels >= 3'd2, 2'b11,
        levels >= 3'd4, levels >= 3'd3, levels >= 3'd2, 1'b1
      };
    end
  endfunction

  function automatic [PLACES-1:0] places_with_work;
    input [2:0] levels;
    input [3:0] refine_flags;
    input [3:1] sort_flags;
    begin
      places_with_work = places_present(levels) & {1'b1, sort_flags, 2'b11, refine_flags};
    end
  endfunction

  function automatic [PLACES-1:0] places_after;
    input [3:0] current;
    begin
      case (current)
        {1'b0, PHASE_ROOT}: places_after = 10'b11_1111_1110;
        {1'b0, PHASE_LEVEL1}: places_after = 10'b11_1111_1100;
        {1'b0, 3'd3}: places_after = 10'b11_1111_1000;
        {1'b1, PHASE_ROOT}: places_after = 10'b11_1110_0000;
        {1'b1, PHASE_GROUP}: places_after = 10'b11_1100_0000;
        {1'b1, PHASE_LEVEL1}: places_after = 10'b11_1000_0000;
        {1'b1, 3'd3}: places_after = 10'b11_0000_0000;
        {1'b1, 3'd4}, {1'b1, 3'd5}, {1'b1, 3'd6}, {1'b1, PHASE_END}: places_after = 10'b10_0000_0000;
        default: places_after = 10'b11_1111_0000;
      endcase
    end
  endfunction

  function automatic [PLACES-1:0] first_place;
    input [PLACES-1:0] places;
    integer i;
    begin
      first_place = {PLACES{1'b0}};
      first_place[PLACE_END] = 1'b1;
      for (i = PLACES - 1; i >= 0; i = i - 1) begin
        if (places[i]) first_place = {{(PLACES - 1) {1'b0}}, 1'b1} << i;
      end
    end
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic [3:0] target_of;
    input [PLACES-1:0] place;
    begin
      target_of[3] = |place[PLACES-1:4];
      target_of[2] = place[3] | place[8] | place[9];
      target_of[1] = place[1] | place[2] | place[6] | place[7] | place[9];
      target_of[0] = place[2] | place[5] | place[7] | place[9];
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // The targets come from registers, and the issue of this clock only picks one. The two differ only when
  // the pending one is a sorting level phase, and the other is then a later one or the end, so the kind,
  // range and start position of the pending target serve both.
  wire [PLACES-1:0] present = places_present(levels_reg);
  wire [PLACES-1:0] later = places_after({step_reg, phase_reg});
  wire [PLACES-1:0] successor_place = first_place(present & later);
  wire [PLACES-1:0] idle_place = first_place(places_with_work(levels_reg, refine_work, sort_seen) & later);
  wire [PLACES-1:0] pending_place = (|successor_place[8:6]) ? successor_place : idle_place;
  wire [3:0] start_target = target_of(first_place(places_with_work(cfg_levels, refine_work, sort_seen)));
  wire [3:0] pending_target = target_of(pending_place);
  wire [3:0] idle_target = target_of(idle_place);
  wire [3:0] advance_target = (phase_issued_reg || issue || skip) ? pending_target : idle_target;
  wire next_step = advance_target[3];
  wire [2:0] next_phase = advance_target[2:0];
  wire next_level = (next_phase >= PHASE_LEVEL1) && (next_phase != PHASE_END);
  wire pending_level = (pending_target[2:0] >= PHASE_LEVEL1) && (pending_target[2:0] != PHASE_END);
  wire start_level = (start_target[2:0] >= PHASE_LEVEL1) && (start_target[2:0] != PHASE_END);

  // The limit arrives registered and was computed for the phase searched in the clock before, so the
  // fetch loads the start of the table as the limit when a sorting level phase is entered.
  wire searching = running_reg && (phase_reg != PHASE_END);

  // only a level-1 word of the sorting step needs the pick stage, for its group word, and a word that
  // bypasses the stage waits while it is occupied so that words stay in order
  wire needs_pick = step_reg && (phase_reg == PHASE_LEVEL1);
  wire order_free = !pick_valid_reg || needs_pick;
  // A split that activates the word the search waits at queues that word itself (skip), so the search
  // takes nothing in that clock, not even the same word made visible by a split one clock earlier.
  assign issue = searching && credit && order_free && found && !skip &&
      (!held || below_limit || next_has_work);
  wire advance = searching && !held && ((chunk_empty && !next_chunk_valid) || (issue && !more));
  wire move = searching && !issue && chunk_empty && next_chunk_valid &&
      (!held || !next_in_range || !next_facts[FACT_BEFORE_NEXT]);
  wire move_early = issue && !more_in_chunk && next_chunk_valid && !held;

  // The word the search waits at is registered, so that a split activating it in the next clock can
  // queue it at once with every entry TYPE_A instead of a table read.
  wire waiting = searching && held && !issue && !below_limit && !next_has_work && next_in_range && next_known &&
      !move;
  assign wait_written = state_written_reg[wait_addr_reg];

  always @(posedge clk) begin
    if (!rst_n || abort || start) begin
      wait_valid_reg <= 1'b0;
    end else begin
      wait_valid_reg <= waiting && !skip;
    end
  end

  always @(posedge clk) begin
    if (waiting) wait_addr_reg <= next_pos[WORD_BITS-1:0];
  end

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      running_reg <= 1'b0;
      phase_reg <= PHASE_END;
      step_reg <= 1'b0;
      after_reg <= 1'b0;
      pick_valid_reg <= 1'b0;
    end else if (start) begin
      running_reg <= 1'b1;
      step_reg <= start_target[3];
      phase_reg <= start_target[2:0];
      after_reg <= 1'b0;
      pick_valid_reg <= 1'b0;
    end else begin
      pick_valid_reg <= issue && needs_pick;
      if (skip) begin
        after_reg <= 1'b1;
      end else if (advance) begin
        step_reg  <= next_step;
        phase_reg <= next_phase;
        after_reg <= 1'b0;
      end else if (move_early || move) begin
        after_reg <= 1'b0;
      end else if (issue) begin
        after_reg <= 1'b1;
      end
    end
  end

  // search position and the chunk it lies in
  wire [WORD_BITS:0] start_pos = start_level ? {1'b0, state_base} : {1'b0, group_base};
  wire [WORD_BITS:0] advance_pos = pending_level ? {1'b0, state_base} : {1'b0, group_base};
  always @(posedge clk) begin
    if (start) begin
      levels_reg <= cfg_levels;
      pos_reg <= start_pos;
      level_group_reg <= level_group_of(start_target[2:0]);
      pattern_reg <= pattern_of(cfg_levels, start_target[2:0]);
      range_end_reg <= start_level ? state_end : group_end;
    end else if (skip) begin
      pos_reg <= {1'b0, wait_addr_reg};
    end else if (advance) begin
      pos_reg <= advance_pos;
      level_group_reg <= level_group_of(next_phase);
      pattern_reg <= pattern_of(levels_reg, next_phase);
      range_end_reg <= pending_level ? state_end : group_end;
    end else if (move_early || move) begin
      pos_reg <= chunk_start(next_chunk);
    end else if (issue) begin
      pos_reg <= {1'b0, found_addr};
    end
  end

  // The kind and chunk searched select every kind's load request, also before the first part, so
  // they are reset. The netlist otherwise carries their X into the held-word states from X.
  always @(posedge clk) begin
    if (!rst_n) begin
      chunk_reg <= {CHUNK_BITS{1'b0}};
      kind_reg  <= KIND_STATE_REFINE;
    end else if (start) begin
      chunk_reg <= chunk_of(start_pos);
      kind_reg  <= kind_of(start_target);
    end else if (skip) begin
      chunk_reg <= chunk_of({1'b0, wait_addr_reg});
    end else if (advance) begin
      chunk_reg <= chunk_of(advance_pos);
      kind_reg  <= kind_of(pending_target);
    end else if (move_early || move) begin
      chunk_reg <= next_chunk;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || start || advance) begin
      phase_issued_reg <= 1'b0;
    end else if (issue || skip) begin
      phase_issued_reg <= 1'b1;
    end
  end

  // pick stage: a level-1 word, before its group word is known
  reg [WORD_BITS-1:0] pick_addr_reg;
  always @(posedge clk) begin
    if (issue && needs_pick) begin
      pick_step_reg  <= step_reg;
      pick_phase_reg <= phase_reg;
      pick_addr_reg  <= found_addr;
    end
  end

  // a group word covers four blocks
  wire [WORD_BITS-1:0] state_offset = pick_addr_reg - state_base;
  wire [WORD_BITS-1:0] level_block = state_offset >> block_shift;
  wire [WORD_BITS-1:0] pick_group = group_base + (level_block >> 2);

  // the first word a picked word can activate is in its own block
  wire [  WORD_BITS:0] block_mask = {(WORD_BITS + 1) {1'b1}} << block_shift;
  assign pick_front = {1'b0, pick_addr_reg} & block_mask;

  always @(posedge clk) begin
    if (!rst_n || abort || start) begin
      issue_valid_reg <= 1'b0;
    end else begin
      issue_valid_reg <= pick_valid_reg || (issue && !needs_pick);
    end
  end

  // a root or group word is its own group word, and a word below level 1 reads no group word
  always @(posedge clk) begin
    if (pick_valid_reg) begin
      issue_step_reg  <= pick_step_reg;
      issue_phase_reg <= pick_phase_reg;
      issue_addr_reg  <= pick_addr_reg;
      issue_group_reg <= pick_group;
    end else if (issue) begin
      issue_step_reg  <= step_reg;
      issue_phase_reg <= phase_reg;
      issue_addr_reg  <= found_addr;
      issue_group_reg <= found_addr;
    end
  end

  assign finished = running_reg && (phase_reg == PHASE_END);
  // a sorting level phase entered with no word of the phase before left undecided needs no limit
  assign level_entry = advance && next_step && next_level && (issue || !quiet);
  assign sorting = step_reg;
  assign phase = phase_reg;

  // L = 1 reads no state word, so its group words share the read of the state words' bits. A refinement
  // word of level 1 reads its own address as group word, which can lie past the group bits.
  wire issue_low_written = state_written_reg[single_level ? issue_group_reg : issue_addr_reg];
  wire issue_upper = (issue_group_reg[WORD_BITS-1:GROUP_WRITTEN_BITS] == 2'd0);
  assign issue_state_written = issue_low_written;
  assign issue_group_written = single_level ? issue_low_written :
      issue_upper && upper_written_reg[issue_group_reg[GROUP_WRITTEN_BITS-1:0]];

  integer sub_index;
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      for (sub_index = 0; sub_index < 4; sub_index = sub_index + 1) begin
        refine_work_reg[sub_index] <= 4'd0;
        sort_seen_reg[sub_index]   <= 4'd0;
      end
    end else begin
      if (state_update_en && state_update_refine)
        refine_work_reg[sub][phase_slot(state_update_phase)] <= 1'b1;
      if (group_update_en && group_update_refine) refine_work_reg[sub][0] <= 1'b1;
      if (child_en) sort_seen_reg[sub][phase_slot(child_phase)] <= 1'b1;
      if (members_en) sort_seen_reg[sub][phase_slot(PHASE_LEVEL1)] <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      state_written_reg <= {WORDS{1'b0}};
      upper_written_reg <= {GROUP_WRITTEN{1'b0}};
    end else begin
      if (state_update_en || (group_update_en && single_level))
        state_written_reg[state_update_en ? state_update_addr : group_update_addr] <= 1'b1;
      if (group_update_en && !single_level) upper_written_reg[group_update_addr[GROUP_WRITTEN_BITS-1:0]] <= 1'b1;
    end
  end

endmodule
