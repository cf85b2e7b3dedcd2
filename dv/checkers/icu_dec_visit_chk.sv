module icu_dec_visit_chk #(
    parameter WORDS = 1024,
    parameter WORD_BITS = 10,
    parameter ROW_BITS = 64,
    parameter COL_BITS = 6,
    parameter CHUNK_BITS = 4
) (
    input wire                  clk,
    input wire                  rst_n,
    input wire                  abort,
    input wire                  start,
    input wire                  credit,
    input wire                  issue,
    input wire                  searching,
    input wire                  found,
    input wire [WORD_BITS-1:0]  found_addr,
    input wire [WORD_BITS:0]    pos_reg,
    input wire                  after_reg,
    input wire [WORD_BITS:0]    range_end,
    input wire [ROW_BITS-1:0]   window,
    input wire [COL_BITS-1:0]   found_col,
    input wire                  window_ready,
    input wire                  move,
    input wire                  move_early,
    input wire [2:0]            phase_reg,
    input wire                  step_reg,
    input wire                  level_phase,
    input wire [WORD_BITS-1:0]  state_base,
    input wire [WORD_BITS:0]    state_end,
    input wire [WORD_BITS-1:0]  group_base,
    input wire [WORD_BITS:0]    group_end,
    input wire [2:0]            cfg_levels,
    input wire                  advance,
    input wire                  held,
    input wire                  below_limit,
    input wire [WORD_BITS:0]    limit,
    input wire                  skip,
    input wire                  waiting,
    input wire                  chunk_empty,
    input wire                  chunk_work,
    input wire [WORD_BITS:0]    next_pos,
    input wire [CHUNK_BITS-1:0] chunk_reg,
    input wire                  wait_valid_reg,
    input wire [WORD_BITS-1:0]  wait_addr_reg,
    input wire                  pick_valid_reg,
    input wire                  issue_valid_reg,
    input wire [2:0]            next_phase,
    input wire                  next_step,
    input wire [3:0]            start_target,
    input wire [2:0]            levels_reg,
    input wire                  state_update_en,
    input wire                  group_update_en,
    input wire [WORD_BITS-1:0]  group_update_addr
);

  // a word is issued only with room behind it, inside the window, and with work
  assert property (@(posedge clk) disable iff (!rst_n) issue |-> credit);
  assert property (@(posedge clk) disable iff (!rst_n)
                   searching && found |-> {1'b0, found_addr} >= pos_reg + after_reg && {1'b0, found_addr} < range_end);
  assert property (@(posedge clk) disable iff (!rst_n) searching && found |-> window_ready && window[found_col]);
  assert property (@(posedge clk) disable iff (!rst_n)
                   searching && found && level_phase |-> found_addr >= state_base && {1'b0, found_addr} < state_end);
  assert property (@(posedge clk) disable iff (!rst_n)
                   searching && found && !level_phase |-> found_addr >= group_base && {1'b0, found_addr} < group_end);

  // words leave in ascending order inside one phase of one step
  assert property (@(posedge clk) disable iff (!rst_n || abort || start)
                   issue ##1 issue && $stable({step_reg, phase_reg}) |-> found_addr > $past(found_addr));

  function automatic logic [2:0] level_of(input int word);
    if (cfg_levels == 3'd4) return (word % 16 == 0) ? 3'd2 : (word % 16 < 4) ? 3'd3 : 3'd4;
    if (cfg_levels == 3'd3) return (word % 4 == 0) ? 3'd2 : 3'd3;
    return 3'd2;
  endfunction

  // past the limit only the next word of the phase is taken, so no word that may still gain work is passed
  function automatic logic in_phase(input int word);
    if (phase_reg < 3'd2) return 1'b1;
    return level_of(word) == phase_reg;
  endfunction

  function automatic logic skips_word(input int from, input int to);
    logic any = 1'b0;
    for (int word = from; word < to; word++) begin
      if (in_phase(word)) any = 1'b1;
    end
    return any;
  endfunction

  assert property (@(posedge clk) disable iff (!rst_n)
                   issue && held && !below_limit |->
                   !skips_word((limit > pos_reg + after_reg) ? int'(limit) : int'(pos_reg + after_reg), int'(found_addr)));

  // a word goes either to the table read or, when the search waits at it, straight to the queue
  assert property (@(posedge clk) disable iff (!rst_n || abort || start)
                   issue |=> (($past(step_reg) && ($past(phase_reg) == 3'd2)) ? pick_valid_reg : issue_valid_reg));
  assert property (@(posedge clk) disable iff (!rst_n) issue && pick_valid_reg |-> step_reg && phase_reg == 3'd2);
  assert property (@(posedge clk) disable iff (!rst_n) skip |-> wait_valid_reg && !issue && !advance);

  // a word queued by a split is not taken by the search later in the same phase
  logic skipped_valid_reg;
  logic [WORD_BITS-1:0] skipped_addr_reg;
  always @(posedge clk) begin
    if (!rst_n || abort || start || advance) skipped_valid_reg <= 1'b0;
    else if (skip) skipped_valid_reg <= 1'b1;
    if (skip) skipped_addr_reg <= wait_addr_reg;
  end
  assert property (@(posedge clk) disable iff (!rst_n) issue && skipped_valid_reg |-> found_addr > skipped_addr_reg);

  // the search waits at a word only while nothing before it can be issued in the next clock
  function automatic logic same_chunk(input logic [WORD_BITS:0] word);
    return (word >> COL_BITS) == (WORD_BITS + 1)'(chunk_reg);
  endfunction
  assert property (@(posedge clk) disable iff (!rst_n)
                   waiting |-> (same_chunk(next_pos) ? (window_ready || !chunk_work) : chunk_empty));

  // a chunk is left only when nothing after the position is left in it
  assert property (@(posedge clk) disable iff (!rst_n) move |-> !found && !issue && !advance);
  assert property (@(posedge clk) disable iff (!rst_n) move_early |-> issue && !held);
  assert property (@(posedge clk) disable iff (!rst_n || abort || start) pick_valid_reg |=> issue_valid_reg);

  // The state and group tables share the written bits, so no state word is written at L = 1, and from
  // L = 2 up every group word written lies below WORDS / 4.
  assert property (@(posedge clk) disable iff (!rst_n) levels_reg == 3'd1 |-> !state_update_en);
  assert property (@(posedge clk) disable iff (!rst_n)
                   levels_reg != 3'd1 && group_update_en |-> int'(group_update_addr) < WORDS / 4);

endmodule

bind icu_dec_visit icu_dec_visit_chk #(
    .WORDS    (WORDS),
    .WORD_BITS(WORD_BITS),
    .ROW_BITS (ROW_BITS),
    .COL_BITS (COL_BITS),
    .CHUNK_BITS(CHUNK_BITS)
) u_dec_visit_chk (.*);
