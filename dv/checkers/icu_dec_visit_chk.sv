module icu_dec_visit_chk #(
    parameter WORDS = 1024,
    parameter WORD_BITS = 10,
    parameter BLOCK_BITS = 13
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
    input wire [WORD_BITS:0]    range_end,
    input wire [WORDS-1:0]      bitmap,
    input wire [2:0]            phase_reg,
    input wire                  step_reg,
    input wire                  level_phase,
    input wire [WORD_BITS-1:0]  state_base,
    input wire [WORD_BITS:0]    state_end,
    input wire [WORD_BITS-1:0]  group_base,
    input wire [WORD_BITS:0]    group_end
);

  // a word is issued only with room behind it, inside the window, and with work
  assert property (@(posedge clk) disable iff (!rst_n) issue |-> credit);
  assert property (@(posedge clk) disable iff (!rst_n)
                   searching && found |-> {1'b0, found_addr} >= pos_reg && {1'b0, found_addr} < range_end);
  assert property (@(posedge clk) disable iff (!rst_n) searching && found |-> bitmap[found_addr]);
  assert property (@(posedge clk) disable iff (!rst_n)
                   searching && found && level_phase |-> found_addr >= state_base && {1'b0, found_addr} < state_end);
  assert property (@(posedge clk) disable iff (!rst_n)
                   searching && found && !level_phase |-> found_addr >= group_base && {1'b0, found_addr} < group_end);

  // words leave in ascending order inside one phase of one step
  assert property (@(posedge clk) disable iff (!rst_n || abort || start)
                   issue ##1 issue && $stable({step_reg, phase_reg}) |-> found_addr > $past(found_addr));

endmodule

bind icu_dec_visit icu_dec_visit_chk #(
    .WORDS     (WORDS),
    .WORD_BITS (WORD_BITS),
    .BLOCK_BITS(BLOCK_BITS)
) u_dec_visit_chk (.*);
