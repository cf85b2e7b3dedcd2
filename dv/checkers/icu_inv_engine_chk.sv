module icu_inv_engine_chk #(
    parameter CONTEXTS = 1,
    parameter CONTEXT_BITS = 2
) (
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic start,
    input logic [CONTEXTS-1:0] word_valid,
    input logic [CONTEXTS-1:0] word_take,
    input logic [CONTEXTS-1:0] low_valid,
    input logic [CONTEXTS-1:0] low_take,
    input logic [CONTEXTS-1:0] pair_ok,
    input logic [CONTEXTS-1:0] active_reg,
    input logic [CONTEXT_BITS-1:0] pick,
    input logic begin_pair,
    input logic running_reg,
    input logic issue,
    input logic emit_issue,
    input logic emit_credit
);

  // inputs are taken only when offered
  word_offered :
  assert property (@(posedge clk) disable iff (!rst_n) (word_take & ~word_valid) == '0);
  low_offered :
  assert property (@(posedge clk) disable iff (!rst_n) (low_take & ~low_valid) == '0);
  one_take :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(word_take) && $onehot0(low_take));

  // a row pair starts only for a live level whose rows and room are there
  pair_allowed :
  assert property (@(posedge clk) disable iff (!rst_n || flush || start)
      begin_pair |-> active_reg[pick] && pair_ok[pick]);
  issue_in_pair :
  assert property (@(posedge clk) disable iff (!rst_n) issue |-> running_reg);
  emit_with_credit :
  assert property (@(posedge clk) disable iff (!rst_n) emit_issue |-> emit_credit);

endmodule

bind icu_inv_engine icu_inv_engine_chk #(
    .CONTEXTS(CONTEXTS),
    .CONTEXT_BITS(CONTEXT_BITS)
) u_chk (.*);
