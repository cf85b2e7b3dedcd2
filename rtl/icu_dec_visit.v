module icu_dec_visit #(
    parameter WORDS = 1024,
    parameter WORD_BITS = $clog2(WORDS),
    parameter BLOCK_BITS = 13
) (
    input wire clk,
    input wire rst_n,

    input wire       clear,
    input wire [2:0] cfg_levels,

    input  wire                 start,
    input  wire                 abort,
    input  wire [          1:0] sub,
    input  wire [WORD_BITS-1:0] state_base,
    input  wire [  WORD_BITS:0] state_end,
    input  wire [WORD_BITS-1:0] group_base,
    input  wire [  WORD_BITS:0] group_end,
    output wire                 finished,
    output wire                 sorting,
    output wire [          2:0] phase,

    input  wire               credit,
    input  wire               skip,
    output wire               issue_now,
    output wire [WORD_BITS:0] next_word,
    output wire               next_written,
    input  wire               limit_valid,
    input  wire [WORD_BITS:0] limit,

    output reg                   issue_valid_reg,
    output reg                   issue_step_reg,
    output reg  [           2:0] issue_phase_reg,
    output reg  [ WORD_BITS-1:0] issue_addr_reg,
    output reg  [ WORD_BITS-1:0] issue_group_reg,
    output reg  [BLOCK_BITS-1:0] issue_block_reg,
    output wire                  issue_state_written,
    output wire                  issue_group_written,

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
  localparam ROWS = WORDS / ROW_BITS;
  localparam ROW_INDEX_BITS = WORD_BITS + 1 - COL_BITS;
  localparam WIDE_BITS = WORD_BITS + BLOCK_BITS + 1;

  reg running_reg;
  wire issue;
  reg step_reg;
  reg [2:0] phase_reg;
  reg [WORD_BITS:0] pos_reg;

  // summary bits, one per table word
  reg [WORDS-1:0] state_written_reg;
  reg [WORDS-1:0] state_refine_reg;
  reg [WORDS-1:0] state_sort_reg;
  reg [WORDS-1:0] group_written_reg;
  reg [WORDS-1:0] group_refine_reg;
  reg [WORDS-1:0] group_root_reg;
  reg [WORDS-1:0] group_band_reg;

  wire level_phase = (phase_reg >= PHASE_LEVEL1) && (phase_reg != PHASE_END);
  wire [3:0] block_shift = (cfg_levels == 3'd4) ? 4'd4 : (cfg_levels == 3'd3) ? 4'd2 : 4'd0;
  wire [WORD_BITS-1:0] words_per_block = {{(WORD_BITS - 1) {1'b0}}, 1'b1} << block_shift;

  // words of the level phase by their offset inside the block
  reg [15:0] block_pattern;
  always @(*) begin
    case (cfg_levels)
      3'd4: block_pattern = (phase_reg == 3'd2) ? 16'h0001 : (phase_reg == 3'd3) ? 16'h000E : 16'hFFF0;
      3'd3: block_pattern = (phase_reg == 3'd2) ? 16'h1111 : 16'hEEEE;
      default: block_pattern = 16'hFFFF;
    endcase
  end
  wire [WORDS-1:0] level_pattern = {(WORDS + 15) / 16{block_pattern}};

  reg  [WORDS-1:0] bitmap;
  always @(*) begin
    case (phase_reg)
      PHASE_ROOT: bitmap = step_reg ? group_root_reg : group_refine_reg;
      PHASE_GROUP: bitmap = group_band_reg;
      default: bitmap = (step_reg ? state_sort_reg : state_refine_reg) & level_pattern;
    endcase
  end

  // past the first word that an undecided split can still activate, words are
  // taken only while none is skipped, because a skipped word may gain work later
  wire hold_phase = step_reg && level_phase && limit_valid;
  wire [WORD_BITS:0] gate_from = (hold_phase && (limit > pos_reg)) ? limit : pos_reg;

  wire [WORD_BITS:0] range_end = level_phase ? state_end : group_end;

  // next word of the level phase at or after the gate
  wire [WORD_BITS:0] pos_block4 = {gate_from[WORD_BITS:2], 2'b00};
  wire [WORD_BITS:0] pos_block16 = {gate_from[WORD_BITS:4], 4'b0000};
  localparam [WORD_BITS:0] STEP4 = 4;
  localparam [WORD_BITS:0] STEP16 = 16;
  localparam [WORD_BITS:0] STEP17 = 17;
  reg [WORD_BITS:0] next_pos;
  always @(*) begin
    next_pos = gate_from;
    if (cfg_levels == 3'd4) begin
      case (phase_reg)
        3'd2: if (gate_from[3:0] != 4'd0) next_pos = pos_block16 + STEP16;
        3'd3: begin
          if (gate_from[3:0] == 4'd0) next_pos = gate_from + 1'b1;
          else if (gate_from[3:2] != 2'b00) next_pos = pos_block16 + STEP17;
        end
        default: if (gate_from[3:2] == 2'b00) next_pos = pos_block16 + STEP4;
      endcase
    end else if (cfg_levels == 3'd3) begin
      if (phase_reg == 3'd2) begin
        if (gate_from[1:0] != 2'd0) next_pos = pos_block4 + STEP4;
      end else if (gate_from[1:0] == 2'd0) begin
        next_pos = gate_from + 1'b1;
      end
    end
  end

  wire [ROW_INDEX_BITS-1:0] pos_row = pos_reg[WORD_BITS:COL_BITS];
  wire [COL_BITS-1:0] pos_col = pos_reg[COL_BITS-1:0];
  wire [ROW_INDEX_BITS-1:0] end_row = range_end[WORD_BITS:COL_BITS];
  wire [COL_BITS-1:0] end_col = range_end[COL_BITS-1:0];

  // two-level first-set search
  wire [ROW_BITS-1:0] from_pos = {ROW_BITS{1'b1}} << pos_col;
  wire [ROW_BITS-1:0] before_end = ~({ROW_BITS{1'b1}} << end_col);
  reg [ROWS-1:0] row_any;
  reg [ROW_BITS-1:0] rows_masked[0:(1<<ROW_INDEX_BITS)-1];
  reg [ROW_BITS-1:0] row_window;
  integer row;
  integer row_search;
  integer c;
  always @(*) begin
    row_any = {ROWS{1'b0}};
    row_window = {ROW_BITS{1'b0}};
    for (row = 0; row < (1 << ROW_INDEX_BITS); row = row + 1) rows_masked[row] = {ROW_BITS{1'b0}};
    for (row = 0; row < ROWS; row = row + 1) begin
      row_window = {ROW_BITS{1'b1}};
      if (row[ROW_INDEX_BITS-1:0] < pos_row) row_window = {ROW_BITS{1'b0}};
      else if (row[ROW_INDEX_BITS-1:0] == pos_row) row_window = row_window & from_pos;
      if (row[ROW_INDEX_BITS-1:0] > end_row) row_window = {ROW_BITS{1'b0}};
      else if (row[ROW_INDEX_BITS-1:0] == end_row) row_window = row_window & before_end;
      rows_masked[row] = bitmap[row*ROW_BITS+:ROW_BITS] & row_window;
      row_any[row] = |rows_masked[row];
    end
  end

  reg [ROW_INDEX_BITS-1:0] first_row;
  always @(*) begin
    first_row = {ROW_INDEX_BITS{1'b0}};
    for (row_search = ROWS - 1; row_search >= 0; row_search = row_search - 1) begin
      if (row_any[row_search]) first_row = row_search[ROW_INDEX_BITS-1:0];
    end
  end

  wire [ROW_BITS-1:0] row_bits = rows_masked[first_row];
  reg  [COL_BITS-1:0] first_col;
  always @(*) begin
    first_col = {COL_BITS{1'b0}};
    for (c = ROW_BITS - 1; c >= 0; c = c - 1) begin
      if (row_bits[c]) first_col = c[COL_BITS-1:0];
    end
  end

  wire found = |row_any;
  // another word with work after the one found
  wire more = ((row_any & (row_any - 1'b1)) != {ROWS{1'b0}}) || ((row_bits & (row_bits - 1'b1)) != {ROW_BITS{1'b0}});
  /* verilator lint_off WIDTHTRUNC */
  wire [WORD_BITS-1:0] found_addr = {first_row, first_col};
  /* verilator lint_on WIDTHTRUNC */

  // block of the word found, and the group word above it
  wire [WORD_BITS-1:0] state_offset = found_addr - state_base;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [WORD_BITS-1:0] group_offset = found_addr - group_base;
  // a group word covers four blocks, so its first block needs two bits more than the word index
  wire [WORD_BITS-1:0] level_block = state_offset >> block_shift;
  wire [WORD_BITS-1:0] found_group = level_phase ? (group_base + (level_block >> 2)) : found_addr;
  wire [WIDE_BITS-1:0] found_block_wide = level_phase ? {{(WIDE_BITS - WORD_BITS) {1'b0}}, level_block} :
      {{(WIDE_BITS - WORD_BITS - 2) {1'b0}}, group_offset, 2'b00};
  /* verilator lint_on UNUSEDSIGNAL */

  // phases with work, per sub-stream
  // Refinement work follows significance, which is never cleared. A level phase of the sorting step
  // gains work only from a split in the phase above it, so the flag records the first such split.
  reg [3:0] refine_work_reg[0:3];
  reg [3:0] sort_seen_reg[0:3];
  reg phase_issued_reg;
  wire [3:0] refine_work = refine_work_reg[sub];
  wire [3:0] sort_seen = sort_seen_reg[sub];

  // flag index of a phase
  function automatic [1:0] phase_slot;
    input [2:0] which;
    begin
      phase_slot = (which >= PHASE_LEVEL1) ? which[1:0] - 2'd1 : 2'd0;
    end
  endfunction

  // phase sequence: refinement root and levels, then sorting root, groups and levels
  function automatic [3:0] successor;
    input [3:0] current;
    reg step;
    reg [2:0] which;
    reg level;
    begin
      step = current[3];
      which = current[2:0];
      level = (which >= PHASE_LEVEL1) && (which != PHASE_END);
      successor = {step, PHASE_END};
      if (!step) begin
        if (which == PHASE_ROOT && cfg_levels >= 3'd2) successor = {1'b0, PHASE_LEVEL1};
        else if (level && which < cfg_levels) successor = {1'b0, which + 3'd1};
        else successor = {1'b1, PHASE_ROOT};
      end else begin
        if (which == PHASE_ROOT) successor = {1'b1, PHASE_GROUP};
        else if (which == PHASE_GROUP && cfg_levels >= 3'd2) successor = {1'b1, PHASE_LEVEL1};
        else if (level && which < cfg_levels) successor = {1'b1, which + 3'd1};
      end
    end
  endfunction

  // a sorting level phase is passed over only while no word of the phase above it is pending
  function automatic empty_phase;
    input [3:0] candidate;
    input parent_pending;
    reg [2:0] which;
    begin
      which = candidate[2:0];
      if (!candidate[3]) begin
        empty_phase = !refine_work[phase_slot(which)];
      end else if ((which >= PHASE_LEVEL1) && (which != PHASE_END)) begin
        empty_phase = !sort_seen[phase_slot(which)] && !parent_pending;
      end else begin
        empty_phase = 1'b0;
      end
    end
  endfunction

  function automatic [3:0] first_with_work;
    input [3:0] candidate;
    input parent_pending;
    reg [3:0] phase_try;
    reg settled;
    integer hop;
    begin
      phase_try = candidate;
      settled   = 1'b0;
      for (hop = 0; hop < 5; hop = hop + 1) begin
        if (!settled && empty_phase(phase_try, (hop == 0) && parent_pending)) phase_try = successor(phase_try);
        else settled = 1'b1;
      end
      first_with_work = phase_try;
    end
  endfunction

  wire [3:0] start_target = first_with_work({1'b0, PHASE_ROOT}, 1'b0);
  wire [3:0] advance_target = first_with_work(successor({step_reg, phase_reg}), phase_issued_reg || issue || skip);
  wire next_step = advance_target[3];
  wire [2:0] next_phase = advance_target[2:0];
  wire next_level = (next_phase >= PHASE_LEVEL1) && (next_phase != PHASE_END);
  wire start_level = (start_target[2:0] >= PHASE_LEVEL1) && (start_target[2:0] != PHASE_END);

  wire searching = running_reg && (phase_reg != PHASE_END);
  // the phase is left with its last word, or at once when it has none
  wire allowed = !hold_phase || ({1'b0, found_addr} < limit) || ({1'b0, found_addr} == next_pos);
  assign issue = searching && credit && found && allowed;
  wire advance = searching && !hold_phase && (!found || (issue && !more));

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      running_reg <= 1'b0;
      phase_reg <= PHASE_END;
      step_reg <= 1'b0;
      issue_valid_reg <= 1'b0;
    end else if (start) begin
      running_reg <= 1'b1;
      step_reg <= start_target[3];
      phase_reg <= start_target[2:0];
      pos_reg <= start_level ? {1'b0, state_base} : {1'b0, group_base};
      issue_valid_reg <= 1'b0;
    end else begin
      issue_valid_reg <= issue;
      if (skip) begin
        pos_reg <= next_pos + 1'b1;
      end else if (advance) begin
        step_reg  <= next_step;
        phase_reg <= next_phase;
        pos_reg   <= next_level ? {1'b0, state_base} : {1'b0, group_base};
      end else if (issue) begin
        pos_reg <= {1'b0, found_addr} + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n || start || (advance && !skip)) begin
      phase_issued_reg <= 1'b0;
    end else if (issue || skip) begin
      phase_issued_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (issue) begin
      issue_step_reg  <= step_reg;
      issue_phase_reg <= phase_reg;
      issue_addr_reg  <= found_addr;
      issue_group_reg <= found_group;
      issue_block_reg <= found_block_wide[BLOCK_BITS-1:0];
    end
  end

  assign issue_now = issue;
  assign next_word = next_pos;
  assign next_written = state_written_reg[next_pos[WORD_BITS-1:0]];
  assign finished = running_reg && (phase_reg == PHASE_END);
  assign sorting = step_reg;
  assign phase = phase_reg;
  assign issue_state_written = state_written_reg[issue_addr_reg];
  assign issue_group_written = group_written_reg[issue_group_reg];

  integer sub_index;
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      for (sub_index = 0; sub_index < 4; sub_index = sub_index + 1) begin
        refine_work_reg[sub_index] <= 4'd0;
        sort_seen_reg[sub_index]   <= 4'd0;
      end
    end else begin
      if (state_update_en && state_update_refine) refine_work_reg[sub][phase_slot(state_update_phase)] <= 1'b1;
      if (group_update_en && group_update_refine) refine_work_reg[sub][0] <= 1'b1;
      if (child_en) sort_seen_reg[sub][phase_slot(child_phase)] <= 1'b1;
      if (members_en) sort_seen_reg[sub][phase_slot(PHASE_LEVEL1)] <= 1'b1;
    end
  end

  // summary updates; an activation wins over the write-back of another word
  wire [WORD_BITS-1:0] member_step = words_per_block;
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      state_written_reg <= {WORDS{1'b0}};
      state_refine_reg <= {WORDS{1'b0}};
      state_sort_reg <= {WORDS{1'b0}};
      group_written_reg <= {WORDS{1'b0}};
      group_refine_reg <= {WORDS{1'b0}};
      group_root_reg <= {WORDS{1'b1}};
      group_band_reg <= {WORDS{1'b1}};
    end else begin
      if (state_update_en) begin
        state_written_reg[state_update_addr] <= 1'b1;
        state_refine_reg[state_update_addr] <= state_update_refine;
        state_sort_reg[state_update_addr] <= state_update_sort;
      end
      if (group_update_en) begin
        group_written_reg[group_update_addr] <= 1'b1;
        group_refine_reg[group_update_addr] <= group_update_refine;
        group_root_reg[group_update_addr] <= group_update_root;
        group_band_reg[group_update_addr] <= group_update_band;
      end
      if (child_en) state_sort_reg[child_addr] <= 1'b1;
      if (members_en) begin
        if (members_mask[0]) state_sort_reg[members_addr] <= 1'b1;
        if (members_mask[1]) state_sort_reg[members_addr+member_step] <= 1'b1;
        if (members_mask[2]) state_sort_reg[members_addr+2*member_step] <= 1'b1;
        if (members_mask[3]) state_sort_reg[members_addr+3*member_step] <= 1'b1;
      end
    end
  end

endmodule
